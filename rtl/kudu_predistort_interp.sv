// Linear interpolation between two neighbouring table entries:
// P = P_j + round(f * (P_(j+1) - P_j), FracW), per component; latency 3. The
// result lies between the two entries, so it never needs saturation.
module kudu_predistort_interp
  import kudu_predistort_pkg::*;
#(
    parameter int unsigned DATA_W = 18
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     valid_i,
    input  logic signed [DATA_W-1:0] base_re_i,
    input  logic signed [DATA_W-1:0] base_im_i,
    input  logic signed [  DATA_W:0] delta_re_i,
    input  logic signed [  DATA_W:0] delta_im_i,
    input  logic        [ FracW-1:0] frac_i,
    input  logic                     bypass_i,
    output logic                     valid_o,
    output logic signed [DATA_W-1:0] p_re_o,
    output logic signed [DATA_W-1:0] p_im_o,
    output logic                     bypass_o
);

  localparam int unsigned MulLatency = 2;
  localparam int unsigned InterpLatency = MulLatency + 1;  // plus the rounding add
  localparam int unsigned DeltaW = DATA_W + 1;
  localparam int unsigned FracOpW = FracW + 1;  // the fraction as a non-negative signed operand
  localparam int unsigned ProdW = DeltaW + FracOpW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned ScaledW = DATA_W + FracW;

  logic signed [FracOpW-1:0] frac_op;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic signed [DATA_W-1:0] base_re_pipe_q[MulLatency];
  logic signed [DATA_W-1:0] base_im_pipe_q[MulLatency];
  logic [MulLatency-1:0] bypass_pipe_q;
  logic [InterpLatency-1:0] valid_pipe_q;
  logic signed [ScaledW-1:0] base_re_scaled;
  logic signed [ScaledW-1:0] base_im_scaled;
  // The fraction bits of the sum are rounded off; the bits above the result
  // are its sign extension (checked below).
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SumW-1:0] sum_re;
  logic signed [SumW-1:0] sum_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [DATA_W-1:0] p_re_q;
  logic signed [DATA_W-1:0] p_im_q;
  logic bypass_q;

  assign frac_op = $signed({1'b0, frac_i});

  kudu_mul #(
      .A_W(DeltaW),
      .B_W(FracOpW)
  ) u_mul_re (
      .clk_i(clk_i),
      .a_i  (delta_re_i),
      .b_i  (frac_op),
      .p_o  (prod_re)
  );

  kudu_mul #(
      .A_W(DeltaW),
      .B_W(FracOpW)
  ) u_mul_im (
      .clk_i(clk_i),
      .a_i  (delta_im_i),
      .b_i  (frac_op),
      .p_o  (prod_im)
  );

  // P_j * 2^F + 2^(F-1) is a bit concatenation, so the rounding costs no add.
  assign base_re_scaled = {base_re_pipe_q[MulLatency-1], 1'b1, (FracW - 1)'(0)};
  assign base_im_scaled = {base_im_pipe_q[MulLatency-1], 1'b1, (FracW - 1)'(0)};
  assign sum_re = SumW'(base_re_scaled) + SumW'(prod_re);
  assign sum_im = SumW'(base_im_scaled) + SumW'(prod_im);

  always_ff @(posedge clk_i) begin
    base_re_pipe_q[0] <= base_re_i;
    base_im_pipe_q[0] <= base_im_i;
    bypass_pipe_q[0]  <= bypass_i;
    for (int stage = 1; stage < MulLatency; stage++) begin
      base_re_pipe_q[stage] <= base_re_pipe_q[stage-1];
      base_im_pipe_q[stage] <= base_im_pipe_q[stage-1];
      bypass_pipe_q[stage]  <= bypass_pipe_q[stage-1];
    end
    p_re_q   <= sum_re[FracW+DATA_W-1:FracW];
    p_im_q   <= sum_im[FracW+DATA_W-1:FracW];
    bypass_q <= bypass_pipe_q[MulLatency-1];
  end

  // The datapath is unreset; this reset valid pipeline qualifies it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[InterpLatency-2:0], valid_i};
    end
  end

  assign valid_o  = valid_pipe_q[InterpLatency-1];
  assign p_re_o   = p_re_q;
  assign p_im_o   = p_im_q;
  assign bypass_o = bypass_q;

  if (DATA_W < 2) begin : g_bad_params
    $fatal(1, "kudu_predistort_interp: DATA_W must be at least 2");
  end

`ifndef SYNTHESIS
  logic interp_valid;
  assign interp_valid = valid_pipe_q[MulLatency-1];
  // Edges since the reset released, up to InterpLatency: no check below
  // compares with, or waits across, a cycle before a reset, however short.
  localparam int unsigned AgeW = $clog2(InterpLatency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(InterpLatency);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {base_re_i, base_im_i, delta_re_i, delta_im_i, frac_i, bypass_i}
  ));
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##InterpLatency (valid_o || (reset_age_q != AgeFull)));
  // The reset clears the valid pipeline, so no result is due in the first edges.
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (reset_age_q == AgeFull) && $past(
      valid_i, InterpLatency
  ));
  // A convex combination of two entries fits the entry width.
  a_result_fits_re :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    interp_valid |-> sum_re[SumW-1:FracW+DATA_W-1] == {(SumW - FracW - DATA_W + 1) {sum_re[SumW-1]}});
  a_result_fits_im :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    interp_valid |-> sum_im[SumW-1:FracW+DATA_W-1] == {(SumW - FracW - DATA_W + 1) {sum_im[SumW-1]}});
`endif

endmodule
