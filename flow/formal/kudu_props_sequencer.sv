// Port properties of kudu_sequencer: the active set loads only in the pre-tick
// cycle of wait-start, the ADC delay moves only with it, and the sample role's
// last and next_slope agree with its phase. One expression each under FORMAL;
// concurrent SVA otherwise.
module kudu_props_sequencer (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         pre_tick_i,
    input logic                         load_active_o,
    input kudu_pkg::phase_e             phase_o,
    input logic                   [3:0] adc_delay_o,
    input kudu_pkg::sample_role_t       role_o,
    // The slope of the next sample by the unit's own counters, and whether it
    // still has samples to run, for the inductive link only.
    input kudu_pkg::slope_sel_e         kind_slope_i,
    input logic                         run_i
);

  import kudu_pkg::*;

  localparam logic [AdcDelayW-1:0] DelayMax = AdcDelayW'(AdcDelayMax);

  // The previous cycle's outputs, so every property below is one expression;
  // past_valid_q: one edge out of reset, so the concurrent form's $stable and
  // $past do not reach the cycle before a reset, however short.
  logic                         past_valid_q;
  logic                         load_past_q;
  logic         [AdcDelayW-1:0] delay_past_q;
  sample_role_t                 role_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      load_past_q  <= 1'b0;
      delay_past_q <= '0;
      role_past_q  <= '0;
    end else begin
      past_valid_q <= 1'b1;
      load_past_q  <= load_active_o;
      delay_past_q <= adc_delay_o;
      role_past_q  <= role_o;
    end
  end

  // A new sample of the same pulse has begun: the next index, both active.
  logic next_sample;
  // A sample that is not the pulse's last.
  logic running;
  assign next_sample = role_past_q.active && !role_past_q.last && role_o.active &&
      (role_o.index == role_past_q.index + SampleIdxW'(1));
  assign running = role_o.active && !role_o.last;

`ifdef FORMAL
  // The active set loads only at the pre-tick before the first sample.
  p_load_in_load_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_active_o || (pre_tick_i && (phase_o == PhWaitStart)));
  // The ADC delay moves only with the active-set load, and stays in range.
  p_adc_delay_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (adc_delay_o == delay_past_q) || load_past_q);
  p_adc_delay_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_delay_o <= DelayMax);
  // last and next_slope: the last sample is active and has no next slope; the
  // codes are legal; phases run fill, flattop, decay, never back.
  p_last_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !role_o.last || role_o.active);
  p_last_no_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !role_o.last || (role_o.next_slope == SlopeNone));
  p_slope_codes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (role_o.slope != 2'd3) && (role_o.next_slope != 2'd3));
  p_flat_not_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(role_o.active && (role_o.slope == SlopeFlat)) || (role_o.next_slope != SlopeFill));
  p_decay_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(role_o.active && (role_o.slope == SlopeNone)) || (role_o.next_slope == SlopeNone));
  // The slope a sample announced for the next is the one the next sample has.
  p_next_slope_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !next_sample || (role_o.slope == role_past_q.next_slope));
  // The links: a sample that is not the last runs in fill, flattop or decay,
  // more samples follow it, and its next_slope is the unit's next sample kind.
  p_running_in_sample_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !running || ((phase_o == PhFill) || (phase_o == PhFlattop) || (phase_o == PhDecay)));
  p_running_sample_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running || run_i);
  p_next_slope_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running || (role_o.next_slope == kind_slope_i));
`else
  p_load_in_load_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_active_o |-> pre_tick_i && phase_o == PhWaitStart);
  p_adc_delay_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      adc_delay_o
  ) |-> $past(
      load_active_o
  ));
  p_adc_delay_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_delay_o <= DelayMax);
  p_last_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) role_o.last |-> role_o.active);
  p_last_no_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) role_o.last |-> role_o.next_slope == SlopeNone);
  p_slope_codes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) role_o.slope != 2'd3 && role_o.next_slope != 2'd3);
  p_flat_not_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_o.active && role_o.slope == SlopeFlat |-> role_o.next_slope != SlopeFill);
  p_decay_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_o.active && role_o.slope == SlopeNone |-> role_o.next_slope == SlopeNone);
  p_next_slope_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_sample |-> role_o.slope == role_past_q.next_slope);
  p_running_in_sample_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> phase_o inside {PhFill, PhFlattop, PhDecay});
  p_running_sample_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> run_i);
  p_next_slope_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> role_o.next_slope == kind_slope_i);
`endif

endmodule
