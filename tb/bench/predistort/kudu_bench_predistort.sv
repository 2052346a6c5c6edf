// Bench top for kudu_predistort behind kudu_llrf: the DAC pins and dac_update_o
// drive the predistorter, whose output leaves to the C++ klystron model; its
// result returns on ext_drive. busy_o's rising edge is the boundary strobe.
`include "kudu_tb_llrf_ports.svh"
module kudu_bench_predistort #(
    parameter int unsigned DATA_W      = 18,
    parameter int unsigned SAMPLE_DIV  = 128,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned DEPTH       = 256
) (
    `KUDU_TB_LLRF_PORTS,
    input  logic                            interlock_i,
    input  logic signed [       DATA_W-1:0] adc_data_i,
    input  logic signed [       DATA_W-1:0] ext_drive_i_i,
    input  logic signed [       DATA_W-1:0] ext_drive_q_i,
    // kudu_predistort: shadow settings and table write port from the host
    input  logic                            pd_bypass_i,
    input  logic                            pd_wr_valid_i,
    input  logic        [$clog2(DEPTH)-1:0] pd_wr_addr_i,
    input  logic        [     2*DATA_W-1:0] pd_wr_data_i,
    input  logic                            pd_commit_i,
    output logic                            pd_boundary_o,
    output logic                            pd_out_valid_o,
    output logic signed [       DATA_W-1:0] pd_out_i_o,
    output logic signed [       DATA_W-1:0] pd_out_q_o,
    output logic                            pd_sat_o,
    output logic                            pd_sat_sticky_o,
    output logic        [             15:0] pd_sat_count_o,
    output logic                            pd_active_bank_o,
    output logic                            pd_swap_pending_o,
    output logic                            pd_table_valid_o
);

  kudu_predistort_pkg::cfg_t pd_cfg;

  `KUDU_TB_LLRF_BOUNDARY

  assign pd_cfg.bypass = pd_bypass_i;

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .DATA_W     (DATA_W),
      .MAX_SAMPLES(MAX_SAMPLES),
      .SAMPLE_DIV (SAMPLE_DIV)
  ) u_llrf (
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (interlock_i),
      .adc_data_i   (adc_data_i),
      .ext_drive_i_i(ext_drive_i_i),
      .ext_drive_q_i(ext_drive_q_i)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  kudu_predistort #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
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

  assign pd_boundary_o = boundary;

endmodule
