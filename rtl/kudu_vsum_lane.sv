// One vector-sum lane: four channels share one kudu_cmul through an operand
// shift chain, and their exact products are accumulated one per cycle.
module kudu_vsum_lane
  import kudu_vsum_pkg::*;
#(
    parameter  int unsigned DATA_W = 18,
    localparam int unsigned SumW   = DATA_W + CoefW + 1 + SumGuard
) (
    input  logic                                 clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 load_i,
    input  logic        [LaneCh-1:0][DATA_W-1:0] det_i_i,
    input  logic        [LaneCh-1:0][DATA_W-1:0] det_q_i,
    input  logic        [LaneCh-1:0][ CoefW-1:0] coef_re_i,
    input  logic        [LaneCh-1:0][ CoefW-1:0] coef_im_i,
    input  logic signed [  SumW-1:0]             init_re_i,
    input  logic signed [  SumW-1:0]             init_im_i,
    output logic                                 valid_o,
    output logic signed [  SumW-1:0]             acc_re_o,
    output logic signed [  SumW-1:0]             acc_im_o
);

  localparam int unsigned CmulLatency = 3;
  localparam int unsigned ProdW = DATA_W + CoefW + 1;
  localparam int unsigned IssueW = $clog2(LaneCh + 1);
  localparam logic [IssueW-1:0] IssueAll = IssueW'(LaneCh);
  localparam logic [IssueW-1:0] IssueLast = IssueW'(1);

  // Operand chain: slot 0 feeds the multiplier, the others shift towards it.
  // Datapath flops, qualified by the issue count.
  logic [LaneCh-1:0][DATA_W-1:0] op_i_q;
  logic [LaneCh-1:0][DATA_W-1:0] op_q_q;
  logic [LaneCh-1:0][CoefW-1:0] op_kr_q;
  logic [LaneCh-1:0][CoefW-1:0] op_ki_q;
  logic signed [SumW-1:0] init_re_q;
  logic signed [SumW-1:0] init_im_q;
  logic [IssueW-1:0] issue_left_q;
  logic issue;
  logic issue_first;
  logic issue_last;
  logic [CmulLatency-1:0] first_pipe_q;
  logic [CmulLatency-1:0] last_pipe_q;
  logic prod_valid;
  logic prod_first;
  logic prod_last;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic signed [SumW-1:0] acc_re_q;
  logic signed [SumW-1:0] acc_im_q;
  logic signed [SumW-1:0] base_re;
  logic signed [SumW-1:0] base_im;
  logic valid_q;

  assign issue = (issue_left_q != '0);
  assign issue_first = (issue_left_q == IssueAll);
  assign issue_last = (issue_left_q == IssueLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_left_q <= '0;
    end else if (load_i) begin
      issue_left_q <= IssueAll;
    end else if (issue) begin
      issue_left_q <= issue_left_q - IssueW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      op_i_q    <= det_i_i;
      op_q_q    <= det_q_i;
      op_kr_q   <= coef_re_i;
      op_ki_q   <= coef_im_i;
      init_re_q <= init_re_i;
      init_im_q <= init_im_i;
    end else if (issue) begin
      for (int slot = 0; slot < LaneCh - 1; slot++) begin
        op_i_q[slot]  <= op_i_q[slot+1];
        op_q_q[slot]  <= op_q_q[slot+1];
        op_kr_q[slot] <= op_kr_q[slot+1];
        op_ki_q[slot] <= op_ki_q[slot+1];
      end
    end
  end

  kudu_cmul #(
      .A_W(DATA_W),
      .B_W(CoefW)
  ) u_cmul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(issue),
      .a_re_i ($signed(op_i_q[0])),
      .a_im_i ($signed(op_q_q[0])),
      .b_re_i ($signed(op_kr_q[0])),
      .b_im_i ($signed(op_ki_q[0])),
      .valid_o(prod_valid),
      .p_re_o (prod_re),
      .p_im_o (prod_im)
  );

  // First and last product markers travel beside the multiplier's valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pipe_q <= '0;
      last_pipe_q  <= '0;
      valid_q      <= 1'b0;
    end else begin
      first_pipe_q <= {first_pipe_q[CmulLatency-2:0], issue && issue_first};
      last_pipe_q  <= {last_pipe_q[CmulLatency-2:0], issue && issue_last};
      valid_q      <= prod_valid && prod_last;
    end
  end

  assign prod_first = first_pipe_q[CmulLatency-1];
  assign prod_last = last_pipe_q[CmulLatency-1];

  // The first product starts from the lane's initial value (the sum offset on
  // one lane), so each stage is one select and one add.
  assign base_re = prod_first ? init_re_q : acc_re_q;
  assign base_im = prod_first ? init_im_q : acc_im_q;

  always_ff @(posedge clk_i) begin
    if (prod_valid) begin
      acc_re_q <= base_re + SumW'(prod_re);
      acc_im_q <= base_im + SumW'(prod_im);
    end
  end

  assign valid_o  = valid_q;
  assign acc_re_o = acc_re_q;
  assign acc_im_o = acc_im_q;

  if (LaneCh < 2) begin : g_bad_params
    $fatal(1, "kudu_vsum_lane: a lane shares its multiplier over at least two channels");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to the load-to-sum delay: an issue or a
  // sum that a reset cuts off, however short the reset, is not due.
  localparam int unsigned SumDelay = LaneCh + CmulLatency + 1;
  localparam int unsigned AgeW = $clog2(SumDelay + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(SumDelay);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_load_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !issue);
  a_load_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !$isunknown(
      {det_i_i, det_q_i, coef_re_i, coef_im_i, init_re_i, init_im_i}
  ));
  a_first_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_first |-> prod_valid);
  a_last_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_last |-> prod_valid);
  // Four issues in a row after each load, then none, one offset per check;
  // then the lane sum one cycle after the last product.
  for (genvar offset = 1; offset <= LaneCh + 1; offset++) begin : g_issue_run
    a_issue_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> ##offset ((issue == (offset <= LaneCh)) || (reset_age_q < AgeW'(offset))));
  end
  a_sum_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> ##SumDelay (valid_o || (reset_age_q != AgeFull)));
`endif

endmodule
