// Cavity emulator: Eq. (3) of the reference paper in its delta form with the
// pole's coefficients (A, B), one iterative update per sample on a single
// shared 18x18 multiplier, exact accumulation in two 36-bit halves, IF
// up-conversion for the next tick, and the update's saturation flags.
module kudu_emulator #(
    parameter int unsigned DATA_W  = 18,
    parameter int unsigned STATE_W = 32
) (
    input  logic                     clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     upd_i,
    input  logic                     first_i,
    input  logic        [       1:0] if_phase_i,
    input  logic signed [DATA_W-1:0] drive_re_i,
    input  logic signed [DATA_W-1:0] drive_im_i,
    input  logic signed [DATA_W-1:0] beam_re_i,
    input  logic signed [DATA_W-1:0] beam_im_i,
    input  logic signed [      31:0] coef_a_i,
    input  logic signed [      31:0] coef_b_i,
    input  logic signed [      31:0] f_re_i,
    input  logic signed [      31:0] f_im_i,
    output logic                     busy_o,
    output logic signed [DATA_W-1:0] if_o,
    output logic                     v_valid_o,
    output logic signed [DATA_W-1:0] v_re_o,
    output logic signed [DATA_W-1:0] v_im_o,
    output logic                     state_sat_o,
    output logic                     out_sat_o
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  localparam int unsigned CoefW = kudu_pkg::EFmtW;  // A, B and F
  localparam int unsigned CoefFrac = kudu_pkg::EFmtFrac;  // their LSB is 2^-34
  localparam int unsigned ErrW = DATA_W + 1;  // e = u - ub, exact
  localparam int unsigned StateFrac = STATE_W - kudu_pkg::StateIntBits;
  // F*e carries LSB 2^-(34+N-1); aligning it to the sum's LSB 2^-(34+SF)
  // needs this left shift. The same shift rounds the state to the output.
  localparam int unsigned DriveShift = StateFrac - DATA_W + 1;

  // Operand split: every 32-bit operand is a signed upper and an unsigned
  // lower 16-bit part; the lower part is zero-extended so it is a
  // non-negative signed value and fits the 18-bit signed multiplier.
  localparam int unsigned PartW = 16;
  localparam int unsigned MulW = 18;
  localparam int unsigned ProdW = 2 * MulW;

  // Accumulator: Sr and Si fit STATE_W + 35 bits, so 72 bits taken mod 2^72
  // hold them exactly whatever the order of the partial sums.
  // Two 36-bit halves with a registered carry keep each add in one stage.
  localparam int unsigned HalfW = 36;
  localparam int unsigned AccW = 2 * HalfW;
  localparam int unsigned SatInW = AccW - CoefFrac;  // the sum shifted right by 34

  // Schedule: 2 components x 4 real products x 4 partial products.
  localparam int unsigned NumSteps = 32;
  localparam int unsigned StepW = $clog2(NumSteps);
  localparam logic [StepW-1:0] LastStep = StepW'(NumSteps - 1);

  // Cycles from upd_i to v_valid_o: upd_i in cycle 0, issues in 1..32, two
  // multiplier, align, low-half and high-half stages end in 37, state update
  // in 38, output rounding in 39, output registers in 40, v_valid_o in 41.
  localparam int unsigned UpdLatency = 41;

  localparam logic signed [DATA_W-1:0] DataMax = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] DataMin = {1'b1, {(DATA_W - 1) {1'b0}}};

  // Weight of a partial product: low x low, one high part, high x high.
  localparam logic [1:0] WeightLow = 2'd0;
  localparam logic [1:0] WeightMid = 2'd1;
  localparam logic [1:0] WeightHigh = 2'd2;

  // IF sample sign pattern by the phase of the coming tick (section 6.6).
  localparam logic [1:0] IfPhaseI = 2'd0;
  localparam logic [1:0] IfPhaseNegQ = 2'd1;
  localparam logic [1:0] IfPhaseNegI = 2'd2;
  localparam logic [1:0] IfPhaseQ = 2'd3;

  localparam logic DestRe = 1'b0;
  localparam logic DestIm = 1'b1;

  // The four real products of one component, in schedule order.
  typedef enum logic [1:0] {
    TermCoefA = 2'd0,  // A times own component
    TermCoefB = 2'd1,  // B times the other component
    TermFre   = 2'd2,  // F re times e
    TermFim   = 2'd3   // F im times e
  } term_e;

  typedef enum logic [2:0] {
    StIdle,
    StIssue,
    StDrain,
    StOutRound,
    StOutput
  } emu_state_e;

  // What travels with a partial product down the pipeline.
  typedef struct packed {
    logic       dest;        // DestRe or DestIm accumulator
    logic       negate;      // subtract instead of add
    logic       drive_term;  // an F*e product: extra DriveShift
    logic [1:0] weight;      // WeightLow, WeightMid or WeightHigh
  } part_meta_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic signed [MulW-1:0] split_part(input logic signed [CoefW-1:0] value,
                                                        input logic high);
    if (high) begin
      return {{(MulW - PartW) {value[CoefW-1]}}, value[CoefW-1:PartW]};
    end
    return {{(MulW - PartW) {1'b0}}, value[PartW-1:0]};
  endfunction

  // Sign of each real product in Sr and Si (section 6.4):
  // Sr = .. - A*vr - B*vi + Fr*er - Fi*ei,  Si = .. - A*vi + B*vr + Fr*ei + Fi*er.
  function automatic logic term_negated(input logic dest, input term_e term);
    if (term == TermCoefA) begin
      return 1'b1;
    end
    return (dest == DestRe) && (term != TermFre);
  endfunction

  function automatic logic signed [DATA_W-1:0] neg_sat(input logic signed [DATA_W-1:0] value);
    return (value == DataMin) ? DataMax : -value;
  endfunction

  // vr*2^34 plus the half LSB of the final round by 34, so the rounding
  // costs no wide add at the end.
  function automatic logic [AccW-1:0] acc_start(input logic signed [STATE_W-1:0] state);
    return (AccW'(state) <<< CoefFrac) | (AccW'(1) << (CoefFrac - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing and captured inputs
  // ---------------------------------------------------------------------------
  emu_state_e                fsm_q;
  logic        [  StepW-1:0] step_q;
  logic                      busy_q;
  logic                      v_valid_q;
  logic        [        1:0] if_phase_q;
  logic signed [STATE_W-1:0] state_re_q;
  logic signed [STATE_W-1:0] state_im_q;
  logic signed [ DATA_W-1:0] v_re_q;
  logic signed [ DATA_W-1:0] v_im_q;
  logic signed [ DATA_W-1:0] if_q;
  logic                      state_sat_q;  // of this update, from the state step
  logic                      vout_sat_q;  // of this update, from the output rounding
  logic                      state_sat_out_q;
  logic                      out_sat_out_q;

  // Datapath registers, qualified by the schedule: no reset needed.
  logic signed [  CoefW-1:0] coef_a_q;
  logic signed [  CoefW-1:0] coef_b_q;
  logic signed [  CoefW-1:0] f_re_q;
  logic signed [  CoefW-1:0] f_im_q;
  logic signed [   ErrW-1:0] err_re_q;
  logic signed [   ErrW-1:0] err_im_q;
  logic signed [ DATA_W-1:0] vout_re_q;
  logic signed [ DATA_W-1:0] vout_im_q;

  // Multiplier pipeline
  logic signed [   MulW-1:0] mul_a_q;
  logic signed [   MulW-1:0] mul_b_q;
  logic signed [  ProdW-1:0] mul_p;
  logic                      op_valid_q;
  logic                      mul1_valid_q;
  logic                      mul2_valid_q;
  part_meta_t                op_meta_q;
  part_meta_t                mul1_meta_q;
  part_meta_t                mul2_meta_q;

  // Align stage: the partial product at its weight, inverted when subtracted
  logic                      align_valid_q;
  logic                      align_dest_q;
  logic                      align_cin_q;
  logic        [  HalfW-1:0] align_lo_q;
  logic        [  HalfW-1:0] align_hi_q;

  // Low-half stage: its carry goes to the high half one cycle later
  logic                      low_valid_q;
  logic                      low_dest_q;
  logic                      low_carry_q;
  logic        [  HalfW-1:0] low_hi_q;

  logic        [  HalfW-1:0] acc_lo_q                                                [2];
  logic        [  HalfW-1:0] acc_hi_q                                                [2];

  logic                      pipe_busy;
  assign pipe_busy = op_valid_q || mul1_valid_q || mul2_valid_q || align_valid_q || low_valid_q;

  // ---------------------------------------------------------------------------
  // Operand selection for the current step
  // ---------------------------------------------------------------------------
  logic                    step_dest;
  term_e                   step_term;
  logic                    step_x_high;
  logic                    step_y_high;
  logic                    step_y_is_err;
  logic                    step_y_is_im;
  logic signed [CoefW-1:0] step_coef;
  logic signed [CoefW-1:0] step_other;
  part_meta_t              step_meta;

  assign step_dest = step_q[4];
  assign step_term = term_e'(step_q[3:2]);
  assign step_x_high = step_q[1];
  assign step_y_high = step_q[0];
  // A and B pair with the state, F with e; Sr takes (vr, vi, er, ei) in term
  // order, Si the same with re and im swapped.
  assign step_y_is_err = (step_term == TermFre) || (step_term == TermFim);
  assign step_y_is_im = step_q[2] ^ step_dest;

  always_comb begin
    unique case (step_term)
      TermCoefA: step_coef = coef_a_q;
      TermCoefB: step_coef = coef_b_q;
      TermFre:   step_coef = f_re_q;
      TermFim:   step_coef = f_im_q;
    endcase
  end

  // The state sign-extended to the operand width.
  logic signed [CoefW-1:0] state_re_wide;
  logic signed [CoefW-1:0] state_im_wide;
  if (STATE_W < CoefW) begin : g_state_extend
    assign state_re_wide = {{(CoefW - STATE_W) {state_re_q[STATE_W-1]}}, state_re_q};
    assign state_im_wide = {{(CoefW - STATE_W) {state_im_q[STATE_W-1]}}, state_im_q};
  end else begin : g_state_full
    assign state_re_wide = state_re_q;
    assign state_im_wide = state_im_q;
  end

  always_comb begin
    if (step_y_is_err) begin
      step_other = step_y_is_im ? CoefW'(err_im_q) : CoefW'(err_re_q);
    end else begin
      step_other = step_y_is_im ? state_im_wide : state_re_wide;
    end
  end

  assign step_meta.dest = step_dest;
  assign step_meta.negate = term_negated(step_dest, step_term);
  assign step_meta.drive_term = step_y_is_err;
  assign step_meta.weight = {step_x_high && step_y_high, step_x_high ^ step_y_high};

  // ---------------------------------------------------------------------------
  // Shared multiplier (latency 2)
  // ---------------------------------------------------------------------------
  kudu_mul #(
      .A_W(MulW),
      .B_W(MulW)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a_q),
      .b_i  (mul_b_q),
      .p_o  (mul_p)
  );

  // ---------------------------------------------------------------------------
  // Align: constant shifts only, so this is a 6-way select, not a shifter
  // ---------------------------------------------------------------------------
  logic signed [AccW-1:0] prod_wide;
  logic        [AccW-1:0] prod_aligned;
  logic        [AccW-1:0] prod_signed;

  assign prod_wide = AccW'(mul_p);

  always_comb begin
    case ({
      mul2_meta_q.drive_term, mul2_meta_q.weight
    })
      {1'b0, WeightLow} : prod_aligned = prod_wide;
      {1'b0, WeightMid} : prod_aligned = prod_wide <<< PartW;
      {1'b0, WeightHigh} : prod_aligned = prod_wide <<< (2 * PartW);
      {1'b1, WeightLow} : prod_aligned = prod_wide <<< DriveShift;
      {1'b1, WeightMid} : prod_aligned = prod_wide <<< (PartW + DriveShift);
      {1'b1, WeightHigh} : prod_aligned = prod_wide <<< (2 * PartW + DriveShift);
      default: prod_aligned = '0;
    endcase
  end

  // Subtraction as ~x + 1: the inversion here, the +1 as the low half's carry in.
  assign prod_signed = mul2_meta_q.negate ? ~prod_aligned : prod_aligned;

  // ---------------------------------------------------------------------------
  // Accumulator halves
  // ---------------------------------------------------------------------------
  // Each half is one adder with a carry in: the carry rides in an extra low
  // bit of the operands (1 + cin makes the carry into bit 1), so the tool
  // sees a single 38-bit (low) or 37-bit (high) add, not two chained adds.
  // Bit 0 of each extended sum only generates the carry in.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HalfW+1:0] low_sum_ext;
  logic [  HalfW:0] high_sum_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  HalfW:0] low_sum;
  logic [HalfW-1:0] high_sum;
  assign low_sum_ext = {1'b0, acc_lo_q[align_dest_q], 1'b1} + {1'b0, align_lo_q, align_cin_q};
  assign high_sum_ext = {acc_hi_q[low_dest_q], 1'b1} + {low_hi_q, low_carry_q};
  assign low_sum = low_sum_ext[HalfW+1:1];
  assign high_sum = high_sum_ext[HalfW:1];

  // ---------------------------------------------------------------------------
  // State update: the sum already holds the rounding half, so round(S, 34)
  // is the top bits; then saturate to STATE_W.
  // ---------------------------------------------------------------------------
  logic signed [ SatInW-1:0] sum_re_top;
  logic signed [ SatInW-1:0] sum_im_top;
  logic signed [STATE_W-1:0] state_re_next;
  logic signed [STATE_W-1:0] state_im_next;
  logic signed [ DATA_W-1:0] vout_re_next;
  logic signed [ DATA_W-1:0] vout_im_next;
  logic                      state_re_sat;
  logic                      state_im_sat;
  logic                      vout_re_sat;
  logic                      vout_im_sat;

  assign sum_re_top = {acc_hi_q[DestRe], acc_lo_q[DestRe][HalfW-1:CoefFrac]};
  assign sum_im_top = {acc_hi_q[DestIm], acc_lo_q[DestIm][HalfW-1:CoefFrac]};

  kudu_round_sat #(
      .IN_W (SatInW),
      .SHIFT(0),
      .OUT_W(STATE_W)
  ) u_state_re_sat (
      .in_i (sum_re_top),
      .out_o(state_re_next),
      .sat_o(state_re_sat)
  );

  kudu_round_sat #(
      .IN_W (SatInW),
      .SHIFT(0),
      .OUT_W(STATE_W)
  ) u_state_im_sat (
      .in_i (sum_im_top),
      .out_o(state_im_next),
      .sat_o(state_im_sat)
  );

  // v_out = sat_N(round(v, SF - N + 1))
  kudu_round_sat #(
      .IN_W (STATE_W),
      .SHIFT(DriveShift),
      .OUT_W(DATA_W)
  ) u_vout_re_round (
      .in_i (state_re_q),
      .out_o(vout_re_next),
      .sat_o(vout_re_sat)
  );

  kudu_round_sat #(
      .IN_W (STATE_W),
      .SHIFT(DriveShift),
      .OUT_W(DATA_W)
  ) u_vout_im_round (
      .in_i (state_im_q),
      .out_o(vout_im_next),
      .sat_o(vout_im_sat)
  );

  // IF sample for the tick after the one the update belongs to.
  logic [1:0] next_phase;
  logic signed [DATA_W-1:0] if_next;
  logic if_neg_sat;
  assign next_phase = if_phase_q + 2'd1;
  // A negated phase clips only the most negative output.
  assign if_neg_sat = ((next_phase == IfPhaseNegQ) && (vout_im_q == DataMin)) ||
                      ((next_phase == IfPhaseNegI) && (vout_re_q == DataMin));

  always_comb begin
    unique case (next_phase)
      IfPhaseI: if_next = vout_re_q;
      IfPhaseNegQ: if_next = neg_sat(vout_im_q);
      IfPhaseNegI: if_next = neg_sat(vout_re_q);
      IfPhaseQ: if_next = vout_im_q;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fsm_q <= StIdle;
      step_q <= '0;
      busy_q <= 1'b0;
      v_valid_q <= 1'b0;
      if_phase_q <= '0;
      state_re_q <= '0;
      state_im_q <= '0;
      v_re_q <= '0;
      v_im_q <= '0;
      if_q <= '0;
      state_sat_q <= 1'b0;
      vout_sat_q <= 1'b0;
      state_sat_out_q <= 1'b0;
      out_sat_out_q <= 1'b0;
      op_valid_q <= 1'b0;
      mul1_valid_q <= 1'b0;
      mul2_valid_q <= 1'b0;
      align_valid_q <= 1'b0;
      low_valid_q <= 1'b0;
    end else begin
      v_valid_q <= 1'b0;
      op_valid_q <= 1'b0;
      mul1_valid_q <= op_valid_q;
      mul2_valid_q <= mul1_valid_q;
      align_valid_q <= mul2_valid_q;
      low_valid_q <= align_valid_q;
      case (fsm_q)
        StIdle: begin
          if (upd_i) begin
            fsm_q <= StIssue;
            step_q <= '0;
            busy_q <= 1'b1;
            if_phase_q <= if_phase_i;
            // A pulse's first sample starts from zero state.
            if (first_i) begin
              state_re_q <= '0;
              state_im_q <= '0;
            end
          end
        end
        StIssue: begin
          op_valid_q <= 1'b1;
          step_q <= step_q + StepW'(1);
          if (step_q == LastStep) begin
            fsm_q <= StDrain;
          end
        end
        StDrain: begin
          // The last high-half add has landed once the pipeline is empty.
          if (!pipe_busy) begin
            state_re_q <= state_re_next;
            state_im_q <= state_im_next;
            state_sat_q <= state_re_sat || state_im_sat;
            fsm_q <= StOutRound;
          end
        end
        StOutRound: begin
          vout_sat_q <= vout_re_sat || vout_im_sat;
          fsm_q <= StOutput;
        end
        StOutput: begin
          v_re_q <= vout_re_q;
          v_im_q <= vout_im_q;
          if_q <= if_next;
          state_sat_out_q <= state_sat_q;
          out_sat_out_q <= vout_sat_q || if_neg_sat;
          v_valid_q <= 1'b1;
          busy_q <= 1'b0;
          fsm_q <= StIdle;
        end
        default: begin
          fsm_q <= StIdle;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if ((fsm_q == StIdle) && upd_i) begin
      coef_a_q <= coef_a_i;
      coef_b_q <= coef_b_i;
      f_re_q   <= f_re_i;
      f_im_q   <= f_im_i;
      err_re_q <= ErrW'(drive_re_i) - ErrW'(beam_re_i);
      err_im_q <= ErrW'(drive_im_i) - ErrW'(beam_im_i);
    end
    if (fsm_q == StOutRound) begin
      vout_re_q <= vout_re_next;
      vout_im_q <= vout_im_next;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_a_q <= split_part(step_coef, step_x_high);
    mul_b_q <= split_part(step_other, step_y_high);
    op_meta_q <= step_meta;
    mul1_meta_q <= op_meta_q;
    mul2_meta_q <= mul1_meta_q;
    align_dest_q <= mul2_meta_q.dest;
    align_cin_q <= mul2_meta_q.negate;
    align_lo_q <= prod_signed[HalfW-1:0];
    align_hi_q <= prod_signed[AccW-1:HalfW];
    low_dest_q <= align_dest_q;
    low_carry_q <= low_sum[HalfW];
    low_hi_q <= align_hi_q;
  end

  // The accumulator starts at upd_i from the state the update reads.
  logic [AccW-1:0] start_re;
  logic [AccW-1:0] start_im;
  assign start_re = first_i ? acc_start('0) : acc_start(state_re_q);
  assign start_im = first_i ? acc_start('0) : acc_start(state_im_q);

  always_ff @(posedge clk_i) begin
    if ((fsm_q == StIdle) && upd_i) begin
      acc_lo_q[DestRe] <= start_re[HalfW-1:0];
      acc_hi_q[DestRe] <= start_re[AccW-1:HalfW];
      acc_lo_q[DestIm] <= start_im[HalfW-1:0];
      acc_hi_q[DestIm] <= start_im[AccW-1:HalfW];
    end else begin
      if (align_valid_q) begin
        acc_lo_q[align_dest_q] <= low_sum[HalfW-1:0];
      end
      if (low_valid_q) begin
        acc_hi_q[low_dest_q] <= high_sum;
      end
    end
  end

  assign busy_o = busy_q;
  assign v_valid_o = v_valid_q;
  assign v_re_o = v_re_q;
  assign v_im_o = v_im_q;
  assign if_o = if_q;
  assign state_sat_o = state_sat_out_q;
  assign out_sat_o = out_sat_out_q;

  // ---------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------
  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_emulator: DATA_W must lie in 16 .. 18");
  end
  if (STATE_W < DATA_W + 2 || STATE_W > 32) begin : g_bad_state_w
    $fatal(1, "kudu_emulator: STATE_W must lie in DATA_W + 2 .. 32");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  c_emu_state_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fsm_q == StDrain && !pipe_busy && (state_re_sat || state_im_sat));
  c_emu_output_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fsm_q == StOutRound && (vout_re_sat || vout_im_sat));
  c_emu_state_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fsm_q == StIdle && upd_i && first_i && (state_re_q != '0 || state_im_q != '0));

  // Edges since the reset released, up to UpdLatency: no $stable, |=> or ##N
  // below reaches the cycle before a reset, however short (the reset clears
  // the outputs and ends an update in flight).
  localparam int unsigned AgeW = $clog2(UpdLatency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(UpdLatency);
  logic [AgeW-1:0] reset_age_q;
  logic            past_valid;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  assign past_valid = (reset_age_q != '0);

  // One update at a time: upd_i only while idle.
  a_upd_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_i |-> !busy_o);
  // Fixed schedule: every update ends exactly UpdLatency cycles later, unless
  // a reset came in between.
  a_upd_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_i |-> ##UpdLatency (v_valid_o || (reset_age_q != AgeFull)));
  a_valid_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_valid_o |=> !past_valid || !v_valid_o);
  a_valid_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v_valid_o |-> !busy_o);
  a_busy_matches_fsm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == (fsm_q != StIdle));
  // The accumulator is only re-initialised with the pipeline empty.
  a_idle_pipe_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fsm_q == StIdle) |-> !pipe_busy);
  // Outputs change only at the end of an update.
  a_outputs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !v_valid_o |-> ##1 (!past_valid || v_valid_o || ($stable(
      v_re_o
  ) && $stable(
      v_im_o
  ) && $stable(
      if_o
  ) && $stable(
      state_sat_o
  ) && $stable(
      out_sat_o
  ))));
  // The coefficients and F hold through an update: the pole unit changes
  // (A, B) only in the cycle of upd_i, when they are taken.
  a_coef_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> past_valid && ($stable(
      coef_a_i
  ) && $stable(
      coef_b_i
  ) && $stable(
      f_re_i
  ) && $stable(
      f_im_i
  )));
  // A flagged clip leaves a component at a limit of its range.
  localparam logic signed [STATE_W-1:0] StateMax = {1'b0, {(STATE_W - 1) {1'b1}}};
  localparam logic signed [STATE_W-1:0] StateMin = {1'b1, {(STATE_W - 1) {1'b0}}};
  a_state_sat_at_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (v_valid_o && state_sat_o) |->
    (state_re_q inside {StateMax, StateMin} || state_im_q inside {StateMax, StateMin}));
  a_out_sat_at_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (v_valid_o && out_sat_o) |->
    (v_re_o inside {DataMax, DataMin} || v_im_o inside {DataMax, DataMin}));
`endif

endmodule
