// Detuning generator: the broken line of the reference paper (section 4.2)
// as a 48-bit accumulator with LSB 2^-50, stepped in each sample's decision
// cycle. Both candidate sums are formed ahead in two-stage split adds (24-bit
// halves, registered carry), so the step is a select and dw_o is valid in the
// next cycle; the candidates also go out for the pole unit's look-ahead.
module kudu_detuning (
    input  logic                        clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        sample_i,
    input  logic                        first_i,
    input  kudu_pkg::slope_sel_e        slope_i,
    input  logic signed          [31:0] start_i,
    input  logic signed          [31:0] fill_slope_i,
    input  logic signed          [31:0] flat_slope_i,
    output logic signed          [31:0] dw_o,
    output logic signed          [31:0] dw_fill_o,
    output logic signed          [31:0] dw_flat_o
);

  localparam int unsigned AccW = kudu_pkg::DetAccW;  // 48
  localparam int unsigned HalfW = AccW / 2;  // 24
  localparam int unsigned OutW = kudu_pkg::EFmtW;  // 32
  // detune_start (LSB 2^-34) and slopes (LSB 2^-46) moved to LSB 2^-50.
  localparam int unsigned StartShift = kudu_pkg::DetAccFrac - kudu_pkg::EFmtFrac;  // 16
  localparam int unsigned SlopeShift = kudu_pkg::DetAccFrac - kudu_pkg::SlopeFrac;  // 4
  localparam int unsigned OutShift = AccW - OutW;  // dw = floor(acc / 2^16)

  // One candidate per slope.
  localparam int unsigned NumCand = 2;
  localparam int unsigned CandFill = 0;
  localparam int unsigned CandFlat = 1;
  // Low half registered, then high half and saturation registered: a
  // candidate is right once acc and its slope have held for three cycles,
  // the one of the step included.
  localparam int unsigned SettleCycles = 3;

  localparam logic signed [AccW-1:0] AccMax = {1'b0, {(AccW - 1) {1'b1}}};
  localparam logic signed [AccW-1:0] AccMin = {1'b1, {(AccW - 1) {1'b0}}};

  // What the decision cycle does to the accumulator.
  typedef enum logic [1:0] {
    OpHold = 2'd0,  // decay, between pulses, suppressed sample: acc holds
    OpLoad = 2'd1,  // first sample: acc = start * 2^16
    OpFill = 2'd2,  // fill sample: acc = the fill candidate
    OpFlat = 2'd3   // flattop sample: acc = the flattop candidate
  } det_op_e;

  det_op_e                 op;
  logic signed [ AccW-1:0] acc_q;
  logic signed [ AccW-1:0] start_acc;
  logic signed [ AccW-1:0] addend     [NumCand];
  logic signed [ AccW-1:0] cand_q     [NumCand];
  logic        [HalfW-1:0] low_sum_q  [NumCand];
  logic                    low_carry_q[NumCand];

  assign start_acc        = AccW'(start_i) <<< StartShift;
  assign addend[CandFill] = AccW'(fill_slope_i) <<< SlopeShift;
  assign addend[CandFlat] = AccW'(flat_slope_i) <<< SlopeShift;

  // Candidate sums sat_48(acc + slope * 2^4). acc changes only at a step and
  // the slopes only at the active-set load, both well ahead of the next step
  // that uses a candidate, so the adds run off the critical decision cycle.
  for (genvar cand = 0; cand < NumCand; cand++) begin : g_cand
    // Stage 1: low half and its carry.
    logic [HalfW:0] low_sum;
    assign low_sum = {1'b0, acc_q[HalfW-1:0]} + {1'b0, addend[cand][HalfW-1:0]};

    // Stage 2: high half with the registered carry, then saturation.
    logic [HalfW-1:0] acc_hi;
    logic [HalfW-1:0] addend_hi;
    logic [HalfW-1:0] high_sum;
    logic             overflow;
    assign acc_hi    = acc_q[AccW-1:HalfW];
    assign addend_hi = addend[cand][AccW-1:HalfW];
    // The carry rides in an extra low bit (1 + carry), so this is one adder.
    // Bit 0 of the extended sum only generates the carry in.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [HalfW:0] high_sum_ext;
    /* verilator lint_on UNUSEDSIGNAL */
    assign high_sum_ext = {acc_hi, 1'b1} + {addend_hi, low_carry_q[cand]};
    assign high_sum = high_sum_ext[HalfW:1];
    // Signed overflow: both operands of one sign, the sum of the other.
    assign overflow     = (acc_hi[HalfW-1] == addend_hi[HalfW-1]) &&
                          (high_sum[HalfW-1] != acc_hi[HalfW-1]);

    // Reset with the accumulator so no candidate ever holds an unknown.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_sum_q[cand]   <= '0;
        low_carry_q[cand] <= 1'b0;
        cand_q[cand]      <= '0;
      end else begin
        low_sum_q[cand]   <= low_sum[HalfW-1:0];
        low_carry_q[cand] <= low_sum[HalfW];
        if (overflow) begin
          cand_q[cand] <= addend_hi[HalfW-1] ? AccMin : AccMax;
        end else begin
          cand_q[cand] <= {high_sum, low_sum_q[cand]};
        end
      end
    end
  end

  always_comb begin
    op = OpHold;
    if (sample_i) begin
      if (first_i) begin
        op = OpLoad;
      end else if (slope_i == kudu_pkg::SlopeFill) begin
        op = OpFill;
      end else if (slope_i == kudu_pkg::SlopeFlat) begin
        op = OpFlat;
      end
    end
  end

  // The step itself is a select of settled values, so dw_o follows from a
  // flop in the cycle after the decision, when the emulator takes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      case (op)
        OpLoad:  acc_q <= start_acc;
        OpFill:  acc_q <= cand_q[CandFill];
        OpFlat:  acc_q <= cand_q[CandFlat];
        default: acc_q <= acc_q;
      endcase
    end
  end

  // floor(acc / 2^16): the E-format detuning, at most one LSB low.
  assign dw_o = acc_q[AccW-1:OutShift];

  // The detuning a fill or a flattop step would give from the present acc:
  // right from the third cycle after acc or a slope last changed, the step's
  // own cycle counted, and held until the next step.
  assign dw_fill_o = cand_q[CandFill][AccW-1:OutShift];
  assign dw_flat_o = cand_q[CandFlat][AccW-1:OutShift];

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  // A step that takes a saturated candidate: the accumulator clips.
  logic cand_sat_q[NumCand];
  for (genvar cand = 0; cand < NumCand; cand++) begin : g_cand_sat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_sat_q[cand] <= 1'b0;
      end else begin
        cand_sat_q[cand] <= g_cand[cand].overflow;
      end
    end
  end
  c_det_acc_sat_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op == OpFill && cand_sat_q[CandFill]);
  c_det_acc_sat_flat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) op == OpFlat && cand_sat_q[CandFlat]);

  localparam int unsigned HeldW = $clog2(SettleCycles + 1);

  // Settling monitor: cycles, this one included, that acc and both slope
  // inputs have held their present values; leaving reset counts as a change
  // because the candidate stages restart then.
  logic                    inputs_changed;
  logic        [HeldW-1:0] held_cycles;
  logic        [HeldW-1:0] held_cycles_q;
  logic signed [ AccW-1:0] acc_seen_q;
  logic signed [     31:0] fill_seen_q;
  logic signed [     31:0] flat_seen_q;
  logic                    step_uses_cand;
  logic signed [ AccW-1:0] step_addend;

  assign inputs_changed = (acc_q != acc_seen_q) || (fill_slope_i != fill_seen_q) ||
                          (flat_slope_i != flat_seen_q);
  always_comb begin
    if (inputs_changed || (held_cycles_q == '0)) begin
      held_cycles = HeldW'(1);
    end else if (held_cycles_q == HeldW'(SettleCycles)) begin
      held_cycles = held_cycles_q;
    end else begin
      held_cycles = held_cycles_q + HeldW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cycles_q <= '0;
      acc_seen_q    <= '0;
      fill_seen_q   <= '0;
      flat_seen_q   <= '0;
    end else begin
      held_cycles_q <= held_cycles;
      acc_seen_q    <= acc_q;
      fill_seen_q   <= fill_slope_i;
      flat_seen_q   <= flat_slope_i;
    end
  end

  assign step_uses_cand = (op == OpFill) || (op == OpFlat);
  assign step_addend    = (op == OpFill) ? addend[CandFill] : addend[CandFlat];

  // One edge out of reset: no |=> below is judged on the reset state, however
  // short the reset (the reset clears acc, which a step or hold cannot explain).
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // One decision cycle per sample: samples are many cycles apart.
  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_i |=> !past_valid_q || !sample_i);
  a_slope_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_i |-> (slope_i inside {kudu_pkg::SlopeNone, kudu_pkg::SlopeFill, kudu_pkg::SlopeFlat}));
  // A step never selects a candidate whose split add has not settled.
  a_cand_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_uses_cand |-> (held_cycles >= HeldW'(SettleCycles)));
  // Between steps the accumulator holds.
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (op == OpHold) |=> !past_valid_q || $stable(
      acc_q
  ));
  // A first sample loads the start value exactly.
  a_load_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (op == OpLoad) |=> !past_valid_q || (acc_q == $past(
      start_acc
  )));
  // A step moves acc the way of its slope or stops at a limit: it never wraps.
  a_step_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_uses_cand |=> !past_valid_q ||
      ($past(
      step_addend
  ) >= 0 ? (acc_q >= $past(
      acc_q
  )) : (acc_q <= $past(
      acc_q
  ))));
`endif

endmodule
