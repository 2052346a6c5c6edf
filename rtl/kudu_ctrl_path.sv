// Per-sample controller: y = C·x, e = SP - y, w = GAIN·e + FF, u' = D·w + u0,
// with rounding and saturation of the specification. One shared complex multiplier
// is used three times per sample on a fixed schedule that counts from the ADC
// capture; the table entry is taken at the tick. Capture to DAC is LCtrl cycles.
module kudu_ctrl_path #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                                clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                tick_i,
    input  logic                                capture_i,
    input  logic                                tab_pop_i,
    input  logic signed            [DATA_W-1:0] tab_sp_re_i,
    input  logic signed            [DATA_W-1:0] tab_sp_im_i,
    input  logic signed            [DATA_W-1:0] tab_gain_re_i,
    input  logic signed            [DATA_W-1:0] tab_gain_im_i,
    input  logic signed            [DATA_W-1:0] tab_ff_re_i,
    input  logic signed            [DATA_W-1:0] tab_ff_im_i,
    input  logic                                det_valid_i,
    input  logic signed            [DATA_W-1:0] det_i_i,
    input  logic signed            [DATA_W-1:0] det_q_i,
    input  logic                                fb_en_i,
    input  logic                                ff_en_i,
    input  logic signed            [DATA_W-1:0] c_re_i,
    input  logic signed            [DATA_W-1:0] c_im_i,
    input  logic signed            [DATA_W-1:0] d_re_i,
    input  logic signed            [DATA_W-1:0] d_im_i,
    input  logic signed            [DATA_W-1:0] u0_re_i,
    input  logic signed            [DATA_W-1:0] u0_im_i,
    input  kudu_pkg::sample_role_t              role_i,
    input  logic                                force_zero_i,
    output logic                                pre_update_o,
    output logic                                dac_update_o,
    output logic signed            [DATA_W-1:0] dac_i_o,
    output logic signed            [DATA_W-1:0] dac_q_o,
    output kudu_pkg::sample_role_t              upd_role_o,
    output logic signed            [DATA_W-1:0] y_i_o,
    output logic signed            [DATA_W-1:0] y_q_o,
    output logic                                sat_o
);

  // ---------------------------------------------------------------------------
  // Widths. Products are exact (2N+1 bits); the roundings by N-3 (C, D) and N-9
  // (GAIN) keep every bit of their result, so only y, e, w and u' clip.
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdW = 2 * DATA_W + 1;
  localparam int unsigned CalShift = DATA_W - kudu_pkg::CalFracLoss;
  localparam int unsigned GainShift = DATA_W - kudu_pkg::GainFracLoss;
  // |a·b| <= 2^(2N-1) for a complex product, so round(C·x) and round(D·w) take
  // N+4 bits and round(GAIN·e) N+10 bits, exactly (section 6.3).
  localparam int unsigned CalW = DATA_W + kudu_pkg::CalFracLoss + 1;
  localparam int unsigned GainW = DATA_W + kudu_pkg::GainFracLoss + 1;
  localparam int unsigned ErrSumW = DATA_W + 1;  // SP - y
  localparam int unsigned FfSumW = GainW + 1;  // g + FF
  localparam int unsigned OffSumW = CalW + 1;  // z + u0

  // ---------------------------------------------------------------------------
  // Schedule, in cycles after capture_i. Each use of the multiplier has an operand
  // register stage so the operand select never sits in front of a partial product.
  //   2  operands C, x          (detector output arrives)
  //   3  multiply C·x           (3 cycles)
  //   6  y = sat(round(C·x))    one 38-bit add + clip
  //   7  e = sat(SP - y);       operands GAIN, e
  //   8  multiply GAIN·e
  //  11  g = round(GAIN·e)      one 38-bit add
  //  12  w = sat(g + FF);       operands D, w
  //  13  multiply D·w
  //  16  z = round(D·w)         one 38-bit add
  //  17  u' = sat(z + u0); DAC-load cycle (pre_update_o), role taken
  //  18  dac_update_o
  // ---------------------------------------------------------------------------
  localparam int unsigned CmulLatency = 3;
  localparam int unsigned DetLatency = 2;  // IF mux register + detector register
  localparam int unsigned StOpCal = DetLatency;
  localparam int unsigned StMulCal = StOpCal + 1;
  localparam int unsigned StY = StMulCal + CmulLatency;
  localparam int unsigned StOpGain = StY + 1;
  localparam int unsigned StMulGain = StOpGain + 1;
  localparam int unsigned StG = StMulGain + CmulLatency;
  localparam int unsigned StOpInCal = StG + 1;
  localparam int unsigned StMulInCal = StOpInCal + 1;
  localparam int unsigned StZ = StMulInCal + CmulLatency;
  localparam int unsigned StLoad = StZ + 1;
  localparam int unsigned LCtrl = StLoad + 1;

  // One bit per stage: bit k is set k cycles after the capture of the sample in flight.
  logic                   [    LCtrl:1] sched_q;
  logic                                 busy;

  // Table entry of this sample (zero when nothing was popped: decay, idle).
  logic signed            [ DATA_W-1:0] sp_re_q;
  logic signed            [ DATA_W-1:0] sp_im_q;
  logic signed            [ DATA_W-1:0] gain_re_q;
  logic signed            [ DATA_W-1:0] gain_im_q;
  logic signed            [ DATA_W-1:0] ff_re_q;
  logic signed            [ DATA_W-1:0] ff_im_q;

  // Multiplier operands: a is the coefficient (C, GAIN, D), b the data (x, e, w).
  logic signed            [ DATA_W-1:0] op_a_re_d;
  logic signed            [ DATA_W-1:0] op_a_im_d;
  logic signed            [ DATA_W-1:0] op_b_re_d;
  logic signed            [ DATA_W-1:0] op_b_im_d;
  logic signed            [ DATA_W-1:0] op_a_re_q;
  logic signed            [ DATA_W-1:0] op_a_im_q;
  logic signed            [ DATA_W-1:0] op_b_re_q;
  logic signed            [ DATA_W-1:0] op_b_im_q;
  logic                                 mul_valid;
  logic                                 prod_valid;
  logic signed            [  ProdW-1:0] prod_re;
  logic signed            [  ProdW-1:0] prod_im;

  // Rounded products, saturated values and their clip flags.
  logic signed            [   CalW-1:0] cal_round_re;
  logic signed            [   CalW-1:0] cal_round_im;
  logic signed            [  GainW-1:0] gain_round_re;
  logic signed            [  GainW-1:0] gain_round_im;
  logic signed            [ DATA_W-1:0] y_sat_re;
  logic signed            [ DATA_W-1:0] y_sat_im;
  logic                                 y_clip_re;
  logic                                 y_clip_im;
  logic signed            [ DATA_W-1:0] y_re_q;
  logic signed            [ DATA_W-1:0] y_im_q;
  logic signed            [ErrSumW-1:0] err_sum_re;
  logic signed            [ErrSumW-1:0] err_sum_im;
  logic signed            [ DATA_W-1:0] err_sat_re;
  logic signed            [ DATA_W-1:0] err_sat_im;
  logic                                 err_clip_re;
  logic                                 err_clip_im;
  logic signed            [ DATA_W-1:0] err_re;
  logic signed            [ DATA_W-1:0] err_im;
  logic signed            [  GainW-1:0] g_re_q;
  logic signed            [  GainW-1:0] g_im_q;
  logic signed            [ DATA_W-1:0] ff_used_re;
  logic signed            [ DATA_W-1:0] ff_used_im;
  logic signed            [ FfSumW-1:0] ff_sum_re;
  logic signed            [ FfSumW-1:0] ff_sum_im;
  logic signed            [ DATA_W-1:0] w_re;
  logic signed            [ DATA_W-1:0] w_im;
  logic                                 w_clip_re;
  logic                                 w_clip_im;
  logic signed            [   CalW-1:0] z_re_q;
  logic signed            [   CalW-1:0] z_im_q;
  logic signed            [OffSumW-1:0] off_sum_re;
  logic signed            [OffSumW-1:0] off_sum_im;
  logic signed            [ DATA_W-1:0] u_re;
  logic signed            [ DATA_W-1:0] u_im;
  logic                                 u_clip_re;
  logic                                 u_clip_im;
  logic                                 clip_acc_q;  // OR of the clip flags of y, e and w so far

  // Output registers.
  logic                                 dac_update_q;
  logic signed            [ DATA_W-1:0] dac_i_q;
  logic signed            [ DATA_W-1:0] dac_q_q;
  kudu_pkg::sample_role_t               upd_role_q;
  logic                                 sat_q;

  // CalW and GainW hold the exact rounded products, so these clip flags never
  // rise; an assertion checks that, synthesis drops them.
  logic                                 cal_flag_re;
  logic                                 cal_flag_im;
  logic                                 gain_flag_re;
  logic                                 gain_flag_im;

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_q <= '0;
    end else begin
      sched_q <= {sched_q[LCtrl-1:1], capture_i};
    end
  end

  assign busy = |sched_q;

  // ---------------------------------------------------------------------------
  // Table entry, taken at the tick
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (tick_i) begin
      sp_re_q   <= tab_pop_i ? tab_sp_re_i : '0;
      sp_im_q   <= tab_pop_i ? tab_sp_im_i : '0;
      gain_re_q <= tab_pop_i ? tab_gain_re_i : '0;
      gain_im_q <= tab_pop_i ? tab_gain_im_i : '0;
      ff_re_q   <= tab_pop_i ? tab_ff_re_i : '0;
      ff_im_q   <= tab_pop_i ? tab_ff_im_i : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared complex multiplier and its operand registers
  // ---------------------------------------------------------------------------
  always_comb begin
    op_a_re_d = op_a_re_q;
    op_a_im_d = op_a_im_q;
    op_b_re_d = op_b_re_q;
    op_b_im_d = op_b_im_q;
    if (sched_q[StOpCal]) begin
      op_a_re_d = c_re_i;
      op_a_im_d = c_im_i;
      op_b_re_d = det_i_i;
      op_b_im_d = det_q_i;
    end else if (sched_q[StOpGain]) begin
      op_a_re_d = gain_re_q;
      op_a_im_d = gain_im_q;
      op_b_re_d = err_re;
      op_b_im_d = err_im;
    end else if (sched_q[StOpInCal]) begin
      op_a_re_d = d_re_i;
      op_a_im_d = d_im_i;
      op_b_re_d = w_re;
      op_b_im_d = w_im;
    end
  end

  always_ff @(posedge clk_i) begin
    op_a_re_q <= op_a_re_d;
    op_a_im_q <= op_a_im_d;
    op_b_re_q <= op_b_re_d;
    op_b_im_q <= op_b_im_d;
  end

  assign mul_valid = sched_q[StMulCal] | sched_q[StMulGain] | sched_q[StMulInCal];

  kudu_cmul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_cmul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_re_i (op_a_re_q),
      .a_im_i (op_a_im_q),
      .b_re_i (op_b_re_q),
      .b_im_i (op_b_im_q),
      .valid_o(prod_valid),
      .p_re_o (prod_re),
      .p_im_o (prod_im)
  );

  // ---------------------------------------------------------------------------
  // Roundings of the product: by N-3 for C·x and D·w, by N-9 for GAIN·e
  // ---------------------------------------------------------------------------
  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(CalShift),
      .OUT_W(CalW)
  ) u_round_cal_re (
      .in_i (prod_re),
      .out_o(cal_round_re),
      .sat_o(cal_flag_re)
  );

  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(CalShift),
      .OUT_W(CalW)
  ) u_round_cal_im (
      .in_i (prod_im),
      .out_o(cal_round_im),
      .sat_o(cal_flag_im)
  );

  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(GainShift),
      .OUT_W(GainW)
  ) u_round_gain_re (
      .in_i (prod_re),
      .out_o(gain_round_re),
      .sat_o(gain_flag_re)
  );

  kudu_round_sat #(
      .IN_W (ProdW),
      .SHIFT(GainShift),
      .OUT_W(GainW)
  ) u_round_gain_im (
      .in_i (prod_im),
      .out_o(gain_round_im),
      .sat_o(gain_flag_im)
  );

  // y = sat_N(round(C·x)): the clip follows the rounding add in the same stage.
  kudu_round_sat #(
      .IN_W (CalW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_y_re (
      .in_i (cal_round_re),
      .out_o(y_sat_re),
      .sat_o(y_clip_re)
  );

  kudu_round_sat #(
      .IN_W (CalW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_y_im (
      .in_i (cal_round_im),
      .out_o(y_sat_im),
      .sat_o(y_clip_im)
  );

  // e = sat_N(SP - y), zero with feedback off.
  assign err_sum_re = ErrSumW'(sp_re_q) - ErrSumW'(y_re_q);
  assign err_sum_im = ErrSumW'(sp_im_q) - ErrSumW'(y_im_q);

  kudu_round_sat #(
      .IN_W (ErrSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_err_re (
      .in_i (err_sum_re),
      .out_o(err_sat_re),
      .sat_o(err_clip_re)
  );

  kudu_round_sat #(
      .IN_W (ErrSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_err_im (
      .in_i (err_sum_im),
      .out_o(err_sat_im),
      .sat_o(err_clip_im)
  );

  assign err_re = fb_en_i ? err_sat_re : '0;
  assign err_im = fb_en_i ? err_sat_im : '0;

  // w = sat_N(g + FF), FF zero with feed-forward off.
  assign ff_used_re = ff_en_i ? ff_re_q : '0;
  assign ff_used_im = ff_en_i ? ff_im_q : '0;
  assign ff_sum_re = FfSumW'(g_re_q) + FfSumW'(ff_used_re);
  assign ff_sum_im = FfSumW'(g_im_q) + FfSumW'(ff_used_im);

  kudu_round_sat #(
      .IN_W (FfSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_w_re (
      .in_i (ff_sum_re),
      .out_o(w_re),
      .sat_o(w_clip_re)
  );

  kudu_round_sat #(
      .IN_W (FfSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_w_im (
      .in_i (ff_sum_im),
      .out_o(w_im),
      .sat_o(w_clip_im)
  );

  // u' = sat_N(z + u0).
  assign off_sum_re = OffSumW'(z_re_q) + OffSumW'(u0_re_i);
  assign off_sum_im = OffSumW'(z_im_q) + OffSumW'(u0_im_i);

  kudu_round_sat #(
      .IN_W (OffSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_u_re (
      .in_i (off_sum_re),
      .out_o(u_re),
      .sat_o(u_clip_re)
  );

  kudu_round_sat #(
      .IN_W (OffSumW),
      .SHIFT(0),
      .OUT_W(DATA_W)
  ) u_sat_u_im (
      .in_i (off_sum_im),
      .out_o(u_im),
      .sat_o(u_clip_im)
  );

  // ---------------------------------------------------------------------------
  // Stage registers of the datapath, qualified by the schedule
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (sched_q[StY]) begin
      y_re_q <= y_sat_re;
      y_im_q <= y_sat_im;
    end
    if (sched_q[StG]) begin
      g_re_q <= gain_round_re;
      g_im_q <= gain_round_im;
    end
    if (sched_q[StZ]) begin
      z_re_q <= cal_round_re;
      z_im_q <= cal_round_im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_acc_q <= 1'b0;
    end else if (sched_q[StY]) begin
      clip_acc_q <= y_clip_re | y_clip_im;
    end else if (sched_q[StOpGain]) begin
      clip_acc_q <= clip_acc_q | (fb_en_i & (err_clip_re | err_clip_im));
    end else if (sched_q[StOpInCal]) begin
      clip_acc_q <= clip_acc_q | w_clip_re | w_clip_im;
    end
  end

  // ---------------------------------------------------------------------------
  // DAC-load cycle and outputs. force_zero wins over the load: an abort clears
  // the drive at once and keeps it cleared, not just at the next update.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_update_q <= 1'b0;
      dac_i_q      <= '0;
      dac_q_q      <= '0;
      upd_role_q   <= '0;
      sat_q        <= 1'b0;
    end else begin
      dac_update_q <= sched_q[StLoad];
      sat_q        <= sched_q[StLoad] & role_i.drive_en & (clip_acc_q | u_clip_re | u_clip_im);
      if (sched_q[StLoad]) begin
        upd_role_q <= role_i;
      end
      if (force_zero_i) begin
        dac_i_q <= '0;
        dac_q_q <= '0;
      end else if (sched_q[StLoad]) begin
        dac_i_q <= role_i.drive_en ? u_re : '0;
        dac_q_q <= role_i.drive_en ? u_im : '0;
      end
    end
  end

  assign pre_update_o = sched_q[StLoad];
  assign dac_update_o = dac_update_q;
  assign dac_i_o = dac_i_q;
  assign dac_q_o = dac_q_q;
  assign upd_role_o = upd_role_q;
  assign y_i_o = y_re_q;
  assign y_q_o = y_im_q;
  assign sat_o = sat_q;

  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_ctrl_path: DATA_W must be in 16 .. 18");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  // A saturation at each of the controller's saturation points.
  c_sat_y :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_q[StY] && (y_clip_re || y_clip_im));
  c_sat_e :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_q[StOpGain] && fb_en_i && (err_clip_re || err_clip_im));
  c_sat_w :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_q[StOpInCal] && (w_clip_re || w_clip_im));
  c_sat_u :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_q[StLoad] && (u_clip_re || u_clip_im));
  // force_zero wins over a DAC load in the same cycle.
  c_force_zero_at_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) force_zero_i && sched_q[StLoad] && role_i.drive_en);

  // Edges since the reset released, up to LCtrl: no $past, $stable, |=> or
  // ##LCtrl below reaches the cycle before a reset, however short. The reset
  // clears the schedule, so no update is due in the first LCtrl edges.
  localparam int unsigned AgeW = $clog2(LCtrl + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(LCtrl);
  logic [AgeW-1:0] reset_age_q;
  logic            past_valid;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  assign past_valid = (reset_age_q != '0);

  // Latency invariant: every capture gives exactly one DAC update LCtrl cycles
  // later, unless a reset came in between.
  a_latency_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_i |-> ##LCtrl (dac_update_o || (reset_age_q != AgeFull)));
  // An 18-deep history of one bit costs nothing worth noting in simulation.
  /* verilator lint_off TICKCOUNT */
  a_update_only_after_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dac_update_o |-> (reset_age_q == AgeFull) && $past(
      capture_i, LCtrl
  ));
  /* verilator lint_on TICKCOUNT */
  // The capture follows its tick within the maximum ADC delay, before the next
  // tick, so the table entry taken at the tick belongs to the captured sample.
  localparam int unsigned SinceW = $clog2(kudu_pkg::AdcDelayMax + 2);
  localparam logic [SinceW-1:0] SinceMax = SinceW'(kudu_pkg::AdcDelayMax + 1);
  // Cycles since the last tick, held at SinceMax when none came recently.
  logic [SinceW-1:0] since_tick_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= SinceMax;
    end else if (tick_i) begin
      since_tick_q <= SinceW'(1);
    end else if (since_tick_q != SinceMax) begin
      since_tick_q <= since_tick_q + SinceW'(1);
    end
  end
  a_capture_after_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_i |-> tick_i || since_tick_q != SinceMax);
  // The table entry register is rewritten at a tick: no sample may be in flight.
  a_tick_not_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i |-> !busy);
  a_pre_update_before_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_update_o |=> !past_valid || dac_update_o);
  a_exact_roundings_never_clip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prod_valid |-> !(cal_flag_re || cal_flag_im || gain_flag_re || gain_flag_im));
  // The multiplier schedule serves one sample at a time.
  a_no_start_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_i |-> !busy);
  // The settings are read at several stages of one sample, so they must hold
  // still while it is in flight (the active set loads only at a pre-tick).
  logic [6*DATA_W+1:0] settings;
  assign settings = {fb_en_i, ff_en_i, c_re_i, c_im_i, d_re_i, d_im_i, u0_re_i, u0_im_i};
  a_settings_stable_in_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> past_valid && $stable(settings));
  // The detector result is read blind at StOpCal, so it must arrive exactly then.
  a_detector_on_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid_i == sched_q[StOpCal]);
  a_products_on_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prod_valid == (sched_q[StY] | sched_q[StG] | sched_q[StZ]));
  logic [2*DATA_W-1:0] det_pair;
  assign det_pair = {det_i_i, det_q_i};
  a_detector_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid_i |-> !$isunknown(det_pair));
  // Drive is zero from the cycle after force_zero rises, for as long as it is held.
  a_force_zero_clears_dac :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    force_zero_i |=> !past_valid || (dac_i_o == '0 && dac_q_o == '0));
  // The DAC changes only at an update or in the cycle after force_zero. The
  // check starts one edge after reset, as the reset edge itself clears the DAC.
  logic [2*DATA_W-1:0] dac_pair;
  logic [2*DATA_W-1:0] dac_pair_past_q;
  logic                dac_check_armed_q;
  logic                force_zero_past_q;
  assign dac_pair = {dac_i_o, dac_q_o};
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_pair_past_q   <= '0;
      dac_check_armed_q <= 1'b0;
      force_zero_past_q <= 1'b0;
    end else begin
      dac_pair_past_q   <= dac_pair;
      dac_check_armed_q <= 1'b1;
      force_zero_past_q <= force_zero_i;
    end
  end
  a_dac_changes_only_at_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dac_check_armed_q && dac_pair != dac_pair_past_q |-> dac_update_o || force_zero_past_q);
  a_dac_nonzero_only_with_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dac_i_o != '0 || dac_q_o != '0) |-> upd_role_o.drive_en);
  a_sat_with_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sat_o |-> dac_update_o && upd_role_o.drive_en);
`endif

endmodule
