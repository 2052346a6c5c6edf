// System bench top: kudu_vsum in front of kudu_llrf's ADC pin, kudu_predistort behind its
// DAC pins, kudu_lsq, kudu_detune_est and kudu_interlock on its monitor port. The interlock's
// trip drives interlock_i; every companion's boundary strobe is the rising edge of busy_o.
// Struct ports are flat vectors; the cavity and the klystron sit in the C++ harness.
module kudu_tb_system #(
    parameter int unsigned SAMPLE_DIV = 128,
    parameter int unsigned POLY_ORDER = 2,
    parameter int unsigned PD_DEPTH   = 256
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // kudu_llrf cfg_i, field by field
    input  logic                                                cfg_enable_i,
    input  logic                                                cfg_irq_en_i,
    input  logic        [                                 31:0] cfg_desc_addr_i,
    input  logic        [                                 15:0] cfg_start_delay_i,
    input  logic        [                                  3:0] cfg_rd_cache_i,
    input  logic        [                                  2:0] cfg_rd_prot_i,
    input  logic        [                                  3:0] cfg_wr_cache_i,
    input  logic        [                                  2:0] cfg_wr_prot_i,
    input  logic        [                                  3:0] cfg_adc_delay_i,
    input  logic                                                trig_i,
    output logic                                                interlock_o,
    output logic                                                adc_strobe_o,
    output logic signed [                                 17:0] adc_data_o,
    output logic                                                dac_update_o,
    output logic signed [                                 17:0] dac_i_o,
    output logic signed [                                 17:0] dac_q_o,
    // AXI write address
    output logic        [           kudu_pkg::AxiIwDefault-1:0] aw_id_o,
    output logic        [           kudu_pkg::AxiAwDefault-1:0] aw_addr_o,
    output logic        [                                  7:0] aw_len_o,
    output logic        [                                  2:0] aw_size_o,
    output logic        [                                  1:0] aw_burst_o,
    output logic                                                aw_lock_o,
    output logic        [                                  3:0] aw_cache_o,
    output logic        [                                  2:0] aw_prot_o,
    output logic        [                                  3:0] aw_qos_o,
    output logic                                                aw_valid_o,
    input  logic                                                aw_ready_i,
    // AXI write data
    output logic        [           kudu_pkg::AxiDwDefault-1:0] w_data_o,
    output logic        [         kudu_pkg::AxiDwDefault/8-1:0] w_strb_o,
    output logic                                                w_last_o,
    output logic                                                w_valid_o,
    input  logic                                                w_ready_i,
    // AXI write response
    input  logic        [           kudu_pkg::AxiIwDefault-1:0] b_id_i,
    input  logic        [                                  1:0] b_resp_i,
    input  logic                                                b_valid_i,
    output logic                                                b_ready_o,
    // AXI read address
    output logic        [           kudu_pkg::AxiIwDefault-1:0] ar_id_o,
    output logic        [           kudu_pkg::AxiAwDefault-1:0] ar_addr_o,
    output logic        [                                  7:0] ar_len_o,
    output logic        [                                  2:0] ar_size_o,
    output logic        [                                  1:0] ar_burst_o,
    output logic                                                ar_lock_o,
    output logic        [                                  3:0] ar_cache_o,
    output logic        [                                  2:0] ar_prot_o,
    output logic        [                                  3:0] ar_qos_o,
    output logic                                                ar_valid_o,
    input  logic                                                ar_ready_i,
    // AXI read data
    input  logic        [           kudu_pkg::AxiIwDefault-1:0] r_id_i,
    input  logic        [           kudu_pkg::AxiDwDefault-1:0] r_data_i,
    input  logic        [                                  1:0] r_resp_i,
    input  logic                                                r_last_i,
    input  logic                                                r_valid_i,
    output logic                                                r_ready_o,
    output logic                                                irq_o,
    input  logic                                                irq_ack_i,
    output logic                                                busy_o,
    output logic        [                                  3:0] phase_o,
    output logic                                                boundary_o,
    // kudu_llrf status_o, field by field
    output logic        [                                 31:0] status_tag_o,
    output logic        [                                 31:0] status_pulse_count_o,
    output logic        [                                 31:0] status_flags_o,
    output logic        [                                 15:0] status_abort_index_o,
    output logic        [                                 15:0] status_sat_count_o,
    output logic        [                                 15:0] status_ignored_trigs_o,
    output logic        [                                 15:0] status_emu_sat_count_o,
    output logic        [                                 31:0] status_reserved_o,
    output logic        [                                 31:0] status_peak_drive_sq_o,
    output logic        [                                 31:0] status_peak_field_sq_o,
    output logic                                                status_written_o,
    output logic                                                status_wr_err_o,
    // kudu_llrf monitor port
    output logic                                                mon_valid_o,
    output logic signed [                                 17:0] mon_u_i_o,
    output logic signed [                                 17:0] mon_u_q_o,
    output logic signed [                                 17:0] mon_v_i_o,
    output logic signed [                                 17:0] mon_v_q_o,
    output logic        [                                 15:0] mon_index_o,
    output logic        [                                  1:0] mon_phase_o,
    output logic                                                mon_first_o,
    output logic                                                mon_last_o,
    // kudu_vsum
    input  logic        [ $bits(kudu_vsum_pkg::vsum_cfg_t)-1:0] vsum_cfg_i,
    input  logic        [          kudu_vsum_pkg::NumCh*18-1:0] ch_data_i,
    input  logic                                                vsum_sat_clear_i,
    output logic                                                vsum_if_valid_o,
    output logic                                                vsum_mon_valid_o,
    output logic        [                                  1:0] vsum_mon_phase_o,
    output logic signed [                                 17:0] vsum_sum_i_o,
    output logic signed [                                 17:0] vsum_sum_q_o,
    output logic        [          kudu_vsum_pkg::NumCh*18-1:0] vsum_ch_i_o,
    output logic        [          kudu_vsum_pkg::NumCh*18-1:0] vsum_ch_q_o,
    output logic                                                vsum_mon_sat_o,
    output logic                                                vsum_sat_o,
    output logic        [                                 15:0] vsum_sat_count_o,
    output logic        [ $bits(kudu_vsum_pkg::vsum_cfg_t)-1:0] vsum_active_o,
    // kudu_predistort
    input  logic                                                pd_bypass_i,
    input  logic                                                pd_wr_valid_i,
    input  logic        [                 $clog2(PD_DEPTH)-1:0] pd_wr_addr_i,
    input  logic        [                                 35:0] pd_wr_data_i,
    input  logic                                                pd_commit_i,
    output logic                                                pd_out_valid_o,
    output logic signed [                                 17:0] pd_out_i_o,
    output logic signed [                                 17:0] pd_out_q_o,
    output logic                                                pd_sat_o,
    output logic                                                pd_sat_sticky_o,
    output logic        [                                 15:0] pd_sat_count_o,
    output logic                                                pd_active_bank_o,
    output logic                                                pd_swap_pending_o,
    output logic                                                pd_table_valid_o,
    // kudu_lsq
    input  logic        [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_cfg_i,
    output logic                                                lsq_done_o,
    output logic        [$bits(kudu_lsq_pkg::lsq_record_t)-1:0] lsq_record_o,
    output logic        [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_active_o,
    // kudu_detune_est
    input  logic        [$bits(kudu_detune_est_pkg::cfg_t)-1:0] de_cfg_i,
    output logic                                                est_valid_o,
    output logic        [                                 15:0] est_index_o,
    output logic        [                                  1:0] est_phase_o,
    output logic        [                                 15:0] est_j_o,
    output logic signed [                                 31:0] est_dw_o,
    output logic        [                                 30:0] est_ln_o,
    output logic        [                                 35:0] est_mag_sq_o,
    output logic                                                est_masked_o,
    output logic                                                est_sat_o,
    output logic                                                est_fit_o,
    output logic                                                de_done_o,
    output logic        [$bits(kudu_detune_est_pkg::res_t)-1:0] de_result_o,
    output logic        [                                 15:0] de_drop_count_o,
    output logic        [                                 15:0] de_lost_count_o,
    output logic        [$bits(kudu_detune_est_pkg::cfg_t)-1:0] de_cfg_active_o,
    // kudu_interlock
    input  logic        [ $bits(kudu_interlock_pkg::cfg_t)-1:0] il_cfg_i,
    input  logic                                                il_clear_i,
    output logic                                                il_trip_o,
    output logic        [                                  2:0] il_trip_cause_o,
    output logic        [                                 15:0] il_trip_index_o,
    output logic        [                                 15:0] il_trip_count_o,
    output logic                                                il_gone_o,
    output logic        [ $bits(kudu_interlock_pkg::cfg_t)-1:0] il_cfg_active_o
);

  localparam int unsigned DataW = 18;

  logic                                   busy;
  logic                                   busy_q;
  logic                                   boundary;
  logic                                   strobe;
  logic                                   trip;
  logic signed                [DataW-1:0] vsum_if;
  logic                                   dac_update;
  logic signed                [DataW-1:0] dac_i;
  logic signed                [DataW-1:0] dac_q;
  logic                                   mon_valid;
  logic signed                [DataW-1:0] mon_u_i;
  logic signed                [DataW-1:0] mon_u_q;
  logic signed                [DataW-1:0] mon_v_i;
  logic signed                [DataW-1:0] mon_v_q;
  logic                       [     15:0] mon_index;
  logic                       [      1:0] mon_phase;
  logic                                   mon_first;
  logic                                   mon_last;
  kudu_vsum_pkg::vsum_cfg_t               vsum_cfg;
  kudu_vsum_pkg::vsum_cfg_t               vsum_active;
  kudu_predistort_pkg::cfg_t              pd_cfg;
  kudu_lsq_pkg::lsq_cfg_t                 lsq_cfg;
  kudu_lsq_pkg::lsq_cfg_t                 lsq_active;
  kudu_lsq_pkg::lsq_record_t              lsq_record;
  kudu_detune_est_pkg::cfg_t              de_cfg;
  kudu_detune_est_pkg::cfg_t              de_cfg_active;
  kudu_detune_est_pkg::res_t              de_result;
  kudu_interlock_pkg::cfg_t               il_cfg;
  kudu_interlock_pkg::cfg_t               il_cfg_active;
  kudu_interlock_pkg::cause_e             il_cause;

  // The boundary is busy_o's rising edge: an accepted trigger, after every
  // sample of the previous pulse and before the first one of the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
    end
  end
  assign boundary = busy && !busy_q;

  assign vsum_cfg = vsum_cfg_i;
  assign pd_cfg.bypass = pd_bypass_i;
  assign lsq_cfg = lsq_cfg_i;
  assign de_cfg = kudu_detune_est_pkg::cfg_t'(de_cfg_i);
  assign il_cfg = kudu_interlock_pkg::cfg_t'(il_cfg_i);

  kudu_vsum #(
      .DATA_W(DataW)
  ) u_vsum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (vsum_cfg),
      .boundary_i (boundary),
      .strobe_i   (strobe),
      .ch_data_i  (ch_data_i),
      .sat_clear_i(vsum_sat_clear_i),
      .if_o       (vsum_if),
      .if_valid_o (vsum_if_valid_o),
      .mon_valid_o(vsum_mon_valid_o),
      .mon_phase_o(vsum_mon_phase_o),
      .mon_sum_i_o(vsum_sum_i_o),
      .mon_sum_q_o(vsum_sum_q_o),
      .mon_ch_i_o (vsum_ch_i_o),
      .mon_ch_q_o (vsum_ch_q_o),
      .mon_sat_o  (vsum_mon_sat_o),
      .sat_o      (vsum_sat_o),
      .sat_count_o(vsum_sat_count_o),
      .active_o   (vsum_active)
  );

  // kudu_llrf closes the loop on the vector sum (det_emu = 0); its own
  // emulator runs beside it on the DAC value, so the ext_drive pins stay zero.
  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_enable_i          (cfg_enable_i),
      .cfg_irq_en_i          (cfg_irq_en_i),
      .cfg_desc_addr_i       (cfg_desc_addr_i),
      .cfg_start_delay_i     (cfg_start_delay_i),
      .cfg_rd_cache_i        (cfg_rd_cache_i),
      .cfg_rd_prot_i         (cfg_rd_prot_i),
      .cfg_wr_cache_i        (cfg_wr_cache_i),
      .cfg_wr_prot_i         (cfg_wr_prot_i),
      .cfg_adc_delay_i       (cfg_adc_delay_i),
      .trig_i                (trig_i),
      .interlock_i           (trip),
      .adc_strobe_o          (strobe),
      .adc_data_i            (vsum_if),
      .dac_update_o          (dac_update),
      .dac_i_o               (dac_i),
      .dac_q_o               (dac_q),
      .ext_drive_i_i         ('0),
      .ext_drive_q_i         ('0),
      .emu_if_o              (),
      .emu_v_valid_o         (),
      .emu_v_i_o             (),
      .emu_v_q_o             (),
      .aw_id_o               (aw_id_o),
      .aw_addr_o             (aw_addr_o),
      .aw_len_o              (aw_len_o),
      .aw_size_o             (aw_size_o),
      .aw_burst_o            (aw_burst_o),
      .aw_lock_o             (aw_lock_o),
      .aw_cache_o            (aw_cache_o),
      .aw_prot_o             (aw_prot_o),
      .aw_qos_o              (aw_qos_o),
      .aw_valid_o            (aw_valid_o),
      .aw_ready_i            (aw_ready_i),
      .w_data_o              (w_data_o),
      .w_strb_o              (w_strb_o),
      .w_last_o              (w_last_o),
      .w_valid_o             (w_valid_o),
      .w_ready_i             (w_ready_i),
      .b_id_i                (b_id_i),
      .b_resp_i              (b_resp_i),
      .b_valid_i             (b_valid_i),
      .b_ready_o             (b_ready_o),
      .ar_id_o               (ar_id_o),
      .ar_addr_o             (ar_addr_o),
      .ar_len_o              (ar_len_o),
      .ar_size_o             (ar_size_o),
      .ar_burst_o            (ar_burst_o),
      .ar_lock_o             (ar_lock_o),
      .ar_cache_o            (ar_cache_o),
      .ar_prot_o             (ar_prot_o),
      .ar_qos_o              (ar_qos_o),
      .ar_valid_o            (ar_valid_o),
      .ar_ready_i            (ar_ready_i),
      .r_id_i                (r_id_i),
      .r_data_i              (r_data_i),
      .r_resp_i              (r_resp_i),
      .r_last_i              (r_last_i),
      .r_valid_i             (r_valid_i),
      .r_ready_o             (r_ready_o),
      .irq_o                 (irq_o),
      .irq_ack_i             (irq_ack_i),
      .busy_o                (busy),
      .phase_o               (phase_o),
      .status_tag_o          (status_tag_o),
      .status_pulse_count_o  (status_pulse_count_o),
      .status_flags_o        (status_flags_o),
      .status_abort_index_o  (status_abort_index_o),
      .status_sat_count_o    (status_sat_count_o),
      .status_ignored_trigs_o(status_ignored_trigs_o),
      .status_emu_sat_count_o(status_emu_sat_count_o),
      .status_reserved_o     (status_reserved_o),
      .status_peak_drive_sq_o(status_peak_drive_sq_o),
      .status_peak_field_sq_o(status_peak_field_sq_o),
      .status_written_o      (status_written_o),
      .status_wr_err_o       (status_wr_err_o),
      .mon_valid_o           (mon_valid),
      .mon_u_i_o             (mon_u_i),
      .mon_u_q_o             (mon_u_q),
      .mon_v_i_o             (mon_v_i),
      .mon_v_q_o             (mon_v_q),
      .mon_index_o           (mon_index),
      .mon_phase_o           (mon_phase),
      .mon_first_o           (mon_first),
      .mon_last_o            (mon_last),
      .param_sample_div_o    (),
      .param_max_samples_o   (),
      .param_burst_len_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  kudu_predistort #(
      .DATA_W(DataW),
      .DEPTH (PD_DEPTH)
  ) u_predistort (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (pd_cfg),
      .boundary_i    (boundary),
      .tab_wr_valid_i(pd_wr_valid_i),
      .tab_wr_addr_i (pd_wr_addr_i),
      .tab_wr_data_i (pd_wr_data_i),
      .tab_commit_i  (pd_commit_i),
      .in_valid_i    (dac_update),
      .in_i_i        (dac_i),
      .in_q_i        (dac_q),
      .out_valid_o   (pd_out_valid_o),
      .out_i_o       (pd_out_i_o),
      .out_q_o       (pd_out_q_o),
      .sat_o         (pd_sat_o),
      .sat_sticky_o  (pd_sat_sticky_o),
      .sat_count_o   (pd_sat_count_o),
      .active_bank_o (pd_active_bank_o),
      .swap_pending_o(pd_swap_pending_o),
      .table_valid_o (pd_table_valid_o)
  );

  kudu_lsq #(
      .POLY_ORDER(POLY_ORDER)
  ) u_lsq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (lsq_cfg),
      .boundary_i (boundary),
      .busy_i     (busy),
      .mon_valid_i(mon_valid),
      .mon_u_i_i  (mon_u_i),
      .mon_u_q_i  (mon_u_q),
      .mon_v_i_i  (mon_v_i),
      .mon_v_q_i  (mon_v_q),
      .mon_index_i(mon_index),
      .mon_phase_i(mon_phase),
      .mon_first_i(mon_first),
      .mon_last_i (mon_last),
      .done_o     (lsq_done_o),
      .record_o   (lsq_record),
      .active_o   (lsq_active)
  );

  kudu_detune_est #(
      .DATA_W     (DataW),
      .MAX_SAMPLES(4096)
  ) u_detune_est (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (de_cfg),
      .boundary_i  (boundary),
      .mon_valid_i (mon_valid),
      .mon_v_i_i   (mon_v_i),
      .mon_v_q_i   (mon_v_q),
      .mon_index_i (mon_index),
      .mon_phase_i (mon_phase),
      .mon_first_i (mon_first),
      .mon_last_i  (mon_last),
      .est_valid_o (est_valid_o),
      .est_index_o (est_index_o),
      .est_phase_o (est_phase_o),
      .est_j_o     (est_j_o),
      .est_dw_o    (est_dw_o),
      .est_ln_o    (est_ln_o),
      .est_mag_sq_o(est_mag_sq_o),
      .est_masked_o(est_masked_o),
      .est_sat_o   (est_sat_o),
      .est_fit_o   (est_fit_o),
      .done_o      (de_done_o),
      .result_o    (de_result),
      .drop_count_o(de_drop_count_o),
      .lost_count_o(de_lost_count_o),
      .cfg_active_o(de_cfg_active)
  );

  kudu_interlock #(
      .DATA_W(DataW)
  ) u_interlock (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (il_cfg),
      .boundary_i  (boundary),
      .mon_valid_i (mon_valid),
      .mon_u_i_i   (mon_u_i),
      .mon_u_q_i   (mon_u_q),
      .mon_v_i_i   (mon_v_i),
      .mon_v_q_i   (mon_v_q),
      .mon_index_i (mon_index),
      .mon_phase_i (mon_phase),
      .mon_first_i (mon_first),
      .clear_i     (il_clear_i),
      .trip_o      (trip),
      .trip_cause_o(il_cause),
      .trip_index_o(il_trip_index_o),
      .trip_count_o(il_trip_count_o),
      .gone_o      (il_gone_o),
      .cfg_active_o(il_cfg_active)
  );

  assign interlock_o = trip;
  assign adc_strobe_o = strobe;
  assign adc_data_o = vsum_if;
  assign dac_update_o = dac_update;
  assign dac_i_o = dac_i;
  assign dac_q_o = dac_q;
  assign busy_o = busy;
  assign boundary_o = boundary;
  assign mon_valid_o = mon_valid;
  assign mon_u_i_o = mon_u_i;
  assign mon_u_q_o = mon_u_q;
  assign mon_v_i_o = mon_v_i;
  assign mon_v_q_o = mon_v_q;
  assign mon_index_o = mon_index;
  assign mon_phase_o = mon_phase;
  assign mon_first_o = mon_first;
  assign mon_last_o = mon_last;
  assign vsum_active_o = vsum_active;
  assign lsq_record_o = lsq_record;
  assign lsq_active_o = lsq_active;
  assign de_result_o = de_result;
  assign de_cfg_active_o = de_cfg_active;
  assign il_trip_o = trip;
  assign il_trip_cause_o = il_cause;
  assign il_cfg_active_o = il_cfg_active;

endmodule
