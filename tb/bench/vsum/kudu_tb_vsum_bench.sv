// Bench wrapper of kudu_vsum in front of kudu_llrf: the vector sum drives
// kudu_llrf's ADC pin, its strobe is kudu_llrf's adc_strobe_o, and its
// boundary strobe is the rising edge of busy_o. Struct ports are flat vectors.
`include "kudu_tb_llrf_ports.svh"
module kudu_tb_vsum_bench #(
    parameter int unsigned SAMPLE_DIV = 128
) (
    `KUDU_TB_LLRF_PORTS,
    input  logic                                               interlock_i,
    // kudu_vsum
    input  logic        [$bits(kudu_vsum_pkg::vsum_cfg_t)-1:0] vsum_cfg_i,
    input  logic        [         kudu_vsum_pkg::NumCh*18-1:0] ch_data_i,
    input  logic                                               sat_clear_i,
    output logic                                               boundary_o,
    output logic signed [                                17:0] vsum_if_o,
    output logic                                               vsum_if_valid_o,
    output logic                                               vsum_mon_valid_o,
    output logic        [                                 1:0] vsum_mon_phase_o,
    output logic signed [                                17:0] vsum_sum_i_o,
    output logic signed [                                17:0] vsum_sum_q_o,
    output logic        [         kudu_vsum_pkg::NumCh*18-1:0] vsum_ch_i_o,
    output logic        [         kudu_vsum_pkg::NumCh*18-1:0] vsum_ch_q_o,
    output logic                                               vsum_mon_sat_o,
    output logic                                               vsum_sat_o,
    output logic        [                                15:0] vsum_sat_count_o,
    output logic        [$bits(kudu_vsum_pkg::vsum_cfg_t)-1:0] vsum_active_o
);

  localparam int unsigned DataW = 18;

  kudu_vsum_pkg::vsum_cfg_t vsum_cfg;
  kudu_vsum_pkg::vsum_cfg_t vsum_active;

  `KUDU_TB_LLRF_BOUNDARY

  assign vsum_cfg = vsum_cfg_i;

  kudu_vsum #(
      .DATA_W(DataW)
  ) u_vsum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (vsum_cfg),
      .boundary_i (boundary),
      .strobe_i   (adc_strobe_o),
      .ch_data_i  (ch_data_i),
      .sat_clear_i(sat_clear_i),
      .if_o       (vsum_if_o),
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

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (interlock_i),
      .adc_data_i   (vsum_if_o),
      .ext_drive_i_i('0),
      .ext_drive_q_i('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign boundary_o = boundary;
  assign vsum_active_o = vsum_active;

endmodule
