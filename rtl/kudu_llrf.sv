// kudu-llrf top level: pulsed I/Q controller and cavity emulator, AXI4 master.
// Wiring only, plus the IF mux register and the zero-forcing muxes of the
// emulator's drive and beam inputs.
module kudu_llrf
  import kudu_pkg::*;
#(
    parameter int unsigned DATA_W      = 18,
    parameter int unsigned STATE_W     = 32,
    parameter int unsigned AXI_DW      = 64,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned SAMPLE_DIV  = 500,
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned AXI_IW      = 4,
    parameter int unsigned BURST_LEN   = 8,
    parameter type         axi_req_t   = kudu_pkg::axi_req_t,
    parameter type         axi_rsp_t   = kudu_pkg::axi_rsp_t
) (
    input  logic                         clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                         cfg_i,
    input  logic                         trig_i,
    input  logic                         interlock_i,
    output logic                         adc_strobe_o,
    input  logic signed [    DATA_W-1:0] adc_data_i,
    output logic                         dac_update_o,
    output logic signed [    DATA_W-1:0] dac_i_o,
    output logic signed [    DATA_W-1:0] dac_q_o,
    input  logic signed [    DATA_W-1:0] ext_drive_i_i,
    input  logic signed [    DATA_W-1:0] ext_drive_q_i,
    output logic signed [    DATA_W-1:0] emu_if_o,
    output logic                         emu_v_valid_o,
    output logic signed [    DATA_W-1:0] emu_v_i_o,
    output logic signed [    DATA_W-1:0] emu_v_q_o,
    output axi_req_t                     axi_req_o,
    input  axi_rsp_t                     axi_rsp_i,
    output logic                         irq_o,
    input  logic                         irq_ack_i,
    output logic                         busy_o,
    output phase_e                       phase_o,
    output status_t                      status_o,
    output logic                         mon_valid_o,
    output logic signed [    DATA_W-1:0] mon_u_i_o,
    output logic signed [    DATA_W-1:0] mon_u_q_o,
    output logic signed [    DATA_W-1:0] mon_v_i_o,
    output logic signed [    DATA_W-1:0] mon_v_q_o,
    output logic        [SampleIdxW-1:0] mon_index_o,
    output logic        [           1:0] mon_phase_o,
    output logic                         mon_first_o,
    output logic                         mon_last_o
);

  // ---------------------------------------------------------------------------
  // Parameter legality (section 2 of the specification)
  // ---------------------------------------------------------------------------
  // The number formats meet the required ranges (GAIN to 250 at 1/256 or
  // finer) at 18 bits only; the datapath units themselves take 16 to 18.
  if (DATA_W != 18) begin : g_bad_data_w
    $fatal(1, "kudu_llrf: DATA_W must be 18");
  end
  if (STATE_W < DATA_W + 2 || STATE_W > 32) begin : g_bad_state_w
    $fatal(1, "kudu_llrf: STATE_W must be DATA_W + 2 to 32");
  end
  if (AXI_DW != 64) begin : g_bad_axi_dw
    $fatal(1, "kudu_llrf: AXI_DW must be 64 (the memory layouts are 64-bit words)");
  end
  if (MAX_SAMPLES < 16 || MAX_SAMPLES > 65535) begin : g_bad_max_samples
    $fatal(1, "kudu_llrf: MAX_SAMPLES must be 16 to 65535");
  end
  if (SAMPLE_DIV < 128 || SAMPLE_DIV > 65535) begin : g_bad_sample_div
    $fatal(1, "kudu_llrf: SAMPLE_DIV must be 128 to 65535");
  end
  if (AXI_AW < 13 || AXI_AW > 32) begin : g_bad_axi_aw
    $fatal(1, "kudu_llrf: AXI_AW must be 13 to 32");
  end
  if (AXI_IW < 1 || AXI_IW > 8) begin : g_bad_axi_iw
    $fatal(1, "kudu_llrf: AXI_IW must be 1 to 8");
  end
  if (BURST_LEN < 2 || BURST_LEN > 16) begin : g_bad_burst_len
    $fatal(1, "kudu_llrf: BURST_LEN must be 2 to 16");
  end

  // ---------------------------------------------------------------------------
  // Asynchronous inputs
  // ---------------------------------------------------------------------------
  logic trig_sync;
  logic interlock_sync;

  // The trigger synchronizer resets high, as the sequencer's edge detector
  // does: a trigger line already high at the reset release is no edge.
  kudu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_trig_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trig_i),
      .q_o   (trig_sync)
  );

  kudu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_interlock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (interlock_i),
      .q_o   (interlock_sync)
  );

  // ---------------------------------------------------------------------------
  // Sample timer
  // ---------------------------------------------------------------------------
  logic                 tick;
  logic                 pre_tick;
  logic [          1:0] if_phase;
  logic                 capture;
  logic [AdcDelayW-1:0] adc_delay;

  kudu_sample_timer #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_timer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .adc_delay_i(adc_delay),
      .tick_o     (tick),
      .pre_tick_o (pre_tick),
      .if_phase_o (if_phase),
      .capture_o  (capture)
  );

  assign adc_strobe_o = tick;

  // ---------------------------------------------------------------------------
  // Descriptor sets, sequencer-facing signals
  // ---------------------------------------------------------------------------
  desc_t                       shadow;
  // The datapath reads only its coefficient fields of the active set, and only
  // the low DATA_W bits of data-width lanes; the AXI master reads only the
  // attribute fields of the sampled configuration; the emulator and capture
  // read only the gating bits of the update role.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                       active;
  cfg_t                        cfg_sampled;
  sample_role_t                upd_role;
  /* verilator lint_on UNUSEDSIGNAL */
  sample_role_t                role;
  logic                        force_zero;
  logic                        pop;
  logic                        load_active;
  logic                        fetch_start;
  logic                        fetch_abort;
  logic                        fetch_done;
  fetch_result_t               fetch_result;
  logic                        pf_start;
  logic                        pf_abort;
  logic                        pf_primed;
  logic                        pf_entry_valid;
  logic                        pf_rd_err;
  logic                        cap_start;
  logic                        cap_abort;
  logic                        cap_overflow;
  logic                        cap_wr_err;
  logic                        cap_idle;
  logic                        rd_idle;
  logic                        wr_idle;
  logic                        stat_req;
  logic          [       31:0] stat_addr;
  status_rec_t                 stat_rec;
  logic                        stat_done;
  logic                        stat_err;
  logic                        busy;
  logic          [PeakSqW-1:0] peak_drive_sq;
  logic          [PeakSqW-1:0] peak_field_sq;
  logic          [       15:0] emu_sat_count;
  logic                        pulse_state_sat;
  logic                        pulse_out_sat;
  logic                        mon_idle;

  // ---------------------------------------------------------------------------
  // IF mux: ADC pins or the emulator, registered at the capture cycle
  // ---------------------------------------------------------------------------
  logic signed   [ DATA_W-1:0] emu_if;
  logic signed   [ DATA_W-1:0] if_sample_q;
  logic                        if_valid_q;

  // Datapath register, qualified by if_valid_q.
  always_ff @(posedge clk_i) begin
    if (capture) begin
      if_sample_q <= active.det_emu ? emu_if : adc_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if_valid_q <= 1'b0;
    end else begin
      if_valid_q <= capture;
    end
  end

  // ---------------------------------------------------------------------------
  // I/Q detector and controller path
  // ---------------------------------------------------------------------------
  logic                     det_valid;
  logic signed [DATA_W-1:0] det_i;
  logic signed [DATA_W-1:0] det_q;

  kudu_iq_detector #(
      .DATA_W(DATA_W)
  ) u_detector (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(if_valid_q),
      .x_i    (if_sample_q),
      .phase_i(if_phase),
      .valid_o(det_valid),
      .i_o    (det_i),
      .q_o    (det_q)
  );

  logic signed [DATA_W-1:0] tab_sp_re;
  logic signed [DATA_W-1:0] tab_sp_im;
  logic signed [DATA_W-1:0] tab_gain_re;
  logic signed [DATA_W-1:0] tab_gain_im;
  logic signed [DATA_W-1:0] tab_ff_re;
  logic signed [DATA_W-1:0] tab_ff_im;
  logic                     upd_load;
  logic                     dac_update;
  logic signed [DATA_W-1:0] dac_i;
  logic signed [DATA_W-1:0] dac_q;
  logic signed [DATA_W-1:0] field_i;
  logic signed [DATA_W-1:0] field_q;
  logic                     sample_sat;

  kudu_ctrl_path #(
      .DATA_W(DATA_W)
  ) u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick),
      .capture_i    (capture),
      .tab_pop_i    (pop),
      .tab_sp_re_i  (tab_sp_re),
      .tab_sp_im_i  (tab_sp_im),
      .tab_gain_re_i(tab_gain_re),
      .tab_gain_im_i(tab_gain_im),
      .tab_ff_re_i  (tab_ff_re),
      .tab_ff_im_i  (tab_ff_im),
      .det_valid_i  (det_valid),
      .det_i_i      (det_i),
      .det_q_i      (det_q),
      .fb_en_i      (active.fb_en),
      .ff_en_i      (active.ff_en),
      .c_re_i       (active.c.re[DATA_W-1:0]),
      .c_im_i       (active.c.im[DATA_W-1:0]),
      .d_re_i       (active.d.re[DATA_W-1:0]),
      .d_im_i       (active.d.im[DATA_W-1:0]),
      .u0_re_i      (active.u0.re[DATA_W-1:0]),
      .u0_im_i      (active.u0.im[DATA_W-1:0]),
      .role_i       (role),
      .force_zero_i (force_zero),
      .pre_update_o (upd_load),
      .dac_update_o (dac_update),
      .dac_i_o      (dac_i),
      .dac_q_o      (dac_q),
      .upd_role_o   (upd_role),
      .y_i_o        (field_i),
      .y_q_o        (field_q),
      .sat_o        (sample_sat)
  );

  assign dac_update_o = dac_update;
  assign dac_i_o      = dac_i;
  assign dac_q_o      = dac_q;

  // ---------------------------------------------------------------------------
  // Detuning generator, pole unit and cavity emulator
  // ---------------------------------------------------------------------------
  logic [EFmtW-1:0] detune;
  logic [EFmtW-1:0] detune_fill;
  logic [EFmtW-1:0] detune_flat;
  logic [EFmtW-1:0] coef_a;
  logic [EFmtW-1:0] coef_b;

  kudu_detuning u_detuning (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sample_i    (upd_load),
      .first_i     (role.first),
      .slope_i     (role.slope),
      .start_i     (active.detune_start),
      .fill_slope_i(active.fill_slope),
      .flat_slope_i(active.flat_slope),
      .dw_o        (detune),
      .dw_fill_o   (detune_fill),
      .dw_flat_o   (detune_flat)
  );

  kudu_pole u_pole (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (load_active),
      .exact_i     (active.pole_exact),
      .w_half_t_i  (active.w_half_t),
      .sample_i    (upd_load),
      .active_i    (role.active),
      .first_i     (role.first),
      .slope_i     (role.slope),
      .next_slope_i(role.next_slope),
      .dw_i        (detune),
      .dw_fill_i   (detune_fill),
      .dw_flat_i   (detune_flat),
      .coef_a_o    (coef_a),
      .coef_b_o    (coef_b)
  );

  // The emulator sees zero drive and beam unless this sample's update role
  // allows them: decay, between pulses and after an abort it runs with u = 0.
  logic signed [DATA_W-1:0] emu_drive_re;
  logic signed [DATA_W-1:0] emu_drive_im;
  logic signed [DATA_W-1:0] emu_beam_re;
  logic signed [DATA_W-1:0] emu_beam_im;

  always_comb begin
    emu_drive_re = '0;
    emu_drive_im = '0;
    if (upd_role.drive_en) begin
      emu_drive_re = active.emu_ext ? ext_drive_i_i : dac_i;
      emu_drive_im = active.emu_ext ? ext_drive_q_i : dac_q;
    end
    emu_beam_re = upd_role.beam ? active.ub.re[DATA_W-1:0] : '0;
    emu_beam_im = upd_role.beam ? active.ub.im[DATA_W-1:0] : '0;
  end

  logic emu_busy;
  logic emu_v_valid;
  logic emu_state_sat;
  logic emu_out_sat;

  kudu_emulator #(
      .DATA_W (DATA_W),
      .STATE_W(STATE_W)
  ) u_emulator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .upd_i      (dac_update),
      .first_i    (upd_role.first),
      .if_phase_i (if_phase),
      .drive_re_i (emu_drive_re),
      .drive_im_i (emu_drive_im),
      .beam_re_i  (emu_beam_re),
      .beam_im_i  (emu_beam_im),
      .coef_a_i   (coef_a),
      .coef_b_i   (coef_b),
      .f_re_i     (active.f.re),
      .f_im_i     (active.f.im),
      .busy_o     (emu_busy),
      .if_o       (emu_if),
      .v_valid_o  (emu_v_valid),
      .v_re_o     (emu_v_i_o),
      .v_im_o     (emu_v_q_o),
      .state_sat_o(emu_state_sat),
      .out_sat_o  (emu_out_sat)
  );

  assign emu_if_o      = emu_if;
  assign emu_v_valid_o = emu_v_valid;

  // ---------------------------------------------------------------------------
  // Monitor port and pulse statistics
  // ---------------------------------------------------------------------------
  kudu_monitor #(
      .DATA_W(DATA_W)
  ) u_monitor (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .busy_i         (busy),
      .dac_update_i   (dac_update),
      .upd_role_i     (upd_role),
      .u_re_i         (dac_i),
      .u_im_i         (dac_q),
      .y_re_i         (field_i),
      .y_im_i         (field_q),
      .emu_valid_i    (emu_v_valid),
      .emu_state_sat_i(emu_state_sat),
      .emu_out_sat_i  (emu_out_sat),
      .mon_valid_o    (mon_valid_o),
      .mon_u_re_o     (mon_u_i_o),
      .mon_u_im_o     (mon_u_q_o),
      .mon_v_re_o     (mon_v_i_o),
      .mon_v_im_o     (mon_v_q_o),
      .mon_index_o    (mon_index_o),
      .mon_phase_o    (mon_phase_o),
      .mon_first_o    (mon_first_o),
      .mon_last_o     (mon_last_o),
      .peak_drive_sq_o(peak_drive_sq),
      .peak_field_sq_o(peak_field_sq),
      .emu_sat_count_o(emu_sat_count),
      .emu_state_sat_o(pulse_state_sat),
      .emu_out_sat_o  (pulse_out_sat),
      .idle_o         (mon_idle)
  );

  // ---------------------------------------------------------------------------
  // AXI4 master and its clients
  // ---------------------------------------------------------------------------
  logic              desc_req_valid;
  logic              desc_req_ready;
  logic [AXI_AW-1:0] desc_req_addr;
  logic [       7:0] desc_req_len;
  logic              desc_beat_valid;
  logic [      63:0] desc_beat_data;
  logic              desc_beat_last;
  logic              desc_beat_err;

  logic              pf_req_valid;
  logic              pf_req_ready;
  logic [AXI_AW-1:0] pf_req_addr;
  logic [       7:0] pf_req_len;
  logic [       1:0] pf_req_tag;
  logic              pf_beat_valid;
  logic [      63:0] pf_beat_data;
  logic              pf_beat_last;
  logic              pf_beat_err;
  logic [       1:0] pf_beat_tag;

  logic              wr_req_valid;
  logic              wr_req_ready;
  logic [AXI_AW-1:0] wr_req_addr;
  logic [       7:0] wr_req_len;
  logic              wr_data_valid;
  logic              wr_data_ready;
  logic [      63:0] wr_data;
  logic              wr_data_last;
  logic              wr_resp_valid;
  logic              wr_resp_err;

  kudu_axi_master #(
      .AXI_AW   (AXI_AW),
      .AXI_DW   (AXI_DW),
      .AXI_IW   (AXI_IW),
      .BURST_LEN(BURST_LEN),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_cache_i       (cfg_sampled.rd_cache),
      .rd_prot_i        (cfg_sampled.rd_prot),
      .wr_cache_i       (cfg_sampled.wr_cache),
      .wr_prot_i        (cfg_sampled.wr_prot),
      .desc_req_valid_i (desc_req_valid),
      .desc_req_ready_o (desc_req_ready),
      .desc_req_addr_i  (desc_req_addr),
      .desc_req_len_i   (desc_req_len),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_data_o (desc_beat_data),
      .desc_beat_last_o (desc_beat_last),
      .desc_beat_err_o  (desc_beat_err),
      .pf_req_valid_i   (pf_req_valid),
      .pf_req_ready_o   (pf_req_ready),
      .pf_req_addr_i    (pf_req_addr),
      .pf_req_len_i     (pf_req_len),
      .pf_req_tag_i     (pf_req_tag),
      .pf_beat_valid_o  (pf_beat_valid),
      .pf_beat_data_o   (pf_beat_data),
      .pf_beat_last_o   (pf_beat_last),
      .pf_beat_err_o    (pf_beat_err),
      .pf_beat_tag_o    (pf_beat_tag),
      .wr_req_valid_i   (wr_req_valid),
      .wr_req_ready_o   (wr_req_ready),
      .wr_req_addr_i    (wr_req_addr),
      .wr_req_len_i     (wr_req_len),
      .wr_data_valid_i  (wr_data_valid),
      .wr_data_ready_o  (wr_data_ready),
      .wr_data_i        (wr_data),
      .wr_data_last_i   (wr_data_last),
      .wr_resp_valid_o  (wr_resp_valid),
      .wr_resp_err_o    (wr_resp_err),
      .rd_idle_o        (rd_idle),
      .wr_idle_o        (wr_idle),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i)
  );

  kudu_desc_fetch #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_desc_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (fetch_start),
      .addr_i         (cfg_sampled.desc_addr),
      .abort_i        (fetch_abort),
      .rd_req_valid_o (desc_req_valid),
      .rd_req_ready_i (desc_req_ready),
      .rd_req_addr_o  (desc_req_addr),
      .rd_req_len_o   (desc_req_len),
      .rd_beat_valid_i(desc_beat_valid),
      .rd_beat_data_i (desc_beat_data),
      .rd_beat_last_i (desc_beat_last),
      .rd_beat_err_i  (desc_beat_err),
      .done_o         (fetch_done),
      .result_o       (fetch_result),
      .load_active_i  (load_active),
      .shadow_o       (shadow),
      .active_o       (active)
  );

  kudu_prefetch #(
      .AXI_AW   (AXI_AW),
      .DATA_W   (DATA_W),
      .BURST_LEN(BURST_LEN)
  ) u_prefetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (pf_start),
      .sp_base_i      (shadow.sp_base),
      .gain_base_i    (shadow.gain_base),
      .ff_base_i      (shadow.ff_base),
      .n_entries_i    (shadow.fill_len + shadow.flat_len),
      .fb_en_i        (shadow.fb_en),
      .ff_en_i        (shadow.ff_en),
      .abort_i        (pf_abort),
      .rd_req_valid_o (pf_req_valid),
      .rd_req_ready_i (pf_req_ready),
      .rd_req_addr_o  (pf_req_addr),
      .rd_req_len_o   (pf_req_len),
      .rd_req_tag_o   (pf_req_tag),
      .rd_beat_valid_i(pf_beat_valid),
      .rd_beat_data_i (pf_beat_data),
      .rd_beat_last_i (pf_beat_last),
      .rd_beat_err_i  (pf_beat_err),
      .rd_beat_tag_i  (pf_beat_tag),
      .pop_i          (pop),
      .entry_valid_o  (pf_entry_valid),
      .primed_o       (pf_primed),
      .rd_err_o       (pf_rd_err),
      .sp_re_o        (tab_sp_re),
      .sp_im_o        (tab_sp_im),
      .gain_re_o      (tab_gain_re),
      .gain_im_o      (tab_gain_im),
      .ff_re_o        (tab_ff_re),
      .ff_im_o        (tab_ff_im)
  );

  kudu_capture #(
      .AXI_AW   (AXI_AW),
      .DATA_W   (DATA_W),
      .BURST_LEN(BURST_LEN)
  ) u_capture (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (cap_start),
      .ucap_base_i    (shadow.ucap_base),
      .vcap_base_i    (shadow.vcap_base),
      .n_samples_i    (shadow.fill_len + shadow.flat_len + shadow.decay_len),
      .cap_en_i       (shadow.cap_en),
      .abort_i        (cap_abort),
      .push_i         (dac_update && upd_role.capture),
      .u_re_i         (dac_i),
      .u_im_i         (dac_q),
      .v_re_i         (field_i),
      .v_im_i         (field_q),
      .overflow_o     (cap_overflow),
      .wr_req_valid_o (wr_req_valid),
      .wr_req_ready_i (wr_req_ready),
      .wr_req_addr_o  (wr_req_addr),
      .wr_req_len_o   (wr_req_len),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_data_last_o (wr_data_last),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_err_i  (wr_resp_err),
      .stat_req_i     (stat_req),
      .stat_addr_i    (stat_addr),
      .stat_rec_i     (stat_rec),
      .stat_done_o    (stat_done),
      .stat_err_o     (stat_err),
      .wr_err_o       (cap_wr_err),
      .idle_o         (cap_idle)
  );

  // ---------------------------------------------------------------------------
  // Pulse sequencer
  // ---------------------------------------------------------------------------
  kudu_sequencer #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_sequencer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .trig_i          (trig_sync),
      .interlock_i     (interlock_sync),
      .tick_i          (tick),
      .pre_tick_i      (pre_tick),
      .upd_load_i      (upd_load),
      .dac_update_i    (dac_update),
      .sat_i           (sample_sat),
      .cfg_o           (cfg_sampled),
      .fetch_start_o   (fetch_start),
      .fetch_abort_o   (fetch_abort),
      .fetch_done_i    (fetch_done),
      .fetch_result_i  (fetch_result),
      .shadow_i        (shadow),
      .load_active_o   (load_active),
      .pf_start_o      (pf_start),
      .pf_abort_o      (pf_abort),
      .pf_primed_i     (pf_primed),
      .pf_entry_valid_i(pf_entry_valid),
      .pop_o           (pop),
      .cap_start_o     (cap_start),
      .cap_abort_o     (cap_abort),
      .cap_overflow_i  (cap_overflow),
      .cap_wr_err_i    (cap_wr_err),
      .cap_idle_i      (cap_idle),
      .rd_err_i        (pf_rd_err),
      .rd_idle_i       (rd_idle),
      .wr_idle_i       (wr_idle),
      .stat_req_o      (stat_req),
      .stat_addr_o     (stat_addr),
      .stat_rec_o      (stat_rec),
      .stat_done_i     (stat_done),
      .stat_err_i      (stat_err),
      .peak_drive_sq_i (peak_drive_sq),
      .peak_field_sq_i (peak_field_sq),
      .emu_sat_count_i (emu_sat_count),
      .emu_state_sat_i (pulse_state_sat),
      .emu_out_sat_i   (pulse_out_sat),
      .mon_idle_i      (mon_idle),
      .adc_delay_o     (adc_delay),
      .role_o          (role),
      .force_zero_o    (force_zero),
      .phase_o         (phase_o),
      .busy_o          (busy),
      .irq_o           (irq_o),
      .status_o        (status_o),
      .irq_ack_i       (irq_ack_i)
  );

  assign busy_o = busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Edges since the reset released, up to three: no $past, $stable, |=> or
  // ##N below reaches the cycle before a reset, however short (the reset
  // clears the active set, the delay and the DAC, which the checks across it
  // could not explain).
  logic [1:0] reset_age_q;
  logic       past_valid;
  logic       past_valid2;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != 2'd3) begin
      reset_age_q <= reset_age_q + 2'd1;
    end
  end
  assign past_valid  = (reset_age_q != 2'd0);
  assign past_valid2 = (reset_age_q >= 2'd2);

  // The drive is exactly zero whenever the sequencer forces it off.
  a_drive_zero_when_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    force_zero |=> ##1 (!past_valid2 || !force_zero || (dac_i_o == '0 && dac_q_o == '0)));
  // The interlock forces the drive off in every phase: the synchronized level
  // raises force_zero two cycles later and the DAC is zero in the third.
  a_interlock_zero_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    interlock_sync |-> ##3 ((reset_age_q != 2'd3) || (dac_i_o == '0 && dac_q_o == '0)));

  // Drive only from a fill or flattop sample of an accepted, unaborted pulse:
  // a non-zero DAC value belongs to an update whose role drives, and that role
  // was taken in the DAC-load cycle of a fill or flattop sample.
  a_drive_only_with_role :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dac_i_o != '0 || dac_q_o != '0) |-> past_valid && upd_role.drive_en && !$past(
      force_zero
  ));
  a_drive_role_in_fill_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upd_load && role.drive_en |-> role.active && (phase_o inside {PhFill, PhFlattop}));

  // The active set changes only in the cycle after the load strobe.
  a_active_only_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && !$stable(
      active
  ) |-> $past(
      load_active
  ));

  // The monitor shows a sample exactly for each update with an active role.
  a_mon_valid_with_active_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_o |-> past_valid && $past(
      dac_update && upd_role.active
  ));
  a_mon_valid_for_each_active_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dac_update && upd_role.active |=> !past_valid || mon_valid_o);

  // Capture delay and strobe to DAC: the capture comes adc_delay cycles after
  // the tick and the DAC update 18 + adc_delay, every sample.
  localparam int unsigned LCtrlBase = 18;
  localparam int unsigned SinceW = 6;
  localparam logic [SinceW-1:0] SinceMax = '1;
  logic [SinceW-1:0] since_tick_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= SinceMax;
    end else if (tick) begin
      since_tick_q <= SinceW'(1);
    end else if (since_tick_q != SinceMax) begin
      since_tick_q <= since_tick_q + SinceW'(1);
    end
  end
  a_capture_at_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture |-> (tick ? SinceW'(0) : since_tick_q) == SinceW'(adc_delay));
  a_strobe_to_dac :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dac_update |-> since_tick_q == SinceW'(LCtrlBase) + SinceW'(adc_delay));
  // The delay moves only at the active-set load, never with a capture in flight.
  a_delay_stable_in_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid && !$stable(
      adc_delay
  ) |-> $past(
      load_active && pre_tick
  ));

  // The emulator never gets a new update while one runs.
  a_emu_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_update |-> !emu_busy);

  // Between pulses and in decay the emulator's drive is zero.
  a_emu_drive_zero_outside_drive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dac_update && !upd_role.drive_en) |-> (emu_drive_re == '0 && emu_drive_im == '0));

  // An update strobe lands between ticks, never on one.
  a_update_not_on_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_update |-> !tick);
`endif

endmodule
