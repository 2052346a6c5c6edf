// Bench wrapper of kudu_lsq beside kudu_llrf: the accumulator takes
// kudu_llrf's monitor port, busy_o, and the rising edge of busy_o as its
// boundary strobe. Struct ports are flat vectors.
`include "kudu_tb_llrf_ports.svh"
module kudu_tb_lsq_bench #(
    parameter int unsigned SAMPLE_DIV = 128,
    parameter int unsigned POLY_ORDER = 2
) (
    `KUDU_TB_LLRF_PORTS,
    input  logic                                         interlock_i,
    // kudu_lsq
    input  logic [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_cfg_i,
    output logic                                         boundary_o,
    output logic                                         lsq_done_o,
    output logic [$bits(kudu_lsq_pkg::lsq_record_t)-1:0] lsq_record_o,
    output logic [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_active_o
);

  kudu_lsq_pkg::lsq_cfg_t    lsq_cfg;
  kudu_lsq_pkg::lsq_cfg_t    lsq_active;
  kudu_lsq_pkg::lsq_record_t lsq_record;

  `KUDU_TB_LLRF_BOUNDARY

  assign lsq_cfg = lsq_cfg_i;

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

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      `KUDU_TB_LLRF_CONNECT,
      .interlock_i  (interlock_i),
      .adc_data_i   ('0),
      .ext_drive_i_i('0),
      .ext_drive_q_i('0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign boundary_o   = boundary;
  assign lsq_record_o = lsq_record;
  assign lsq_active_o = lsq_active;

  // The formal proof's properties (flow/formal/lsq.sby), run here as concurrent SVA.
  a_record_only_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(lsq_record) |-> lsq_done_o);
  a_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(lsq_active) |-> $past(boundary));
  a_active_takes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      boundary
  ) |-> lsq_active == $past(
      lsq_cfg
  ));

endmodule
