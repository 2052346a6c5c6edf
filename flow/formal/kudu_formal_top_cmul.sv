// Formal stand-in for kudu_cmul in the top-level proofs: the latency-3 valid
// pipeline is kept and the products are free values, so the proofs hold for any
// arithmetic result. Formal only; the file is never synthesized or simulated.
module kudu_cmul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    valid_i,
    input  logic signed [  A_W-1:0] a_re_i,
    input  logic signed [  A_W-1:0] a_im_i,
    input  logic signed [  B_W-1:0] b_re_i,
    input  logic signed [  B_W-1:0] b_im_i,
    output logic                    valid_o,
    output logic signed [A_W+B_W:0] p_re_o,
    output logic signed [A_W+B_W:0] p_im_o
);

  localparam int unsigned Latency = 3;

  logic [Latency-1:0] valid_pipe_q;

  // Left undriven on purpose: the formal flow drives them with a new free
  // value in every cycle.
  (* anyseq *) logic signed [A_W+B_W:0] free_re;
  (* anyseq *) logic signed [A_W+B_W:0] free_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_pipe_q[Latency-1];
  assign p_re_o  = free_re;
  assign p_im_o  = free_im;

endmodule
