// Formal stand-in for kudu_detuning in the top-level proofs: a pure datapath
// unit, so every output is a free value. Formal only; the file is never
// synthesized or simulated.
module kudu_detuning (
    input  logic                        clk_i,
    input  logic                        rst_ni,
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

  // Left undriven on purpose: the formal flow drives them with free values.
  (* anyseq *)logic signed [31:0] free_dw;
  (* anyseq *)logic signed [31:0] free_dw_fill;
  (* anyseq *)logic signed [31:0] free_dw_flat;

  assign dw_o      = free_dw;
  assign dw_fill_o = free_dw_fill;
  assign dw_flat_o = free_dw_flat;

endmodule
