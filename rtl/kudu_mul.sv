// Pipelined signed multiplier, latency MulLatency = 2 cycles, free running.
// Stage 1 forms two partial products (A_W x B_W/2); stage 2 adds them, so no
// stage holds more than half an 18x18 product or one add.
module kudu_mul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18
) (
    input  logic                      clk_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  localparam int unsigned LoW = B_W / 2;
  localparam int unsigned HiW = B_W - LoW;
  localparam int unsigned ProdW = A_W + B_W;

  // Datapath flops: unreset; the user qualifies them with its own valid pipeline.
  logic signed [  A_W+LoW:0] pp_lo_q;  // a times the unsigned low half of b
  logic signed [A_W+HiW-1:0] pp_hi_q;  // a times the signed high half of b

  always_ff @(posedge clk_i) begin
    pp_lo_q <= a_i * $signed({1'b0, b_i[LoW-1:0]});
    pp_hi_q <= a_i * $signed(b_i[B_W-1:LoW]);
  end

  always_ff @(posedge clk_i) begin
    p_o <= (ProdW'(pp_hi_q) <<< LoW) + ProdW'(pp_lo_q);
  end

  if (B_W < 2) begin : g_bad_params
    $fatal(1, "kudu_mul: B_W must be at least 2");
  end

endmodule
