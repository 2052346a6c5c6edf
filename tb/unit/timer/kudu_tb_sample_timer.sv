// Test wrapper: kudu_sample_timer at the smallest legal SAMPLE_DIV (128) and
// at the default (500), on one clock and reset, each with its own ADC delay.
module kudu_tb_sample_timer (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [3:0] fast_adc_delay_i,
    output logic       fast_tick_o,
    output logic       fast_pre_tick_o,
    output logic [1:0] fast_if_phase_o,
    output logic       fast_capture_o,
    input  logic [3:0] slow_adc_delay_i,
    output logic       slow_tick_o,
    output logic       slow_pre_tick_o,
    output logic [1:0] slow_if_phase_o,
    output logic       slow_capture_o
);

  kudu_sample_timer #(
      .SAMPLE_DIV(128)
  ) u_timer_fast (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_delay_i(fast_adc_delay_i),
      .tick_o     (fast_tick_o),
      .pre_tick_o (fast_pre_tick_o),
      .if_phase_o (fast_if_phase_o),
      .capture_o  (fast_capture_o)
  );

  kudu_sample_timer #(
      .SAMPLE_DIV(500)
  ) u_timer_slow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_delay_i(slow_adc_delay_i),
      .tick_o     (slow_tick_o),
      .pre_tick_o (slow_pre_tick_o),
      .if_phase_o (slow_if_phase_o),
      .capture_o  (slow_capture_o)
  );

endmodule
