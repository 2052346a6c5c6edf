// kudu_detune_est: detuning and half-bandwidth from the field decay on
// kudu_llrf's monitor port. Per sample arg(v_k conj v_(k-L)) / L and ln |v_k|^2
// by iterative CORDIC; per pulse exact least-squares sums and one solve.
module kudu_detune_est
  import kudu_detune_est_pkg::*;
#(
    parameter int unsigned DATA_W      = 18,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input  logic                       clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                       cfg_i,
    input  logic                       boundary_i,
    input  logic                       mon_valid_i,
    input  logic signed [  DATA_W-1:0] mon_v_i_i,
    input  logic signed [  DATA_W-1:0] mon_v_q_i,
    input  logic        [  IndexW-1:0] mon_index_i,
    input  logic        [         1:0] mon_phase_i,
    input  logic                       mon_first_i,
    input  logic                       mon_last_i,
    output logic                       est_valid_o,
    output logic        [  IndexW-1:0] est_index_o,
    output logic        [         1:0] est_phase_o,
    output logic        [  IndexW-1:0] est_j_o,
    output logic signed [    AngW-1:0] est_dw_o,
    output logic        [     LnW-1:0] est_ln_o,
    output logic        [    MagW-1:0] est_mag_sq_o,
    output logic                       est_masked_o,
    output logic                       est_sat_o,
    output logic                       est_fit_o,
    output logic                       done_o,
    output res_t                       result_o,
    output logic        [CounterW-1:0] drop_count_o,
    output logic        [CounterW-1:0] lost_count_o,
    output cfg_t                       cfg_active_o
);

  // ---------------------------------------------------------------------------
  // Schedule of one sample (c0 = its accepted mon_valid_i; stage_q = s in c_s)
  // ---------------------------------------------------------------------------
  localparam int unsigned StageW = $clog2(EstLatency + 1);
  localparam logic [StageW-1:0] StFront = StageW'(1);  // front start, window
  localparam logic [StageW-1:0] StMask = StageW'(7);  // mask, exponent term, history
  localparam logic [StageW-1:0] StCordic = StageW'(8);  // both vectoring runs start
  localparam logic [StageW-1:0] StRound = StageW'(81);  // runs done: angle, ln sum
  localparam logic [StageW-1:0] StLn = StageW'(82);  // ln rounding
  localparam logic [StageW-1:0] StSums = StageW'(83);  // into the sums
  localparam logic [StageW-1:0] StOut = StageW'(EstLatency - 1);  // outputs registered
  localparam logic [StageW-1:0] StLast = StageW'(EstLatency);  // commit cycle
  localparam int unsigned SpaceW = $clog2(MinSpacing + 1);
  localparam logic [SpaceW-1:0] SpaceMax = SpaceW'(MinSpacing);
  localparam int unsigned WaitW = $clog2(DoneLatency - EstLatency + 1);
  localparam logic [WaitW-1:0] WaitLast = WaitW'(DoneLatency - EstLatency - 1);
  localparam int unsigned ExpLnW = 44;  // e * ln 2 * 2^38, e <= 35
  localparam int unsigned LnSumW = 45;
  localparam int unsigned LnShift = CordFrac - 26;  // to the LSB 2^-26 of ln
  localparam int unsigned LnRoundW = LnW + 2;  // sign and one bit above ln |v|^2 < 2^31
  localparam logic signed [AngW-1:0] AngMax = {1'b0, {(AngW - 1) {1'b1}}};
  localparam logic signed [AngW-1:0] AngMin = {1'b1, {(AngW - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Active configuration: loaded at the boundary strobe and once after reset
  // ---------------------------------------------------------------------------
  logic loaded_q;
  cfg_t cfg_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      cfg_active_q <= '0;
    end else begin
      loaded_q <= 1'b1;
      if (boundary_i || !loaded_q) begin
        cfg_active_q <= cfg_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance, pulse start, predecessor chain and decay base (c0)
  // ---------------------------------------------------------------------------
  logic [  SpaceW-1:0] since_q;
  logic                any_q;
  logic                bnd_seen_q;
  logic [  IndexW-1:0] prev_index_q;
  logic [         1:0] chain_q;
  logic                base_valid_q;
  logic [  IndexW-1:0] base_q;
  logic [CounterW-1:0] drop_count_q;
  logic                accept;
  logic                pulse_start;
  logic                restart;
  logic [         1:0] chain_new;
  logic                has_pred;
  logic                base_valid_eff;
  logic                is_decay;
  logic [  IndexW-1:0] j_new;

  assign accept = mon_valid_i && (since_q == SpaceMax);
  assign pulse_start = mon_first_i || !any_q || bnd_seen_q;
  assign restart = pulse_start || (mon_index_i != prev_index_q + IndexW'(1));
  assign chain_new = restart ? 2'd0 : ((chain_q == 2'd2) ? 2'd2 : chain_q + 2'd1);
  assign has_pred = cfg_active_q.lag2 ? (chain_new == 2'd2) : (chain_new != 2'd0);
  assign base_valid_eff = !pulse_start && base_valid_q;
  assign is_decay = (mon_phase_i == MonDecay);
  assign j_new = (is_decay && base_valid_eff) ? (mon_index_i - base_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q      <= SpaceMax;
      any_q        <= 1'b0;
      bnd_seen_q   <= 1'b0;
      prev_index_q <= '0;
      chain_q      <= '0;
      base_valid_q <= 1'b0;
      base_q       <= '0;
      drop_count_q <= '0;
    end else begin
      if (accept) begin
        since_q <= SpaceW'(1);
      end else if (since_q != SpaceMax) begin
        since_q <= since_q + SpaceW'(1);
      end
      if (mon_valid_i && !accept && (drop_count_q != '1)) begin
        drop_count_q <= drop_count_q + CounterW'(1);
      end
      // A boundary in the cycle of a sample counts for the next one.
      if (boundary_i) begin
        bnd_seen_q <= 1'b1;
      end else if (accept) begin
        bnd_seen_q <= 1'b0;
      end
      if (accept) begin
        any_q        <= 1'b1;
        prev_index_q <= mon_index_i;
        chain_q      <= chain_new;
        if (is_decay && !base_valid_eff) begin
          base_q       <= mon_index_i;
          base_valid_q <= 1'b1;
        end else begin
          base_valid_q <= base_valid_eff;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample context, held from c1 to the commit
  // ---------------------------------------------------------------------------
  logic        [StageW-1:0] stage_q;
  logic signed [DATA_W-1:0] hv1_re_q;
  logic signed [DATA_W-1:0] hv1_im_q;
  logic signed [DATA_W-1:0] hv2_re_q;
  logic signed [DATA_W-1:0] hv2_im_q;
  logic        [  MagW-1:0] hp1_q;
  logic        [  MagW-1:0] hp2_q;
  logic signed [DATA_W-1:0] ctx_v_re_q;
  logic signed [DATA_W-1:0] ctx_v_im_q;
  logic signed [DATA_W-1:0] ctx_p_re_q;
  logic signed [DATA_W-1:0] ctx_p_im_q;
  logic        [  MagW-1:0] ctx_pp_q;  // |v_(k-L)|^2
  logic        [  MagW-1:0] ctx_th_q;  // max(mag_min_sq, 1)
  logic        [IndexW-1:0] ctx_index_q;
  logic        [       1:0] ctx_phase_q;
  logic        [IndexW-1:0] ctx_j_q;
  logic        [IndexW-1:0] ctx_skip_q;
  logic        [IndexW-1:0] ctx_len_q;
  logic                     ctx_decay_q;
  logic                     ctx_last_q;
  logic                     ctx_start_q;
  logic                     ctx_pred_q;
  logic                     ctx_lag2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q     <= '0;
      ctx_decay_q <= 1'b0;
      ctx_last_q  <= 1'b0;
      ctx_start_q <= 1'b0;
      ctx_pred_q  <= 1'b0;
      ctx_lag2_q  <= 1'b0;
      ctx_phase_q <= MonNone;
      ctx_index_q <= '0;
      ctx_j_q     <= '0;
    end else begin
      if (accept) begin
        stage_q <= StageW'(1);
      end else if (stage_q == StLast) begin
        stage_q <= '0;
      end else if (stage_q != '0) begin
        stage_q <= stage_q + StageW'(1);
      end
      if (accept) begin
        ctx_decay_q <= is_decay;
        ctx_last_q  <= mon_last_i;
        ctx_start_q <= pulse_start;
        ctx_pred_q  <= has_pred;
        ctx_lag2_q  <= cfg_active_q.lag2;
        ctx_phase_q <= mon_phase_i;
        ctx_index_q <= mon_index_i;
        ctx_j_q     <= j_new;
      end
    end
  end

  // Sample data: datapath, qualified by stage_q.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_v_re_q <= mon_v_i_i;
      ctx_v_im_q <= mon_v_q_i;
      ctx_p_re_q <= cfg_active_q.lag2 ? hv2_re_q : hv1_re_q;
      ctx_p_im_q <= cfg_active_q.lag2 ? hv2_im_q : hv1_im_q;
      ctx_pp_q   <= cfg_active_q.lag2 ? hp2_q : hp1_q;
      ctx_th_q   <= (cfg_active_q.mag_min_sq == '0) ? MagW'(1) : cfg_active_q.mag_min_sq;
      ctx_skip_q <= cfg_active_q.fit_skip;
      ctx_len_q  <= cfg_active_q.fit_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Front: |v|^2, w, normalisation (c1 .. c8)
  // ---------------------------------------------------------------------------
  logic                    front_done;
  logic        [ MagW-1:0] mag_sq;
  logic signed [ProdW-1:0] w_re;
  logic signed [ProdW-1:0] w_im;
  logic        [LeadW-1:0] lead;
  logic signed [CordW-1:0] hyp_x;
  logic signed [CordW-1:0] hyp_y;

  kudu_detune_est_front u_front (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (stage_q == StFront),
      .v_re_i  (ctx_v_re_q),
      .v_im_i  (ctx_v_im_q),
      .p_re_i  (ctx_p_re_q),
      .p_im_i  (ctx_p_im_q),
      .done_o  (front_done),
      .mag_sq_o(mag_sq),
      .w_re_o  (w_re),
      .w_im_o  (w_im),
      .lead_o  (lead),
      .hyp_x_o (hyp_x),
      .hyp_y_o (hyp_y)
  );

  // History of v and |v|^2: shifted once per accepted sample, after its front.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hv1_re_q <= '0;
      hv1_im_q <= '0;
      hv2_re_q <= '0;
      hv2_im_q <= '0;
      hp1_q    <= '0;
      hp2_q    <= '0;
    end else if (stage_q == StMask) begin
      hv2_re_q <= hv1_re_q;
      hv2_im_q <= hv1_im_q;
      hv1_re_q <= ctx_v_re_q;
      hv1_im_q <= ctx_v_im_q;
      hp2_q    <= hp1_q;
      hp1_q    <= mag_sq;
    end
  end

  // Window (c1), mask and the exponent's ln 2 multiple (c7).
  logic              in_win_q;
  logic              masked_q;
  logic [ExpLnW-1:0] exp_ln_q;
  logic [ExpLnW-1:0] exp_ln;
  logic [IndexW-1:0] j_off;

  assign j_off = ctx_j_q - ctx_skip_q;

  always_comb begin
    exp_ln = '0;
    for (int exponent = 0; exponent < MagW; exponent++) begin
      if (lead == LeadW'(exponent)) begin
        exp_ln = ExpLnW'(exponent) * ExpLnW'(Ln2Q38);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_win_q <= 1'b0;
      masked_q <= 1'b0;
    end else begin
      if (stage_q == StFront) begin
        in_win_q <= ctx_decay_q && (ctx_j_q >= ctx_skip_q) &&
            ((ctx_len_q == '0) || (j_off < ctx_len_q)) && (ctx_j_q < IndexW'(MAX_SAMPLES));
      end
      if (stage_q == StMask) begin
        masked_q <= !ctx_pred_q || (mag_sq < ctx_th_q) || (ctx_pp_q < ctx_th_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q == StMask) begin
      exp_ln_q <= exp_ln;
    end
  end

  // ---------------------------------------------------------------------------
  // Vectoring runs (c8 .. c81)
  // ---------------------------------------------------------------------------
  logic                    circ_done;
  logic                    hyp_done;
  logic signed [CordW-1:0] circ_z;
  logic signed [CordW-1:0] hyp_z;

  kudu_detune_est_cordic #(
      .HYPERBOLIC(1'b0)
  ) u_circ (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(front_done),
      .x_i    (CordW'(w_re) <<< CordGuard),
      .y_i    (CordW'(w_im) <<< CordGuard),
      .done_o (circ_done),
      .z_o    (circ_z)
  );

  kudu_detune_est_cordic #(
      .HYPERBOLIC(1'b1)
  ) u_hyp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(front_done),
      .x_i    (hyp_x),
      .y_i    (hyp_y),
      .done_o (hyp_done),
      .z_o    (hyp_z)
  );

  // ---------------------------------------------------------------------------
  // Roundings (c81, c82)
  // ---------------------------------------------------------------------------
  logic signed [    AngW-1:0] dw_lag1;
  logic signed [    AngW-1:0] dw_lag2;
  logic                       dw_lag1_sat;
  logic                       dw_lag2_sat;
  logic signed [    AngW-1:0] dw_q;
  logic                       dw_sat_q;
  logic signed [  LnSumW-1:0] ln_sum_q;
  logic signed [LnRoundW-1:0] ln_round;
  // ln |v|^2 stays far below the clip of the rounding's width.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       ln_round_sat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     LnW-1:0] ln_q;

  kudu_round_sat #(
      .IN_W (CordW),
      .SHIFT(CordFrac - 34),
      .OUT_W(AngW)
  ) u_round_lag1 (
      .in_i (circ_z),
      .out_o(dw_lag1),
      .sat_o(dw_lag1_sat)
  );

  kudu_round_sat #(
      .IN_W (CordW),
      .SHIFT(CordFrac - 33),
      .OUT_W(AngW)
  ) u_round_lag2 (
      .in_i (circ_z),
      .out_o(dw_lag2),
      .sat_o(dw_lag2_sat)
  );

  kudu_round_sat #(
      .IN_W (LnSumW),
      .SHIFT(LnShift),
      .OUT_W(LnRoundW)
  ) u_round_ln (
      .in_i (ln_sum_q),
      .out_o(ln_round),
      .sat_o(ln_round_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dw_q     <= '0;
      dw_sat_q <= 1'b0;
      ln_q     <= '0;
    end else begin
      if (stage_q == StRound) begin
        if (!ctx_pred_q) begin
          dw_q     <= '0;
          dw_sat_q <= 1'b0;
        end else if (w_re < 0) begin
          // Beyond +-pi/2: far outside the E format, clamped by the sign of w_im.
          dw_q     <= w_im[ProdW-1] ? AngMin : AngMax;
          dw_sat_q <= 1'b1;
        end else begin
          dw_q     <= ctx_lag2_q ? dw_lag2 : dw_lag1;
          dw_sat_q <= ctx_lag2_q ? dw_lag2_sat : dw_lag1_sat;
        end
      end
      if (stage_q == StLn) begin
        if ((mag_sq == '0) || ln_round[LnRoundW-1]) begin
          ln_q <= '0;
        end else begin
          ln_q <= LnW'(ln_round);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q == StRound) begin
      ln_sum_q <= (LnSumW'(hyp_z) <<< 1) + LnSumW'(exp_ln_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Sums (from c83) and the commit (c96)
  // ---------------------------------------------------------------------------
  sums_t sums;
  logic  fit;

  assign fit = in_win_q && !masked_q && !dw_sat_q;

  kudu_detune_est_sums u_sums (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .add_i   (stage_q == StSums),
      .clear_i (ctx_start_q),
      .take_i  (fit),
      .masked_i(in_win_q && masked_q),
      .sat_i   (in_win_q && !masked_q && dw_sat_q),
      .j_i     (ctx_j_q[JW-1:0]),
      .ln_i    (ln_q),
      .dw_i    (dw_q),
      .sums_o  (sums)
  );

  logic                     est_valid_q;
  logic        [IndexW-1:0] est_index_q;
  logic        [       1:0] est_phase_q;
  logic        [IndexW-1:0] est_j_q;
  logic signed [  AngW-1:0] est_dw_q;
  logic        [   LnW-1:0] est_ln_q;
  logic        [  MagW-1:0] est_mag_sq_q;
  logic                     est_masked_q;
  logic                     est_sat_q;
  logic                     est_fit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_valid_q  <= 1'b0;
      est_index_q  <= '0;
      est_phase_q  <= MonNone;
      est_j_q      <= '0;
      est_dw_q     <= '0;
      est_ln_q     <= '0;
      est_mag_sq_q <= '0;
      est_masked_q <= 1'b0;
      est_sat_q    <= 1'b0;
      est_fit_q    <= 1'b0;
    end else begin
      est_valid_q <= (stage_q == StOut);
      if (stage_q == StOut) begin
        est_index_q  <= ctx_index_q;
        est_phase_q  <= ctx_phase_q;
        est_j_q      <= ctx_j_q;
        est_dw_q     <= dw_q;
        est_ln_q     <= ln_q;
        est_mag_sq_q <= mag_sq;
        est_masked_q <= masked_q;
        est_sat_q    <= dw_sat_q;
        est_fit_q    <= fit;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Solve and the record (done at c600 of the last sample)
  // ---------------------------------------------------------------------------
  logic                       commit_last;
  logic                       solve_start;
  logic                       solve_busy_q;
  logic        [   WaitW-1:0] wait_q;
  logic                       done_q;
  res_t                       result_q;
  sums_t                      rec_sums_q;
  logic        [CounterW-1:0] lost_count_q;
  logic                       solver_busy;
  logic                       solver_done;
  logic                       solver_fit_ok;
  logic signed [    AngW-1:0] solver_wh;
  logic signed [    AngW-1:0] solver_start_dw;
  logic signed [    AngW-1:0] solver_slope;
  logic                       solver_wh_sat;
  logic                       solver_start_sat;
  logic                       solver_slope_sat;
  logic                       publish;

  assign commit_last = (stage_q == StLast) && ctx_last_q;
  assign solve_start = commit_last && !solve_busy_q;
  assign publish     = solve_busy_q && (wait_q == WaitLast);

  kudu_detune_est_solve u_solve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (solve_start),
      .sums_i     (sums),
      .busy_o     (solver_busy),
      .done_o     (solver_done),
      .fit_ok_o   (solver_fit_ok),
      .w_half_t_o (solver_wh),
      .dw_start_o (solver_start_dw),
      .dw_slope_o (solver_slope),
      .wh_sat_o   (solver_wh_sat),
      .start_sat_o(solver_start_sat),
      .slope_sat_o(solver_slope_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_busy_q <= 1'b0;
      wait_q       <= '0;
      done_q       <= 1'b0;
      result_q     <= '0;
      rec_sums_q   <= '0;
      lost_count_q <= '0;
    end else begin
      done_q <= publish;
      if (solve_start) begin
        solve_busy_q <= 1'b1;
        wait_q       <= WaitW'(1);
        rec_sums_q   <= sums;
      end else if (done_q) begin
        solve_busy_q <= 1'b0;
      end else if (solve_busy_q) begin
        wait_q <= wait_q + WaitW'(1);
      end
      if (commit_last && solve_busy_q && (lost_count_q != '1)) begin
        lost_count_q <= lost_count_q + CounterW'(1);
      end
      if (publish) begin
        result_q <= '{
            fit_ok: solver_fit_ok,
            wh_sat: solver_wh_sat,
            start_sat: solver_start_sat,
            slope_sat: solver_slope_sat,
            n_fit: rec_sums_q.n_fit,
            n_masked: rec_sums_q.n_masked,
            n_sat: rec_sums_q.n_sat,
            w_half_t: solver_wh,
            dw_start: solver_start_dw,
            dw_slope: solver_slope,
            sum_j: rec_sums_q.sum_j,
            sum_jj: rec_sums_q.sum_jj,
            sum_l: rec_sums_q.sum_l,
            sum_jl: rec_sums_q.sum_jl,
            sum_d: rec_sums_q.sum_d,
            sum_jd: rec_sums_q.sum_jd
        };
      end
    end
  end

  assign est_valid_o  = est_valid_q;
  assign est_index_o  = est_index_q;
  assign est_phase_o  = est_phase_q;
  assign est_j_o      = est_j_q;
  assign est_dw_o     = est_dw_q;
  assign est_ln_o     = est_ln_q;
  assign est_mag_sq_o = est_mag_sq_q;
  assign est_masked_o = est_masked_q;
  assign est_sat_o    = est_sat_q;
  assign est_fit_o    = est_fit_q;
  assign done_o       = done_q;
  assign result_o     = result_q;
  assign drop_count_o = drop_count_q;
  assign lost_count_o = lost_count_q;
  assign cfg_active_o = cfg_active_q;

  if (DATA_W != DataW) begin : g_bad_data_w
    $fatal(1, "kudu_detune_est: DATA_W must be kudu_detune_est_pkg::DataW (18)");
  end
  if (MAX_SAMPLES < 16 || MAX_SAMPLES > MaxWindow) begin : g_bad_max_samples
    $fatal(1, "kudu_detune_est: MAX_SAMPLES must be 16 .. 4096");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Edges since the reset released, up to the longest delay checked: no check
  // below compares with, or waits across, a cycle before a reset, however short.
  localparam int unsigned SolveDelay = DoneLatency - EstLatency;
  localparam int unsigned AgeMax = (SolveDelay > EstLatency) ? SolveDelay : EstLatency;
  localparam int unsigned AgeW = $clog2(AgeMax + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(AgeMax);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  // The active set changes only at the boundary strobe or in the first cycle
  // after reset.
  a_active_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q != '0) && !$stable(
      cfg_active_q
  ) |-> $past(
      boundary_i
  ) || !$past(
      loaded_q
  ));
  // The record changes only with done_o.
  a_record_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q != '0) && !$stable(
      result_q
  ) |-> done_q);
  // Fixed latencies.
  a_est_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> ##EstLatency (est_valid_q || (reset_age_q < AgeW'(EstLatency))));
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    solve_start |-> ##SolveDelay (done_q || (reset_age_q < AgeW'(SolveDelay))));
  // One sample in flight: a sample is accepted only when the last one is over.
  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (stage_q == '0));
  // The vectoring runs end in the rounding cycle.
  a_cordic_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_q == StRound) |-> (circ_done && hyp_done));
  a_front_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_done |-> (stage_q == StCordic));
  // The solver has finished when the record is published.
  a_solver_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) publish |-> !solver_busy);
  a_solver_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_done |-> solve_busy_q);
  // ln |v|^2 of the integer is non-negative and below 2^31.
  a_ln_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((stage_q == StLn) && (mag_sq != '0)) |-> (ln_round < (LnRoundW'(1) <<< LnW)));
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({mon_valid_i, boundary_i}));
  a_monitor_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_i |-> !$isunknown(
      {mon_v_i_i, mon_v_q_i, mon_index_i, mon_phase_i, mon_first_i, mon_last_i}
  ));
`endif

endmodule
