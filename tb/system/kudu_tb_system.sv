// System bench top: kudu_vsum in front of kudu_llrf's ADC pin, kudu_predistort behind its
// DAC pins, kudu_lsq, kudu_detune_est and kudu_interlock on its monitor port. The interlock's
// trip drives interlock_i; every companion's boundary strobe is the rising edge of busy_o.
// Struct ports are flat vectors; the cavity and the klystron sit in the C++ harness.
`include "kudu_tb_llrf_ports.svh"
module kudu_tb_system #(
    parameter int unsigned SAMPLE_DIV = 128,
    parameter int unsigned POLY_ORDER = 2,
    parameter int unsigned PD_DEPTH   = 256
) (
    `KUDU_TB_LLRF_PORTS,
    output logic                                                interlock_o,
    output logic signed [                                 17:0] adc_data_o,
    output logic                                                boundary_o,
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

  logic                                   trip;
  logic signed                [DataW-1:0] vsum_if;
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

  `KUDU_TB_LLRF_BOUNDARY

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
      .strobe_i   (adc_strobe_o),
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
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (trip),
      .adc_data_i   (vsum_if),
      .ext_drive_i_i('0),
      .ext_drive_q_i('0)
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
      .in_valid_i    (dac_update_o),
      .in_i_i        (dac_i_o),
      .in_q_i        (dac_q_o),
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
      .busy_i     (busy_o),
      .mon_valid_i(mon_valid_o),
      .mon_u_i_i  (mon_u_i_o),
      .mon_u_q_i  (mon_u_q_o),
      .mon_v_i_i  (mon_v_i_o),
      .mon_v_q_i  (mon_v_q_o),
      .mon_index_i(mon_index_o),
      .mon_phase_i(mon_phase_o),
      .mon_first_i(mon_first_o),
      .mon_last_i (mon_last_o),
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
      .mon_valid_i (mon_valid_o),
      .mon_v_i_i   (mon_v_i_o),
      .mon_v_q_i   (mon_v_q_o),
      .mon_index_i (mon_index_o),
      .mon_phase_i (mon_phase_o),
      .mon_first_i (mon_first_o),
      .mon_last_i  (mon_last_o),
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
      .mon_valid_i (mon_valid_o),
      .mon_u_i_i   (mon_u_i_o),
      .mon_u_q_i   (mon_u_q_o),
      .mon_v_i_i   (mon_v_i_o),
      .mon_v_q_i   (mon_v_q_o),
      .mon_index_i (mon_index_o),
      .mon_phase_i (mon_phase_o),
      .mon_first_i (mon_first_o),
      .clear_i     (il_clear_i),
      .trip_o      (trip),
      .trip_cause_o(il_cause),
      .trip_index_o(il_trip_index_o),
      .trip_count_o(il_trip_count_o),
      .gone_o      (il_gone_o),
      .cfg_active_o(il_cfg_active)
  );

  assign interlock_o = trip;
  assign adc_data_o = vsum_if;
  assign boundary_o = boundary;
  assign vsum_active_o = vsum_active;
  assign lsq_record_o = lsq_record;
  assign lsq_active_o = lsq_active;
  assign de_result_o = de_result;
  assign de_cfg_active_o = de_cfg_active;
  assign il_trip_o = trip;
  assign il_trip_cause_o = il_cause;
  assign il_cfg_active_o = il_cfg_active;

endmodule
