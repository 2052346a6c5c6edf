// Pipelined exact complex multiplier: four kudu_mul (latency 2) and one
// add/subtract stage, latency 3; p = a·b at A_W+B_W+1 bits, never rounded.
module kudu_cmul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18
) (
    input  logic                    clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    valid_i,
    input  logic signed [  A_W-1:0] a_re_i,
    input  logic signed [  A_W-1:0] a_im_i,
    input  logic signed [  B_W-1:0] b_re_i,
    input  logic signed [  B_W-1:0] b_im_i,
    output logic                    valid_o,
    output logic signed [A_W+B_W:0] p_re_o,
    output logic signed [A_W+B_W:0] p_im_o
);

  localparam int unsigned MulLatency = 2;
  localparam int unsigned Latency = MulLatency + 1;  // plus the add/subtract stage
  localparam int unsigned ProdW = A_W + B_W;

  logic signed [ProdW-1:0] prod_re_re;
  logic signed [ProdW-1:0] prod_im_im;
  logic signed [ProdW-1:0] prod_re_im;
  logic signed [ProdW-1:0] prod_im_re;
  logic [Latency-1:0] valid_pipe_q;
  logic signed [ProdW:0] sum_re_q;
  logic signed [ProdW:0] sum_im_q;

  kudu_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_re_re (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (b_re_i),
      .p_o  (prod_re_re)
  );

  kudu_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_im_im (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (b_im_i),
      .p_o  (prod_im_im)
  );

  kudu_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_re_im (
      .clk_i(clk_i),
      .a_i  (a_re_i),
      .b_i  (b_im_i),
      .p_o  (prod_re_im)
  );

  kudu_mul #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_mul_im_re (
      .clk_i(clk_i),
      .a_i  (a_im_i),
      .b_i  (b_re_i),
      .p_o  (prod_im_re)
  );

  // One extra bit keeps the sum exact: (-2^(A-1))·(-2^(B-1)) twice is 2^(A+B-1).
  always_ff @(posedge clk_i) begin
    sum_re_q <= {prod_re_re[ProdW-1], prod_re_re} - {prod_im_im[ProdW-1], prod_im_im};
    sum_im_q <= {prod_re_im[ProdW-1], prod_re_im} + {prod_im_re[ProdW-1], prod_im_re};
  end

  // The products are unreset; this reset valid pipeline qualifies them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[Latency-2:0], valid_i};
    end
  end

  assign valid_o = valid_pipe_q[Latency-1];
  assign p_re_o  = sum_re_q;
  assign p_im_o  = sum_im_q;

`ifndef SYNTHESIS
  logic [2*(A_W+B_W)-1:0] operands;
  assign operands = {a_re_i, a_im_i, b_re_i, b_im_i};
  a_operands_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(operands));
  // Edges since the reset released, up to Latency: neither check below spans
  // a reset, however short; the reset clears the valid pipeline, so no result
  // is due in the first Latency edges.
  localparam int unsigned AgeW = $clog2(Latency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(Latency);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##Latency (valid_o || (reset_age_q != AgeFull)));
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (reset_age_q == AgeFull) && $past(
      valid_i, Latency
  ));
`endif

endmodule
