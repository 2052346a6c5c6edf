// Test wrapper: kudu_sample_timer at the smallest legal SAMPLE_DIV (128) and
// at the default (500), on one clock and reset.
module kudu_tb_sample_timer (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       fast_tick_o,
    output logic       fast_pre_tick_o,
    output logic [1:0] fast_if_phase_o,
    output logic       slow_tick_o,
    output logic       slow_pre_tick_o,
    output logic [1:0] slow_if_phase_o
);

  kudu_sample_timer #(
      .SAMPLE_DIV(128)
  ) u_timer_fast (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tick_o    (fast_tick_o),
      .pre_tick_o(fast_pre_tick_o),
      .if_phase_o(fast_if_phase_o)
  );

  kudu_sample_timer #(
      .SAMPLE_DIV(500)
  ) u_timer_slow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tick_o    (slow_tick_o),
      .pre_tick_o(slow_pre_tick_o),
      .if_phase_o(slow_if_phase_o)
  );

endmodule
