// Ratio threshold ceil(ratio * mag / 2^RATIO_W) for the cross-multiplied
// decay-ratio check: two pipelined half products of mag, one add; latency 3.
module kudu_interlock_ratio #(
    parameter int unsigned MAG_W   = 36,
    parameter int unsigned RATIO_W = 18
) (
    input  logic               clk_i,
    // Used only by the assertions (their disable iff): the unit is datapath
    // without reset, and its products hold junk until reset has run two clocks.
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [RATIO_W-1:0] ratio_i,
    input  logic [  MAG_W-1:0] mag_sq_i,
    output logic [  MAG_W-1:0] thresh_o
);

  localparam int unsigned HalfW = MAG_W / 2;
  // Unsigned operands go into the signed multiplier with a zero sign bit.
  localparam int unsigned OpW = HalfW + 1;
  localparam int unsigned ProdW = 2 * OpW;

  logic signed [OpW-1:0] ratio_op;
  logic signed [OpW-1:0] mag_hi_op;
  logic signed [OpW-1:0] mag_lo_op;
  logic signed [ProdW-1:0] prod_hi;  // ratio * mag[MAG_W-1:HalfW]
  logic signed [ProdW-1:0] prod_lo;  // ratio * mag[HalfW-1:0]
  logic [MAG_W-1:0] prod_hi_u;
  logic [HalfW-1:0] prod_lo_top;
  logic prod_lo_frac;
  logic [MAG_W-1:0] thresh_d;

  assign ratio_op  = $signed({1'b0, ratio_i});
  assign mag_hi_op = $signed({1'b0, mag_sq_i[MAG_W-1:HalfW]});
  assign mag_lo_op = $signed({1'b0, mag_sq_i[HalfW-1:0]});

  kudu_mul #(
      .A_W(OpW),
      .B_W(OpW)
  ) u_mul_hi (
      .clk_i(clk_i),
      .a_i  (mag_hi_op),
      .b_i  (ratio_op),
      .p_o  (prod_hi)
  );

  kudu_mul #(
      .A_W(OpW),
      .B_W(OpW)
  ) u_mul_lo (
      .clk_i(clk_i),
      .a_i  (mag_lo_op),
      .b_i  (ratio_op),
      .p_o  (prod_lo)
  );

  // ratio * mag = prod_hi * 2^HalfW + prod_lo, so the ceiling of its quotient
  // by 2^HalfW is prod_hi + floor(prod_lo / 2^HalfW), plus one when prod_lo
  // has a nonzero remainder. Both products are nonnegative and below 2^MAG_W.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProdW-1:0] prod_lo_u;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prod_lo_u    = $unsigned(prod_lo);
  assign prod_hi_u    = MAG_W'($unsigned(prod_hi));
  assign prod_lo_top  = prod_lo_u[MAG_W-1:HalfW];
  assign prod_lo_frac = |prod_lo_u[HalfW-1:0];
  assign thresh_d     = prod_hi_u + MAG_W'(prod_lo_top) + MAG_W'(prod_lo_frac);

  // Datapath flop, free running: the caller uses it only for a spaced sample.
  always_ff @(posedge clk_i) begin
    thresh_o <= thresh_d;
  end

  if (MAG_W != 2 * RATIO_W) begin : g_bad_params
    $fatal(1, "kudu_interlock_ratio: MAG_W must be 2 * RATIO_W");
  end

`ifndef SYNTHESIS
  // The multipliers are unreset: their products hold power-up values until
  // both stages have taken operands, two edges after the reset released. A
  // reset that holds a single edge, or none, does not flush them.
  localparam int unsigned MulLatency = 2;
  logic [MulLatency-1:0] products_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      products_valid_q <= '0;
    end else begin
      products_valid_q <= {products_valid_q[MulLatency-2:0], 1'b1};
    end
  end
  // Operands are below 2^HalfW, so neither product reaches the top bits.
  a_products_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    products_valid_q[MulLatency-1] |-> prod_hi[ProdW-1:MAG_W] == '0 && prod_lo[ProdW-1:MAG_W] == '0);
`endif

endmodule
