// Bench wrapper of kudu_interlock on kudu_llrf: the interlock watches
// kudu_llrf's monitor port and its trip drives kudu_llrf's interlock_i; its
// boundary strobe is the rising edge of busy_o. Struct ports are flat vectors.
`include "kudu_tb_llrf_ports.svh"
module kudu_tb_interlock_bench #(
    parameter int unsigned SAMPLE_DIV = 128
) (
    `KUDU_TB_LLRF_PORTS,
    // kudu_interlock
    input  logic [$bits(kudu_interlock_pkg::cfg_t)-1:0] il_cfg_i,
    input  logic                                        il_clear_i,
    output logic                                        boundary_o,
    output logic                                        il_trip_o,
    output logic [                                 2:0] il_trip_cause_o,
    output logic [                                15:0] il_trip_index_o,
    output logic [                                15:0] il_trip_count_o,
    output logic                                        il_gone_o,
    output logic [$bits(kudu_interlock_pkg::cfg_t)-1:0] il_cfg_active_o
);

  localparam int unsigned DataW = 18;

  logic                       trip;
  kudu_interlock_pkg::cfg_t   il_cfg;
  kudu_interlock_pkg::cfg_t   il_cfg_active;
  kudu_interlock_pkg::cause_e il_cause;

  `KUDU_TB_LLRF_BOUNDARY

  assign il_cfg = kudu_interlock_pkg::cfg_t'(il_cfg_i);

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

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (trip),
      .adc_data_i   ('0),
      .ext_drive_i_i('0),
      .ext_drive_q_i('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign boundary_o = boundary;
  assign il_trip_o = trip;
  assign il_trip_cause_o = il_cause;
  assign il_cfg_active_o = il_cfg_active;

endmodule
