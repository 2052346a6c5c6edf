// Applies the interpolated correction: u' = sat(round(P * u)), or u itself in
// bypass; zero at the output two cycles after a zero drive at the input; the
// saturation flag, sticky flag and count of the delivered samples.
module kudu_predistort_apply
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
    input  logic signed [DATA_W-1:0] p_re_i,
    input  logic signed [DATA_W-1:0] p_im_i,
    input  logic                     bypass_i,
    input  logic signed [DATA_W-1:0] u_re_i,
    input  logic signed [DATA_W-1:0] u_im_i,
    input  logic                     zero_i,
    input  logic                     boundary_i,
    output logic                     out_valid_o,
    output logic signed [DATA_W-1:0] out_i_o,
    output logic signed [DATA_W-1:0] out_q_o,
    output logic                     sat_o,
    output logic                     sat_sticky_o,
    output logic        [CountW-1:0] sat_count_o
);

  localparam int unsigned CmulLatency = 3;
  localparam int unsigned ProdW = 2 * DATA_W + 1;
  localparam int unsigned RoundShift = DATA_W - EntryIntBits;  // Q3.(N-3) times Q1.(N-1)
  localparam logic [CountW-1:0] CountMax = {CountW{1'b1}};

  logic load;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;
  logic signed [DATA_W-1:0] u_re_pipe_q[CmulLatency];
  logic signed [DATA_W-1:0] u_im_pipe_q[CmulLatency];
  logic [CmulLatency-1:0] bypass_pipe_q;
  logic signed [DATA_W-1:0] rounded_re;
  logic signed [DATA_W-1:0] rounded_im;
  logic sat_re;
  logic sat_im;
  logic sample_bypass;
  logic signed [DATA_W-1:0] sample_u_re;
  logic signed [DATA_W-1:0] sample_u_im;
  logic sample_sat;
  logic signed [DATA_W-1:0] sel_re;
  logic signed [DATA_W-1:0] sel_im;

  logic out_valid_q;
  logic signed [DATA_W-1:0] out_re_q;
  logic signed [DATA_W-1:0] out_im_q;
  logic sat_q;
  logic sat_sticky_q;
  logic [CountW-1:0] sat_count_q;

  kudu_cmul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_cmul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_re_i (p_re_i),
      .a_im_i (p_im_i),
      .b_re_i (u_re_i),
      .b_im_i (u_im_i),
      .valid_o(load),
      .p_re_o (prod_re),
      .p_im_o (prod_im)
  );

  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(RoundShift),
      .OUT_W(DATA_W)
  ) u_round_re (
      .in_i (prod_re),
      .out_o(rounded_re),
      .sat_o(sat_re)
  );

  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(RoundShift),
      .OUT_W(DATA_W)
  ) u_round_im (
      .in_i (prod_im),
      .out_o(rounded_im),
      .sat_o(sat_im)
  );

  // The sample's own drive and bypass bit travel beside the multiplier.
  always_ff @(posedge clk_i) begin
    u_re_pipe_q[0]   <= u_re_i;
    u_im_pipe_q[0]   <= u_im_i;
    bypass_pipe_q[0] <= bypass_i;
    for (int stage = 1; stage < CmulLatency; stage++) begin
      u_re_pipe_q[stage]   <= u_re_pipe_q[stage-1];
      u_im_pipe_q[stage]   <= u_im_pipe_q[stage-1];
      bypass_pipe_q[stage] <= bypass_pipe_q[stage-1];
    end
  end

  assign sample_bypass = bypass_pipe_q[CmulLatency-1];
  assign sample_u_re = u_re_pipe_q[CmulLatency-1];
  assign sample_u_im = u_im_pipe_q[CmulLatency-1];
  assign sel_re = sample_bypass ? sample_u_re : rounded_re;
  assign sel_im = sample_bypass ? sample_u_im : rounded_im;
  // Only a delivered, corrected sample counts: bypass never saturates and a
  // zero-followed sample is delivered as zero.
  assign sample_sat = load && !zero_i && !sample_bypass && (sat_re || sat_im);

  // A zero drive at the input wins over a load: after an abort the output must
  // not show a sample that was still in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_re_q    <= '0;
      out_im_q    <= '0;
      sat_q       <= 1'b0;
    end else begin
      out_valid_q <= load;
      if (zero_i) begin
        out_re_q <= '0;
        out_im_q <= '0;
        sat_q    <= 1'b0;
      end else if (load) begin
        out_re_q <= sel_re;
        out_im_q <= sel_im;
        sat_q    <= sample_sat;
      end
    end
  end

  // A boundary starts a new count; the sample loaded in its cycle is the
  // first of the new period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_sticky_q <= 1'b0;
      sat_count_q  <= '0;
    end else if (boundary_i) begin
      sat_sticky_q <= sample_sat;
      sat_count_q  <= CountW'(sample_sat);
    end else if (sample_sat) begin
      sat_sticky_q <= 1'b1;
      if (sat_count_q != CountMax) begin
        sat_count_q <= sat_count_q + 1'b1;
      end
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_i_o      = out_re_q;
  assign out_q_o      = out_im_q;
  assign sat_o        = sat_q;
  assign sat_sticky_o = sat_sticky_q;
  assign sat_count_o  = sat_count_q;

  if (DATA_W <= EntryIntBits) begin : g_bad_params
    $fatal(1, "kudu_predistort_apply: DATA_W must exceed the entry's integer bits");
  end

`ifndef SYNTHESIS
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {p_re_i, p_im_i, bypass_i, u_re_i, u_im_i}
  ));
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({zero_i, boundary_i}));
  // The bypassed sample's drive, kept for the check one cycle later.
  logic bypass_check_q;
  logic signed [DATA_W-1:0] bypass_expect_re_q;
  logic signed [DATA_W-1:0] bypass_expect_im_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_check_q <= 1'b0;
    end else begin
      bypass_check_q <= load && sample_bypass && !zero_i;
    end
  end
  always_ff @(posedge clk_i) begin
    bypass_expect_re_q <= sample_u_re;
    bypass_expect_im_q <= sample_u_im;
  end
  a_bypass_identity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bypass_check_q |-> out_re_q == bypass_expect_re_q && out_im_q == bypass_expect_im_q && !sat_q);
  // One edge out of reset: no check below waits across a reset, however short.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_zero_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zero_i |=> !past_valid_q || (out_re_q == '0 && out_im_q == '0));
  a_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !boundary_i && sat_count_q == CountMax |=> !past_valid_q || sat_count_q == CountMax);
  a_sticky_with_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_count_q != '0 |-> sat_sticky_q);
`endif

endmodule
