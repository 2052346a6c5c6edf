// Sample timer: one tick every SAMPLE_DIV cycles, a pre-tick the cycle before,
// the free-running IF phase (tick count modulo 4, never reset by a pulse) and
// the ADC capture strobe, adc_delay_i cycles after each tick.
module kudu_sample_timer #(
    parameter int unsigned SAMPLE_DIV = 500
) (
    input  logic                           clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [kudu_pkg::AdcDelayW-1:0] adc_delay_i,
    output logic                           tick_o,
    output logic                           pre_tick_o,
    output logic [                    1:0] if_phase_o,
    output logic                           capture_o
);

  localparam int unsigned MinSampleDiv = 128;  // controller + emulator + active-set load
  localparam int unsigned MaxSampleDiv = 65535;
  localparam int unsigned CountW = $clog2(SAMPLE_DIV);
  localparam int unsigned DelayW = kudu_pkg::AdcDelayW;
  localparam logic [CountW-1:0] LastCount = CountW'(SAMPLE_DIV - 1);
  localparam logic [CountW-1:0] PreTickCount = CountW'(SAMPLE_DIV - 2);
  localparam logic [DelayW-1:0] DelayMax = DelayW'(kudu_pkg::AdcDelayMax);
  // The phase register holds the phase of the latest tick; before the first tick it
  // holds the phase "before 0", so the first tick after reset shows phase 0.
  localparam logic [1:0] PhaseBeforeFirst = 2'd3;

  logic [CountW-1:0] count_q;
  logic              tick_q;
  logic              pre_tick_q;
  logic [       1:0] phase_q;
  logic              count_wrap;
  logic              ticked_q;  // a tick has come since reset, this cycle's included
  logic [DelayW-1:0] delay_eff;

  // Count 0 .. SAMPLE_DIV-1 from reset release; the tick flop rises on the edge
  // that wraps the count, so the first tick is the SAMPLE_DIV-th edge out of reset.
  assign count_wrap = (count_q == LastCount);

  // Delays above the specification's maximum act as the maximum.
  assign delay_eff  = (adc_delay_i > DelayMax) ? DelayMax : adc_delay_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tick_q     <= 1'b0;
      pre_tick_q <= 1'b0;
      phase_q    <= PhaseBeforeFirst;
      ticked_q   <= 1'b0;
    end else begin
      count_q    <= count_wrap ? '0 : count_q + CountW'(1);
      tick_q     <= count_wrap;
      pre_tick_q <= (count_q == PreTickCount);
      if (count_wrap) begin
        phase_q  <= phase_q + 2'd1;
        ticked_q <= 1'b1;
      end
    end
  end

  assign tick_o = tick_q;
  assign pre_tick_o = pre_tick_q;
  assign if_phase_o = phase_q;
  // The count is 0 in the tick cycle, so the capture is the cycle the count
  // equals the delay; none before the first tick after reset. The compare uses
  // this cycle's delay: one loaded at the pre-tick already holds at the tick,
  // so a change of delay never gives a second capture or loses one.
  assign capture_o = ticked_q && (count_q == CountW'(delay_eff));

  if (SAMPLE_DIV < MinSampleDiv || SAMPLE_DIV > MaxSampleDiv) begin : g_bad_sample_div
    $fatal(1, "kudu_sample_timer: SAMPLE_DIV must be in 128 .. 65535");
  end

`ifndef SYNTHESIS
  // One edge out of reset: no $past, $stable or |=> below reaches the cycle
  // before a reset, however short. The reset clears tick and ticked_q, so the
  // checks that need a past cycle also hold that none is due at the first edge.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_pre_tick_before_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_tick_o |=> !past_valid_q || tick_o);
  a_tick_after_pre_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |-> past_valid_q && $past(
      pre_tick_o
  ));
  a_tick_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |=> !past_valid_q || !tick_o);
  // Ticks come exactly SAMPLE_DIV cycles apart: the count restarts at each tick.
  a_tick_at_count_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o |-> count_q == '0 && ticked_q);
  // The capture lies within the maximum delay after a tick, with the tick at zero.
  a_capture_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_o |-> count_q <= CountW'(DelayMax));
  // The delay may change only where no capture can be pending: it holds from the
  // cycle after a tick through the largest capture cycle (the sequencer moves it
  // at the active-set load, so a new value first shows in a tick cycle).
  a_delay_stable_to_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ticked_q && count_q != '0 && count_q <= CountW'(DelayMax) |-> past_valid_q && $stable(
      adc_delay_i
  ));
  a_capture_with_tick_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o && delay_eff == '0 |-> capture_o);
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
