// Sample timer: one tick every SAMPLE_DIV cycles, a pre-tick the cycle before,
// and the free-running IF phase (tick count modulo 4, never reset by a pulse).
module kudu_sample_timer #(
    parameter int unsigned SAMPLE_DIV = 500
) (
    input  logic       clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic       tick_o,
    output logic       pre_tick_o,
    output logic [1:0] if_phase_o
);

  localparam int unsigned MinSampleDiv = 128;  // controller + emulator + active-set load
  localparam int unsigned MaxSampleDiv = 65535;
  localparam int unsigned CountW = $clog2(SAMPLE_DIV);
  localparam logic [CountW-1:0] LastCount = CountW'(SAMPLE_DIV - 1);
  localparam logic [CountW-1:0] PreTickCount = CountW'(SAMPLE_DIV - 2);
  // The phase register holds the phase of the latest tick; before the first tick it
  // holds the phase "before 0", so the first tick after reset shows phase 0.
  localparam logic [1:0] PhaseBeforeFirst = 2'd3;

  logic [CountW-1:0] count_q;
  logic              tick_q;
  logic              pre_tick_q;
  logic [       1:0] phase_q;
  logic              count_wrap;

  // Count 0 .. SAMPLE_DIV-1 from reset release; the tick flop rises on the edge
  // that wraps the count, so the first tick is the SAMPLE_DIV-th edge out of reset.
  assign count_wrap = (count_q == LastCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tick_q     <= 1'b0;
      pre_tick_q <= 1'b0;
      phase_q    <= PhaseBeforeFirst;
    end else begin
      count_q    <= count_wrap ? '0 : count_q + CountW'(1);
      tick_q     <= count_wrap;
      pre_tick_q <= (count_q == PreTickCount);
      if (count_wrap) begin
        phase_q <= phase_q + 2'd1;
      end
    end
  end

  assign tick_o = tick_q;
  assign pre_tick_o = pre_tick_q;
  assign if_phase_o = phase_q;

  if (SAMPLE_DIV < MinSampleDiv || SAMPLE_DIV > MaxSampleDiv) begin : g_bad_sample_div
    $fatal(1, "kudu_sample_timer: SAMPLE_DIV must be in 128 .. 65535");
  end

`ifndef SYNTHESIS
  a_pre_tick_before_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_tick_o |=> tick_o);
  a_tick_after_pre_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |-> $past(pre_tick_o));
  a_tick_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |=> !tick_o);
  // Ticks come exactly SAMPLE_DIV cycles apart: the count restarts at each tick.
  a_tick_at_count_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |-> count_q == '0);
  // The phase moves only at a tick, and then by one.
  logic [1:0] phase_past_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_past_q <= PhaseBeforeFirst;
    end else begin
      phase_past_q <= phase_q;
    end
  end
  a_phase_changes_only_at_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) if_phase_o != phase_past_q |-> tick_o);
  a_phase_advances_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick_o |-> if_phase_o == phase_past_q + 2'd1);
`endif

endmodule
