// Formal stand-in for kudu_mul in the top-level proofs (the monitor's squares):
// the product is a free value in every cycle. Formal only; the file is never
// synthesized or simulated.
module kudu_mul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18
) (
    input  logic                      clk_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  // Left undriven on purpose: the formal flow drives it with a free value.
  (* anyseq *) logic signed [A_W+B_W-1:0] free_product;

  assign p_o = free_product;

endmodule
