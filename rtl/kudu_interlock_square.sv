// Squared magnitude re^2 + im^2 of a complex sample, exact: two pipelined
// multiplies (latency 2) and one add; the sum is loaded when load_i is high.
module kudu_interlock_square #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                       clk_i,
    // Used only by the assertions (their disable iff): the unit is datapath
    // without reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic signed [  DATA_W-1:0] re_i,
    input  logic signed [  DATA_W-1:0] im_i,
    input  logic                       load_i,
    output logic        [2*DATA_W-1:0] mag_sq_o
);

  localparam int unsigned ProdW = 2 * DATA_W;
  localparam int unsigned MagW = 2 * DATA_W;

  logic signed [ProdW-1:0] re_sq;
  logic signed [ProdW-1:0] im_sq;
  logic        [ MagW-1:0] sum;

  kudu_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_re_sq (
      .clk_i(clk_i),
      .a_i  (re_i),
      .b_i  (re_i),
      .p_o  (re_sq)
  );

  kudu_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_im_sq (
      .clk_i(clk_i),
      .a_i  (im_i),
      .b_i  (im_i),
      .p_o  (im_sq)
  );

  // A square is at most 2^(2*DATA_W-2), so the sum of two fits MagW bits unsigned.
  assign sum = $unsigned(re_sq) + $unsigned(im_sq);

  // Datapath flop: unreset, qualified by the caller's valid pipeline.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      mag_sq_o <= sum;
    end
  end

  if (DATA_W < 2) begin : g_bad_params
    $fatal(1, "kudu_interlock_square: DATA_W must be at least 2");
  end

`ifndef SYNTHESIS
  // A square of a two's complement value is never negative.
  a_squares_nonnegative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> !re_sq[ProdW-1] && !im_sq[ProdW-1]);
`endif

endmodule
