// Exact pole unit: E = exp(-w_half_t) * (cos dw + i sin dw) by shift-and-add
// (CORDIC) iterations in Q2.38, a hyperbolic run once per pulse for the radius
// and a circular run per sample, one sample ahead of the update that uses it.
// The first-order form passes (w_half_t, dw) straight through.
module kudu_pole (
    input  logic                        clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        load_i,
    input  logic                        exact_i,
    input  logic signed          [31:0] w_half_t_i,
    input  logic                        sample_i,
    input  logic                        active_i,
    input  logic                        first_i,
    input  kudu_pkg::slope_sel_e        slope_i,
    input  kudu_pkg::slope_sel_e        next_slope_i,
    input  logic signed          [31:0] dw_i,
    input  logic signed          [31:0] dw_fill_i,
    input  logic signed          [31:0] dw_flat_i,
    output logic signed          [31:0] coef_a_o,
    output logic signed          [31:0] coef_b_o
);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // A 40-bit add behind a variable shifter does not fit one 2 ns cycle at the
  // slow corner, so every iteration takes a shift cycle (operands shifted and
  // registered, direction and angle looked up) and an add cycle (three 40-bit
  // adds). Two runs circulate in the two stages at once, so the unit does one
  // iteration per cycle when two runs are in flight.
  //
  // After load_i (cycle 0; w_half_t_i and exact_i are read in cycle 1, the
  // first cycle of the new active set):
  //   1           hyperbolic step 0 enters the add stage (y = 0: no shift cycle)
  //   2 + 2s      add cycle of hyperbolic step s = 0 .. 35
  //   73          r = x + y; if sample 0 was an exact pulse sample, E(d_0) enters
  //               the add stage and E(d_0 + step) the shift stage, both from r
  //   74 + 2s     add cycle of step s = 0 .. 33 of E(d_0); E(d_0 + step) a cycle
  //               later
  //   141, 142    rounding of E(d_0), of E(d_0 + step); ready from 142 and 143
  //   S + 18 + D  sample 1's decision (S = SAMPLE_DIV >= 128, D = adc_delay), at
  //               least cycle 146: three cycles to spare at S = 128, D = 0
  // After the decision of sample k >= 1 (cycle 0):
  //   1           coef_a_o/coef_b_o = pole(a, d_k): the look-ahead result, or held
  //   3           the look-ahead run E(d_k + step of sample k+1) enters the add
  //               stage (the detuning candidates settle three cycles after a step)
  //   4 + 2s      add cycle of its step s = 0 .. 33; rounding in 71; ready from 72,
  //               and the next decision comes at S >= 128
  // Sample 0's own update starts from zero state, so (A, B) do not matter there;
  // pole(a, d_0) is owed to the next update and delivered at the next decision.

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int unsigned CoefW = kudu_pkg::EFmtW;  // E format in and out
  localparam int unsigned RunW = kudu_pkg::PoleW;  // Q2.38 iteration datapath
  localparam int unsigned RunFrac = kudu_pkg::PoleFrac;
  localparam int unsigned InShift = kudu_pkg::PoleFrac - kudu_pkg::EFmtFrac;  // E format to Q2.38
  localparam int unsigned HypSteps = kudu_pkg::PoleHypSteps;
  localparam int unsigned CircSteps = kudu_pkg::PoleCircSteps;
  localparam int unsigned CircFirstShift = kudu_pkg::PoleCircFirstShift;
  localparam int unsigned ShiftW = 6;  // shifts 3 .. 36
  localparam int unsigned StepW = $clog2(HypSteps + 1);
  // The step count after a run's last step marks what the run waits for.
  localparam logic [StepW-1:0] RadiusStep = StepW'(HypSteps);  // x + y of the hyperbolic run
  localparam logic [StepW-1:0] DoneStep = StepW'(CircSteps);  // rounding of a circular run
  localparam logic [StepW-1:0] FirstStep = '0;
  // Step 0 of either run starts from y = 0, so its shifted operands need no
  // shift cycle: the y term is zero and the x term a fixed shift.
  localparam int unsigned FirstShift = CircFirstShift;
  // The detuning's candidate sums settle three cycles after a step.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);
  // The top bits that 2^38 touches in 2^38 - 1 - x (RunW + 1 bits wide).
  localparam int unsigned OneTopW = RunW + 1 - RunFrac;

  typedef enum logic {
    ModeHyp  = 1'b0,
    ModeCirc = 1'b1
  } run_mode_e;

  // Where a circular run's (A, B) goes.
  typedef enum logic {
    DestBase = 1'b0,  // pole(a, d_0) of a pulse's first sample
    DestCand = 1'b1   // the look-ahead: pole(a, d after the next sample's step)
  } run_dest_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [ShiftW-1:0] step_shift(input run_mode_e mode,
                                                   input logic [StepW-1:0] step);
    if (mode == ModeHyp) begin
      return (step < StepW'(HypSteps)) ? kudu_pkg::PoleHypShift[step] : '0;
    end
    return ShiftW'(CircFirstShift) + step;
  endfunction

  function automatic logic [RunW-1:0] step_angle(input run_mode_e mode,
                                                 input logic [StepW-1:0] step);
    if (mode == ModeHyp) begin
      return (step < StepW'(HypSteps)) ? kudu_pkg::PoleAtanh[step] : '0;
    end
    return (step < StepW'(CircSteps)) ? kudu_pkg::PoleAtan[step] : '0;
  endfunction

  // Direction of each update from sigma = +1 (z >= 0): hyperbolic
  // x += sigma*dx, circular x -= sigma*dx; y += sigma*dy; z -= sigma*angle.
  function automatic logic x_subtracts(input run_mode_e mode, input logic z_nonneg);
    return (mode == ModeHyp) ? !z_nonneg : z_nonneg;
  endfunction

  // E-format value moved to Q2.38.
  function automatic logic signed [RunW-1:0] to_run(input logic signed [CoefW-1:0] value);
    return RunW'(value) <<< InShift;
  endfunction

  // ---------------------------------------------------------------------------
  // Iteration ring: the shift stage's input (sh_*) and the add stage's (ad_*)
  // ---------------------------------------------------------------------------
  logic                               sh_valid_q;
  run_mode_e                          sh_mode_q;
  run_dest_e                          sh_dest_q;
  logic                 [  StepW-1:0] sh_step_q;
  logic                               ad_valid_q;
  run_mode_e                          ad_mode_q;
  run_dest_e                          ad_dest_q;
  logic                 [  StepW-1:0] ad_step_q;

  // Datapath registers, qualified by sh_valid_q and ad_valid_q.
  logic signed          [   RunW-1:0] sh_x_q;
  logic signed          [   RunW-1:0] sh_y_q;
  logic signed          [   RunW-1:0] sh_z_q;
  logic signed          [   RunW-1:0] ad_x_q;
  logic signed          [   RunW-1:0] ad_y_q;
  logic signed          [   RunW-1:0] ad_z_q;
  logic signed          [   RunW-1:0] ad_dx_q;  // y >>> i, the x update's term
  logic signed          [   RunW-1:0] ad_dy_q;  // x >>> i, the y update's term
  logic                 [   RunW-1:0] ad_angle_q;
  logic                               ad_sub_x_q;
  logic                               ad_sub_y_q;
  logic                               ad_sub_z_q;

  // Radius and results, qualified by their valid flags.
  logic                               radius_valid_q;
  logic signed          [   RunW-1:0] radius_q;
  logic                               base_valid_q;
  logic signed          [  CoefW-1:0] base_a_q;
  logic signed          [  CoefW-1:0] base_b_q;
  logic                               cand_valid_q;
  kudu_pkg::slope_sel_e               cand_slope_q;
  logic signed          [  CoefW-1:0] cand_a_q;
  logic signed          [  CoefW-1:0] cand_b_q;

  // Requests and the coefficient register
  logic                               load_q;
  logic                               first_req_q;  // sample 0 decided: E(d_0) and E(d_0 + step)
  logic                               next_req_q;  // sample k decided: the look-ahead for k+1
  kudu_pkg::slope_sel_e               req_slope_q;  // the step the look-ahead assumes
  logic                               base_owed_q;  // the decision after a first sample takes base
  logic                 [SettleW-1:0] settle_q;
  logic signed          [  CoefW-1:0] coef_a_q;
  logic signed          [  CoefW-1:0] coef_b_q;

  // ---------------------------------------------------------------------------
  // Shift stage
  // ---------------------------------------------------------------------------
  logic                               sh_at_radius;
  logic                               sh_at_done;
  logic                               sh_at_step;
  logic                 [ ShiftW-1:0] sh_shift;
  logic signed          [   RunW-1:0] sh_dx;
  logic signed          [   RunW-1:0] sh_dy;
  logic                               sh_z_nonneg;

  assign sh_at_radius = sh_valid_q && (sh_mode_q == ModeHyp) && (sh_step_q == RadiusStep);
  assign sh_at_done   = sh_valid_q && (sh_mode_q == ModeCirc) && (sh_step_q == DoneStep);
  assign sh_at_step   = sh_valid_q && !sh_at_radius && !sh_at_done;
  assign sh_shift     = step_shift(sh_mode_q, sh_step_q);
  assign sh_dx        = sh_y_q >>> sh_shift;
  assign sh_dy        = sh_x_q >>> sh_shift;
  assign sh_z_nonneg  = !sh_z_q[RunW-1];

  // ---------------------------------------------------------------------------
  // Add stage: each add or subtract is one adder, the subtract's +1 riding in
  // an extra low operand bit (bit 0 of each extended sum only makes the carry).
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  RunW:0] x_sum_ext;
  logic        [  RunW:0] y_sum_ext;
  logic        [  RunW:0] z_sum_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RunW-1:0] x_next;
  logic signed [RunW-1:0] y_next;
  logic signed [RunW-1:0] z_next;

  assign x_sum_ext = {ad_x_q, 1'b1} + {ad_dx_q ^ {RunW{ad_sub_x_q}}, ad_sub_x_q};
  assign y_sum_ext = {ad_y_q, 1'b1} + {ad_dy_q ^ {RunW{ad_sub_y_q}}, ad_sub_y_q};
  assign z_sum_ext = {ad_z_q, 1'b1} + {ad_angle_q ^ {RunW{ad_sub_z_q}}, ad_sub_z_q};
  assign x_next    = x_sum_ext[RunW:1];
  assign y_next    = y_sum_ext[RunW:1];
  assign z_next    = z_sum_ext[RunW:1];

  // ---------------------------------------------------------------------------
  // Run starts
  // ---------------------------------------------------------------------------
  logic                    ring_idle;
  logic                    settled;
  logic signed [ RunW-1:0] radius_sum;
  logic signed [ RunW-1:0] radius_src;
  logic                    radius_ready;
  logic                    launch_first;
  logic                    launch_next;
  logic                    launch_add;
  logic                    launch_second;
  logic signed [CoefW-1:0] cand_dw;
  logic signed [CoefW-1:0] launch_dw;
  logic signed [ RunW-1:0] launch_z;
  logic signed [ RunW-1:0] hyp_z;

  assign ring_idle = !sh_valid_q && !ad_valid_q;
  assign settled = (settle_q == SettleW'(SettleCycles));
  // The hyperbolic run ends in r = x + y, taken straight into the circular runs.
  assign radius_sum = sh_x_q + sh_y_q;
  assign radius_src = sh_at_radius ? radius_sum : radius_q;
  assign radius_ready = sh_at_radius || (radius_valid_q && ring_idle);
  assign launch_first = first_req_q && settled && radius_ready && !load_q;
  assign launch_next = next_req_q && settled && radius_valid_q && ring_idle && !load_q;
  assign launch_add = launch_first || launch_next;
  // The second run of a first sample: its look-ahead, when sample 1 will step.
  assign launch_second = launch_first && (req_slope_q != kudu_pkg::SlopeNone);
  assign cand_dw = (req_slope_q == kudu_pkg::SlopeFlat) ? dw_flat_i : dw_fill_i;
  assign launch_dw = launch_first ? dw_i : cand_dw;
  assign launch_z = to_run(launch_dw);
  // z = -a * 2^4 of the hyperbolic run, from the new active set.
  assign hyp_z = -to_run(w_half_t_i);

  // ---------------------------------------------------------------------------
  // Rounding: A = sat_32(2^34 - round(x, 4)), B = sat_32(round(y, 4)).
  // 2^34 - floor((x + 8) / 16) = floor((2^38 - 1 - x + 8) / 16), so A is the
  // round half up of 2^38 + ~x, where the 2^38 only touches the top bits.
  // ---------------------------------------------------------------------------
  logic        [   RunW:0] x_inv_ext;
  logic signed [   RunW:0] a_pre;
  logic signed [CoefW-1:0] round_a;
  logic signed [CoefW-1:0] round_b;
  // The clip flags only feed the cover points.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    round_a_sat;
  logic                    round_b_sat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_inv_ext = ~{sh_x_q[RunW-1], sh_x_q};
  assign a_pre = {x_inv_ext[RunW:RunFrac] + OneTopW'(1), x_inv_ext[RunFrac-1:0]};

  kudu_round_sat #(
      .IN_W (RunW + 1),
      .SHIFT(InShift),
      .OUT_W(CoefW)
  ) u_round_a (
      .in_i (a_pre),
      .out_o(round_a),
      .sat_o(round_a_sat)
  );

  kudu_round_sat #(
      .IN_W (RunW),
      .SHIFT(InShift),
      .OUT_W(CoefW)
  ) u_round_b (
      .in_i (sh_y_q),
      .out_o(round_b),
      .sat_o(round_b_sat)
  );

  // ---------------------------------------------------------------------------
  // Decision: the update after it uses pole(a, d_k) of sample k
  // ---------------------------------------------------------------------------
  logic decide;
  logic decide_first;
  logic decide_step;
  assign decide       = sample_i && exact_i;
  assign decide_first = decide && active_i && first_i;
  assign decide_step  = active_i && (slope_i != kudu_pkg::SlopeNone);

  // ---------------------------------------------------------------------------
  // Ring control flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q     <= 1'b0;
      sh_valid_q <= 1'b0;
      sh_mode_q  <= ModeHyp;
      sh_dest_q  <= DestBase;
      sh_step_q  <= '0;
      ad_valid_q <= 1'b0;
      ad_mode_q  <= ModeHyp;
      ad_dest_q  <= DestBase;
      ad_step_q  <= '0;
    end else begin
      load_q <= load_i;
      if (load_i) begin
        // A new active set: whatever ran for the last one is dropped.
        sh_valid_q <= 1'b0;
        ad_valid_q <= 1'b0;
      end else if (load_q) begin
        sh_valid_q <= 1'b0;
        ad_valid_q <= 1'b1;
        ad_mode_q  <= ModeHyp;
        ad_step_q  <= FirstStep;
      end else begin
        if (launch_add) begin
          ad_valid_q <= 1'b1;
          ad_mode_q  <= ModeCirc;
          ad_dest_q  <= launch_first ? DestBase : DestCand;
          ad_step_q  <= FirstStep;
        end else if (sh_at_step) begin
          ad_valid_q <= 1'b1;
          ad_mode_q  <= sh_mode_q;
          ad_dest_q  <= sh_dest_q;
          ad_step_q  <= sh_step_q;
        end else begin
          ad_valid_q <= 1'b0;
        end
        if (ad_valid_q) begin
          sh_valid_q <= 1'b1;
          sh_mode_q  <= ad_mode_q;
          sh_dest_q  <= ad_dest_q;
          sh_step_q  <= ad_step_q + StepW'(1);
        end else if (launch_second) begin
          sh_valid_q <= 1'b1;
          sh_mode_q  <= ModeCirc;
          sh_dest_q  <= DestCand;
          sh_step_q  <= FirstStep;
        end else begin
          sh_valid_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring datapath flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load_q) begin
      ad_x_q     <= kudu_pkg::PoleX0;
      ad_y_q     <= '0;
      ad_z_q     <= hyp_z;
      ad_dx_q    <= '0;
      ad_dy_q    <= $signed(kudu_pkg::PoleX0) >>> FirstShift;
      ad_angle_q <= kudu_pkg::PoleAtanh[0];
      ad_sub_x_q <= x_subtracts(ModeHyp, !hyp_z[RunW-1]);
      ad_sub_y_q <= hyp_z[RunW-1];
      ad_sub_z_q <= !hyp_z[RunW-1];
    end else if (launch_add) begin
      ad_x_q     <= radius_src;
      ad_y_q     <= '0;
      ad_z_q     <= launch_z;
      ad_dx_q    <= '0;
      ad_dy_q    <= radius_src >>> FirstShift;
      ad_angle_q <= kudu_pkg::PoleAtan[0];
      ad_sub_x_q <= x_subtracts(ModeCirc, !launch_z[RunW-1]);
      ad_sub_y_q <= launch_z[RunW-1];
      ad_sub_z_q <= !launch_z[RunW-1];
    end else if (sh_at_step) begin
      ad_x_q     <= sh_x_q;
      ad_y_q     <= sh_y_q;
      ad_z_q     <= sh_z_q;
      ad_dx_q    <= sh_dx;
      ad_dy_q    <= sh_dy;
      ad_angle_q <= step_angle(sh_mode_q, sh_step_q);
      ad_sub_x_q <= x_subtracts(sh_mode_q, sh_z_nonneg);
      ad_sub_y_q <= !sh_z_nonneg;
      ad_sub_z_q <= sh_z_nonneg;
    end
    if (ad_valid_q) begin
      sh_x_q <= x_next;
      sh_y_q <= y_next;
      sh_z_q <= z_next;
    end else if (launch_second) begin
      sh_x_q <= radius_src;
      sh_y_q <= '0;
      sh_z_q <= to_run(cand_dw);
    end
  end

  // Radius and results
  always_ff @(posedge clk_i) begin
    if (sh_at_radius) begin
      radius_q <= radius_sum;
    end
    if (sh_at_done && (sh_dest_q == DestBase)) begin
      base_a_q <= round_a;
      base_b_q <= round_b;
    end
    if (sh_at_done && (sh_dest_q == DestCand)) begin
      cand_a_q <= round_a;
      cand_b_q <= round_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests, result flags and the coefficients
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radius_valid_q <= 1'b0;
      base_valid_q   <= 1'b0;
      cand_valid_q   <= 1'b0;
      cand_slope_q   <= kudu_pkg::SlopeNone;
      first_req_q    <= 1'b0;
      next_req_q     <= 1'b0;
      req_slope_q    <= kudu_pkg::SlopeNone;
      base_owed_q    <= 1'b0;
      settle_q       <= '0;
    end else begin
      if (sample_i) begin
        settle_q <= SettleW'(1);
      end else if (!settled) begin
        settle_q <= settle_q + SettleW'(1);
      end
      if (load_i) begin
        radius_valid_q <= 1'b0;
        base_valid_q   <= 1'b0;
        cand_valid_q   <= 1'b0;
        cand_slope_q   <= kudu_pkg::SlopeNone;
        first_req_q    <= 1'b0;
        next_req_q     <= 1'b0;
        base_owed_q    <= 1'b0;
      end else begin
        if (sh_at_radius) begin
          radius_valid_q <= 1'b1;
        end
        if (sh_at_done && (sh_dest_q == DestBase)) begin
          base_valid_q <= 1'b1;
        end
        if (sh_at_done && (sh_dest_q == DestCand)) begin
          cand_valid_q <= 1'b1;
        end
        if (launch_first) begin
          first_req_q  <= 1'b0;
          base_valid_q <= 1'b0;
        end
        if (launch_next) begin
          next_req_q <= 1'b0;
        end
        if (launch_add) begin
          cand_valid_q <= 1'b0;
          cand_slope_q <= req_slope_q;
        end
        if (decide) begin
          // A request still open here has missed its deadline (asserted below).
          first_req_q  <= 1'b0;
          next_req_q   <= 1'b0;
          cand_valid_q <= 1'b0;
          if (decide_first) begin
            base_owed_q  <= 1'b1;
            base_valid_q <= 1'b0;
            first_req_q  <= 1'b1;
            req_slope_q  <= next_slope_i;
          end else begin
            base_owed_q <= 1'b0;
            if (active_i && (next_slope_i != kudu_pkg::SlopeNone)) begin
              next_req_q  <= 1'b1;
              req_slope_q <= next_slope_i;
            end
          end
        end
      end
    end
  end

  // In the first-order form the register follows the pass-through, so an exact
  // pulse after a first-order one holds the (A, B) of the last update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_a_q <= '0;
      coef_b_q <= '0;
    end else if (!exact_i) begin
      coef_a_q <= w_half_t_i;
      coef_b_q <= dw_i;
    end else if (decide && !decide_first) begin
      if (decide_step) begin
        coef_a_q <= cand_a_q;
        coef_b_q <= cand_b_q;
      end else if (base_owed_q) begin
        coef_a_q <= base_a_q;
        coef_b_q <= base_b_q;
      end
    end
  end

  assign coef_a_o = exact_i ? coef_a_q : w_half_t_i;
  assign coef_b_o = exact_i ? coef_b_q : dw_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One edge out of reset: no $past, $stable or |=> below reaches the cycle
  // before a reset, however short (the reset clears the coefficients).
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  logic runs_pending;
  logic hyp_running;
  assign runs_pending = !ring_idle || first_req_q || next_req_q;
  assign hyp_running = load_q || (ad_valid_q && (ad_mode_q == ModeHyp)) ||
                       (sh_valid_q && (sh_mode_q == ModeHyp));

  // Exact sums of the add stage and of the radius: the 40-bit datapath never wraps.
  logic signed [RunW:0] x_exact;
  logic signed [RunW:0] y_exact;
  logic signed [RunW:0] z_exact;
  logic signed [RunW:0] radius_exact;
  assign x_exact = ad_sub_x_q ? (RunW + 1)'(ad_x_q) - (RunW + 1)'(ad_dx_q) :
                                (RunW + 1)'(ad_x_q) + (RunW + 1)'(ad_dx_q);
  assign y_exact = ad_sub_y_q ? (RunW + 1)'(ad_y_q) - (RunW + 1)'(ad_dy_q) :
                                (RunW + 1)'(ad_y_q) + (RunW + 1)'(ad_dy_q);
  assign z_exact = ad_sub_z_q ? (RunW + 1)'(ad_z_q) - (RunW + 1)'($signed(
      ad_angle_q
  )) : (RunW + 1)'(ad_z_q) + (RunW + 1)'($signed(
      ad_angle_q
  ));
  assign radius_exact = (RunW + 1)'(sh_x_q) + (RunW + 1)'(sh_y_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_pole_first_pair :
  cover property (@(posedge clk_i) disable iff (!rst_ni) launch_second);
  c_pole_lookahead_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    launch_next && (req_slope_q == kudu_pkg::SlopeFill));
  c_pole_lookahead_flat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    launch_next && (req_slope_q == kudu_pkg::SlopeFlat));
  c_pole_hold_decay :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide && active_i && !first_i && !decide_step && !base_owed_q);
  c_pole_hold_suppressed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && !active_i && !base_owed_q);
  c_pole_sat_a :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sh_at_done && round_a_sat);
  c_pole_sat_b :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sh_at_done && round_b_sat);

  // ---------------------------------------------------------------------------
  // Deadlines and the look-ahead
  // ---------------------------------------------------------------------------
  // No run is still pending or in flight at a decision that takes a result.
  a_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (decide && (base_owed_q || (active_i && !first_i))) |-> !runs_pending);
  // The decision after a first sample has pole(a, d_0).
  a_base_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (decide && base_owed_q) |-> base_valid_q);
  // A stepping sample finds the look-ahead made for the slope it takes; an
  // abort clears active, so a suppressed sample never gets here.
  a_lookahead_slope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (decide && decide_step && !first_i) |-> (cand_valid_q && (cand_slope_q == slope_i)));
  // A first sample of an exact pulse comes after the load that forms r.
  a_first_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_first |-> (radius_valid_q || hyp_running));
  // A load finds no run of the last active set still going.
  a_load_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !runs_pending);
  // One decision per sample.
  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_i |=> !past_valid_q || !sample_i);

  // ---------------------------------------------------------------------------
  // Ring invariants
  // ---------------------------------------------------------------------------
  // A run start never overwrites a run in the ring.
  a_launch_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    launch_add |-> (!ad_valid_q && !sh_at_step));
  a_second_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_second |-> !ad_valid_q);
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ad_valid_q |-> ((x_exact[RunW] == x_exact[RunW-1]) && (y_exact[RunW] == y_exact[RunW-1]) &&
                    (z_exact[RunW] == z_exact[RunW-1])));
  a_radius_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_at_radius |-> (radius_exact[RunW] == radius_exact[RunW-1]));
  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sh_valid_q |-> (sh_step_q <= ((sh_mode_q == ModeHyp) ? RadiusStep : DoneStep)));

  // ---------------------------------------------------------------------------
  // Coefficients
  // ---------------------------------------------------------------------------
  // In the exact form the coefficients change only in the cycle after a
  // decision, so they are stable through the emulator's update.
  a_coef_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (past_valid_q && exact_i && $past(
      exact_i
  ) && !$past(
      sample_i
  )) |-> ($stable(
      coef_a_o
  ) && $stable(
      coef_b_o
  )));
  // The first-order form passes the coefficients straight through.
  a_first_order_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !exact_i |-> ((coef_a_o == w_half_t_i) && (coef_b_o == dw_i)));
`endif

endmodule
