// Formal stand-in for kudu_iq_detector in the top-level proofs: the registered
// valid of latency 1 is kept and I and Q are free values. Formal only; the file
// is never synthesized or simulated.
module kudu_iq_detector #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [DATA_W-1:0] x_i,
    input  logic        [       1:0] phase_i,
    output logic                     valid_o,
    output logic signed [DATA_W-1:0] i_o,
    output logic signed [DATA_W-1:0] q_o
);

  logic valid_q;

  // Left undriven on purpose: the formal flow drives them with free values.
  (* anyseq *) logic signed [DATA_W-1:0] free_i;
  (* anyseq *) logic signed [DATA_W-1:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  assign valid_o = valid_q;
  assign i_o     = free_i;
  assign q_o     = free_q;

endmodule
