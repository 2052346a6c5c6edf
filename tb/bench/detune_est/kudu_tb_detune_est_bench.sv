// Bench wrapper of kudu_detune_est on kudu_llrf's monitor port: the estimator
// takes every monitor sample, its boundary strobe is the rising edge of busy_o.
// Struct ports are flat vectors.
`include "kudu_tb_llrf_ports.svh"
module kudu_tb_detune_est_bench #(
    parameter int unsigned SAMPLE_DIV = 128
) (
    `KUDU_TB_LLRF_PORTS,
    // kudu_detune_est
    input  logic        [$bits(kudu_detune_est_pkg::cfg_t)-1:0] de_cfg_i,
    output logic                                                boundary_o,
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
    output logic        [$bits(kudu_detune_est_pkg::cfg_t)-1:0] de_cfg_active_o
);

  localparam int unsigned DataW = 18;

  kudu_detune_est_pkg::cfg_t de_cfg;
  kudu_detune_est_pkg::cfg_t de_cfg_active;
  kudu_detune_est_pkg::res_t de_result;

  `KUDU_TB_LLRF_BOUNDARY

  assign de_cfg = kudu_detune_est_pkg::cfg_t'(de_cfg_i);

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

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (1'b0),
      .adc_data_i   ('0),
      .ext_drive_i_i('0),
      .ext_drive_q_i('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign boundary_o = boundary;
  assign de_result_o = de_result;
  assign de_cfg_active_o = de_cfg_active;

endmodule
