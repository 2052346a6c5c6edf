// Squared drive magnitude s = re^2 + im^2, exact: two pipelined squares
// (latency 2), then their sum as a combinational add for the table read cycle.
module kudu_predistort_mag #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                       clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       valid_i,
    input  logic signed [  DATA_W-1:0] re_i,
    input  logic signed [  DATA_W-1:0] im_i,
    output logic                       valid_o,
    output logic        [2*DATA_W-1:0] sq_sum_o
);

  localparam int unsigned ProdW = 2 * DATA_W;
  localparam int unsigned MulLatency = 2;

  logic signed [ProdW-1:0] sq_re;
  logic signed [ProdW-1:0] sq_im;
  logic [MulLatency-1:0] valid_pipe_q;

  kudu_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_sq_re (
      .clk_i(clk_i),
      .a_i  (re_i),
      .b_i  (re_i),
      .p_o  (sq_re)
  );

  kudu_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_sq_im (
      .clk_i(clk_i),
      .a_i  (im_i),
      .b_i  (im_i),
      .p_o  (sq_im)
  );

  // Each square is at most 2^(2N-2), so the sum of two is at most 2^(2N-1) and
  // fits 2N bits unsigned.
  assign sq_sum_o = $unsigned(sq_re) + $unsigned(sq_im);

  // The squares are unreset; this reset valid pipeline qualifies them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[MulLatency-2:0], valid_i};
    end
  end

  assign valid_o = valid_pipe_q[MulLatency-1];

  if (DATA_W < 2) begin : g_bad_params
    $fatal(1, "kudu_predistort_mag: DATA_W must be at least 2");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to MulLatency: no check below compares
  // with, or waits across, a cycle before a reset, however short.
  localparam int unsigned AgeW = $clog2(MulLatency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(MulLatency);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({re_i, im_i}));
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##MulLatency (valid_o || (reset_age_q != AgeFull)));
  // The reset clears the valid pipeline, so no square is due in the first edges.
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (reset_age_q == AgeFull) && $past(
      valid_i, MulLatency
  ));
  a_squares_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !sq_re[ProdW-1] && !sq_im[ProdW-1]);
`endif

endmodule
