// Vector-sum output: lane sums added exactly, one rounding with saturation,
// up-conversion to the four-phase IF stream, monitors and saturation count.
module kudu_vsum_out
  import kudu_vsum_pkg::*;
#(
    parameter  int unsigned DATA_W = 18,
    localparam int unsigned SumW   = DATA_W + CoefW + 1 + SumGuard
) (
    input  logic                                    clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    valid_i,
    input  logic signed [     SumW-1:0]             acc_a_re_i,
    input  logic signed [     SumW-1:0]             acc_a_im_i,
    input  logic signed [     SumW-1:0]             acc_b_re_i,
    input  logic signed [     SumW-1:0]             acc_b_im_i,
    input  logic        [          1:0]             phase_i,
    input  logic        [    NumCh-1:0][DATA_W-1:0] det_i_i,
    input  logic        [    NumCh-1:0][DATA_W-1:0] det_q_i,
    input  logic                                    sat_clear_i,
    output logic signed [   DATA_W-1:0]             if_o,
    output logic                                    if_valid_o,
    output logic                                    mon_valid_o,
    output logic        [          1:0]             mon_phase_o,
    output logic signed [   DATA_W-1:0]             mon_sum_i_o,
    output logic signed [   DATA_W-1:0]             mon_sum_q_o,
    output logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_i_o,
    output logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_q_o,
    output logic                                    mon_sat_o,
    output logic                                    sat_o,
    output logic        [SatCountW-1:0]             sat_count_o
);

  localparam logic signed [DATA_W-1:0] MaxVal = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] MinVal = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic [SatCountW-1:0] CountMax = '1;
  localparam logic [1:0] PhaseCos = 2'd0;  // IF = I
  localparam logic [1:0] PhaseNegSin = 2'd1;  // IF = -Q
  localparam logic [1:0] PhaseNegCos = 2'd2;  // IF = -I
  localparam logic [1:0] PhaseSin = 2'd3;  // IF = Q

  // Negating the most negative code would wrap to itself; clip it to full scale.
  function automatic logic signed [DATA_W-1:0] neg_sat(input logic signed [DATA_W-1:0] value);
    return (value == MinVal) ? MaxVal : -value;
  endfunction

  logic                                    total_valid_q;
  logic signed [     SumW-1:0]             total_re_q;
  logic signed [     SumW-1:0]             total_im_q;
  logic signed [   DATA_W-1:0]             round_re;
  logic signed [   DATA_W-1:0]             round_im;
  logic                                    round_sat_re;
  logic                                    round_sat_im;
  logic                                    sum_valid_q;
  logic signed [   DATA_W-1:0]             sum_i_q;
  logic signed [   DATA_W-1:0]             sum_q_q;
  logic                                    sum_sat_q;
  logic signed [   DATA_W-1:0]             if_d;
  logic                                    sat_event;
  logic signed [   DATA_W-1:0]             if_q;
  logic                                    out_valid_q;
  logic        [          1:0]             mon_phase_q;
  logic signed [   DATA_W-1:0]             mon_sum_i_q;
  logic signed [   DATA_W-1:0]             mon_sum_q_q;
  logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_i_q;
  logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_q_q;
  logic                                    mon_sat_q;
  logic                                    sat_q;
  logic        [SatCountW-1:0]             sat_count_q;

  // Datapath flops, qualified by the reset valid pipeline.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      total_re_q <= acc_a_re_i + acc_b_re_i;
      total_im_q <= acc_a_im_i + acc_b_im_i;
    end
  end

  // The one rounding of the sum: by the coefficient's fraction bits to DATA_W.
  kudu_round_sat #(
      .IN_W (SumW),
      .SHIFT(CoefFrac),
      .OUT_W(DATA_W)
  ) u_round_re (
      .in_i (total_re_q),
      .out_o(round_re),
      .sat_o(round_sat_re)
  );

  kudu_round_sat #(
      .IN_W (SumW),
      .SHIFT(CoefFrac),
      .OUT_W(DATA_W)
  ) u_round_im (
      .in_i (total_im_q),
      .out_o(round_im),
      .sat_o(round_sat_im)
  );

  always_ff @(posedge clk_i) begin
    if (total_valid_q) begin
      sum_i_q   <= round_re;
      sum_q_q   <= round_im;
      sum_sat_q <= round_sat_re || round_sat_im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      total_valid_q <= valid_i;
      sum_valid_q   <= total_valid_q;
      out_valid_q   <= sum_valid_q;
    end
  end

  // Up-conversion at the sample's own IF phase, the exact inverse of the detector.
  always_comb begin
    unique case (phase_i)
      PhaseCos:    if_d = sum_i_q;
      PhaseNegSin: if_d = neg_sat(sum_q_q);
      PhaseNegCos: if_d = neg_sat(sum_i_q);
      PhaseSin:    if_d = sum_q_q;
    endcase
  end

  // The outputs drive the controller's ADC input and the host's monitors: reset
  // so that they are known from reset on, and held between samples.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if_q        <= '0;
      mon_phase_q <= '0;
      mon_sum_i_q <= '0;
      mon_sum_q_q <= '0;
      mon_ch_i_q  <= '0;
      mon_ch_q_q  <= '0;
      mon_sat_q   <= 1'b0;
    end else if (sum_valid_q) begin
      if_q        <= if_d;
      mon_phase_q <= phase_i;
      mon_sum_i_q <= sum_i_q;
      mon_sum_q_q <= sum_q_q;
      mon_ch_i_q  <= det_i_i;
      mon_ch_q_q  <= det_q_i;
      mon_sat_q   <= sum_sat_q;
    end
  end

  // A clear keeps the sample being counted in the same cycle, so none is lost.
  assign sat_event = sum_valid_q && sum_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q       <= 1'b0;
      sat_count_q <= '0;
    end else if (sat_clear_i) begin
      sat_q       <= sat_event;
      sat_count_q <= SatCountW'(sat_event);
    end else if (sat_event) begin
      sat_q <= 1'b1;
      if (sat_count_q != CountMax) begin
        sat_count_q <= sat_count_q + SatCountW'(1);
      end
    end
  end

  assign if_o        = if_q;
  assign if_valid_o  = out_valid_q;
  assign mon_valid_o = out_valid_q;
  assign mon_phase_o = mon_phase_q;
  assign mon_sum_i_o = mon_sum_i_q;
  assign mon_sum_q_o = mon_sum_q_q;
  assign mon_ch_i_o  = mon_ch_i_q;
  assign mon_ch_q_o  = mon_ch_q_q;
  assign mon_sat_o   = mon_sat_q;
  assign sat_o       = sat_q;
  assign sat_count_o = sat_count_q;

`ifndef SYNTHESIS
  // Edges since the reset released, up to the pipeline depth: no check below
  // compares with, or waits across, a cycle before a reset, however short.
  localparam int unsigned OutDelay = 3;
  localparam int unsigned AgeW = $clog2(OutDelay + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(OutDelay);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_valid_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> ##OutDelay (mon_valid_o || (reset_age_q != AgeFull)));
  // The reset clears the valid pipeline, so no output is due in the first edges.
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mon_valid_o |-> (reset_age_q == AgeFull) && $past(
      valid_i, OutDelay
  ));
  a_sum_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_valid_q |-> !$isunknown(
      {sum_i_q, sum_q_q, sum_sat_q}
  ));
  // A negated output never shows the most negative code.
  a_negation_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid_q && (phase_i == PhaseNegSin || phase_i == PhaseNegCos) |=>
      (reset_age_q == '0) || (if_o != MinVal));
  a_count_implies_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sat_count_o != '0 |-> sat_o);
  a_count_never_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q != '0) && $past(
      sat_count_o
  ) == CountMax && !$past(
      sat_clear_i
  ) |-> sat_count_o == CountMax);
  a_outputs_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reset_age_q != '0) && !mon_valid_o |->
      $stable(
      {if_o, mon_sum_i_o, mon_sum_q_o, mon_ch_i_o, mon_ch_q_o}
  ));
`endif

endmodule
