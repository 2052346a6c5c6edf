// Formal stand-in for kudu_pole in the top-level proofs: a pure datapath unit
// (the pole coefficients), so both outputs are free values. Formal only; the
// file is never synthesized or simulated.
module kudu_pole (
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

  // Left undriven on purpose: the formal flow drives them with free values.
  (* anyseq *)logic signed [31:0] free_a;
  (* anyseq *)logic signed [31:0] free_b;

  assign coef_a_o = free_a;
  assign coef_b_o = free_b;

endmodule
