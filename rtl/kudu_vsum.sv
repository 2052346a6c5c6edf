// kudu_vsum: eight-cavity vector-sum combiner. Per-channel I/Q detection and
// complex calibration, exact sum with one rounding, output as a four-phase IF
// stream for the controller's ADC input, plus I/Q monitors.
module kudu_vsum
  import kudu_vsum_pkg::*;
#(
    parameter int unsigned DATA_W = 18
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  vsum_cfg_t                               cfg_i,
    input  logic                                    boundary_i,
    input  logic                                    strobe_i,
    input  logic        [    NumCh-1:0][DATA_W-1:0] ch_data_i,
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
    output logic        [SatCountW-1:0]             sat_count_o,
    output vsum_cfg_t                               active_o
);

  localparam int unsigned SumW = DATA_W + CoefW + 1 + SumGuard;
  // The offset's LSB 2^-OffFrac placed at the sum's LSB 2^-(DATA_W-1+CoefFrac).
  localparam int unsigned OffShift = DATA_W - 1 + CoefFrac - OffFrac;
  localparam int unsigned OffExt = SumW - OffW - OffShift;

  logic        [         1:0]             phase;
  logic        [         1:0]             sample_phase;
  logic        [   NumCh-1:0][ CoefW-1:0] coef_re;
  logic        [   NumCh-1:0][ CoefW-1:0] coef_im;
  logic        [    OffW-1:0]             offset_re;
  logic        [    OffW-1:0]             offset_im;
  logic        [   NumCh-1:0]             det_valid;
  logic        [   NumCh-1:0][DATA_W-1:0] det_i;
  logic        [   NumCh-1:0][DATA_W-1:0] det_q;
  logic        [NumLanes-1:0]             lane_valid;
  logic signed [NumLanes-1:0][  SumW-1:0] lane_init_re;
  logic signed [NumLanes-1:0][  SumW-1:0] lane_init_im;
  logic signed [NumLanes-1:0][  SumW-1:0] lane_acc_re;
  logic signed [NumLanes-1:0][  SumW-1:0] lane_acc_im;

  kudu_vsum_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (strobe_i),
      .boundary_i    (boundary_i),
      .cfg_i         (cfg_i),
      .phase_o       (phase),
      .sample_phase_o(sample_phase),
      .active_o      (active_o),
      .coef_re_o     (coef_re),
      .coef_im_o     (coef_im),
      .offset_re_o   (offset_re),
      .offset_im_o   (offset_im)
  );

  for (genvar ch = 0; ch < NumCh; ch++) begin : g_detector
    kudu_iq_detector #(
        .DATA_W(DATA_W)
    ) u_detector (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(strobe_i),
        .x_i    ($signed(ch_data_i[ch])),
        .phase_i(phase),
        .valid_o(det_valid[ch]),
        .i_o    (det_i[ch]),
        .q_o    (det_q[ch])
    );
  end

  // The first lane starts from the sum offset, the others from zero.
  assign lane_init_re[0] = {{OffExt{offset_re[OffW-1]}}, offset_re, {OffShift{1'b0}}};
  assign lane_init_im[0] = {{OffExt{offset_im[OffW-1]}}, offset_im, {OffShift{1'b0}}};
  for (genvar lane = 1; lane < NumLanes; lane++) begin : g_lane_init
    assign lane_init_re[lane] = '0;
    assign lane_init_im[lane] = '0;
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    kudu_vsum_lane #(
        .DATA_W(DATA_W)
    ) u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .load_i   (det_valid[0]),
        .det_i_i  (det_i[lane*LaneCh+:LaneCh]),
        .det_q_i  (det_q[lane*LaneCh+:LaneCh]),
        .coef_re_i(coef_re[lane*LaneCh+:LaneCh]),
        .coef_im_i(coef_im[lane*LaneCh+:LaneCh]),
        .init_re_i(lane_init_re[lane]),
        .init_im_i(lane_init_im[lane]),
        .valid_o  (lane_valid[lane]),
        .acc_re_o (lane_acc_re[lane]),
        .acc_im_o (lane_acc_im[lane])
    );
  end

  kudu_vsum_out #(
      .DATA_W(DATA_W)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (lane_valid[0]),
      .acc_a_re_i (lane_acc_re[0]),
      .acc_a_im_i (lane_acc_im[0]),
      .acc_b_re_i (lane_acc_re[1]),
      .acc_b_im_i (lane_acc_im[1]),
      .phase_i    (sample_phase),
      .det_i_i    (det_i),
      .det_q_i    (det_q),
      .sat_clear_i(sat_clear_i),
      .if_o       (if_o),
      .if_valid_o (if_valid_o),
      .mon_valid_o(mon_valid_o),
      .mon_phase_o(mon_phase_o),
      .mon_sum_i_o(mon_sum_i_o),
      .mon_sum_q_o(mon_sum_q_o),
      .mon_ch_i_o (mon_ch_i_o),
      .mon_ch_q_o (mon_ch_q_o),
      .mon_sat_o  (mon_sat_o),
      .sat_o      (sat_o),
      .sat_count_o(sat_count_o)
  );

  if (DATA_W < MinDataW || DATA_W > MaxDataW) begin : g_bad_data_w
    $fatal(1, "kudu_vsum: DATA_W must be in 16 .. 18");
  end
  if (NumLanes != 2) begin : g_bad_lanes
    $fatal(1, "kudu_vsum: the output stage adds exactly two lane sums");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to Latency: a sample a reset cuts off,
  // however short the reset, is not due at the output.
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
  a_data_known_at_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |-> !$isunknown(ch_data_i));
  // Every detector and lane runs in lock step, so one valid stands for all.
  a_detectors_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid == '0 || det_valid == '1);
  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid == '0 || lane_valid == '1);
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    strobe_i |-> ##Latency (mon_valid_o || (reset_age_q != AgeFull)));
  a_if_valid_is_mon_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) if_valid_o == mon_valid_o);
`endif

endmodule
