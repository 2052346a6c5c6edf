// Equivalence harness for the pole unit's reset-value mutant: kudu_pole with its
// reset held low in the first cycle, so that the proof starts from reset.
module kudu_mutant_pole_por (
    input  logic                        clk_i,
    input  logic                        rst_ni,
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

  // Power-on reset of the proof only: the solver's first cycle is a reset cycle,
  // as it is on silicon, where rst_ni is low at power-up. The initial value is
  // the point of this harness (the solver starts from it), so its warning is
  // waived; it is never part of the design.
  /* verilator lint_off PROCASSINIT */
  logic por_done_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic pole_rst_n;

  always_ff @(posedge clk_i) begin
    por_done_q <= 1'b1;
  end

  assign pole_rst_n = rst_ni && por_done_q;

  kudu_pole u_pole (
      .clk_i       (clk_i),
      .rst_ni      (pole_rst_n),
      .load_i      (load_i),
      .exact_i     (exact_i),
      .w_half_t_i  (w_half_t_i),
      .sample_i    (sample_i),
      .active_i    (active_i),
      .first_i     (first_i),
      .slope_i     (slope_i),
      .next_slope_i(next_slope_i),
      .dw_i        (dw_i),
      .dw_fill_i   (dw_fill_i),
      .dw_flat_i   (dw_flat_i),
      .coef_a_o    (coef_a_o),
      .coef_b_o    (coef_b_o)
  );

endmodule
