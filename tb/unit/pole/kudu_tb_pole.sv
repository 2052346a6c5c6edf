// Bench wrapper: the pole unit with the detuning generator that feeds it, wired as
// in kudu_llrf, so the look-ahead candidates arrive with the generator's own timing.
module kudu_tb_pole (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               load_i,
    input  logic               exact_i,
    input  logic signed [31:0] w_half_t_i,
    input  logic signed [31:0] start_i,
    input  logic signed [31:0] fill_slope_i,
    input  logic signed [31:0] flat_slope_i,
    input  logic               sample_i,
    input  logic               active_i,
    input  logic               first_i,
    input  logic        [ 1:0] slope_i,
    input  logic        [ 1:0] next_slope_i,
    output logic signed [31:0] dw_o,
    output logic signed [31:0] coef_a_o,
    output logic signed [31:0] coef_b_o
);

  kudu_pkg::slope_sel_e        slope;
  kudu_pkg::slope_sel_e        next_slope;
  logic signed          [31:0] dw_fill;
  logic signed          [31:0] dw_flat;

  assign slope      = kudu_pkg::slope_sel_e'(slope_i);
  assign next_slope = kudu_pkg::slope_sel_e'(next_slope_i);

  kudu_detuning u_detuning (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (sample_i),
      .first_i     (first_i),
      .slope_i     (slope),
      .start_i     (start_i),
      .fill_slope_i(fill_slope_i),
      .flat_slope_i(flat_slope_i),
      .dw_o        (dw_o),
      .dw_fill_o   (dw_fill),
      .dw_flat_o   (dw_flat)
  );

  kudu_pole u_pole (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (load_i),
      .exact_i     (exact_i),
      .w_half_t_i  (w_half_t_i),
      .sample_i    (sample_i),
      .active_i    (active_i),
      .first_i     (first_i),
      .slope_i     (slope),
      .next_slope_i(next_slope),
      .dw_i        (dw_o),
      .dw_fill_i   (dw_fill),
      .dw_flat_i   (dw_flat),
      .coef_a_o    (coef_a_o),
      .coef_b_o    (coef_b_o)
  );

endmodule
