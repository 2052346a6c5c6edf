// Formal harness for kudu_sequencer: every input free (partners, ticks,
// trigger, interlock, configuration, the monitor's figures and idle), so the
// properties hold for any partner.
module kudu_formal_sequencer #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input kudu_pkg::cfg_t                 cfg_i,
    input logic                           trig_i,
    input logic                           interlock_i,
    input logic                           tick_i,
    input logic                           pre_tick_i,
    input logic                           upd_load_i,
    input logic                           dac_update_i,
    input logic                           sat_i,
    input logic                           fetch_done_i,
    input kudu_pkg::fetch_result_t        fetch_result_i,
    input kudu_pkg::desc_t                shadow_i,
    input logic                           pf_primed_i,
    input logic                           pf_entry_valid_i,
    input logic                           cap_overflow_i,
    input logic                           cap_wr_err_i,
    input logic                           cap_idle_i,
    input logic                           rd_err_i,
    input logic                           rd_idle_i,
    input logic                           wr_idle_i,
    input logic                           stat_done_i,
    input logic                           stat_err_i,
    input logic                    [31:0] peak_drive_sq_i,
    input logic                    [31:0] peak_field_sq_i,
    input logic                    [15:0] emu_sat_count_i,
    input logic                           emu_state_sat_i,
    input logic                           emu_out_sat_i,
    input logic                           mon_idle_i,
    input logic                           irq_ack_i
);

  logic                         load_active;
  kudu_pkg::phase_e             phase;
  logic                   [3:0] adc_delay;
  kudu_pkg::sample_role_t       role;

  kudu_pkg::slope_sel_e         kind_slope;

  // The unit's next sample kind as a slope (fill, flattop, or none); the
  // values are the unit's own kind encoding (fill 0, flattop 1).
  assign kind_slope = (u_dut.next_kind_q == 2'd0) ? kudu_pkg::SlopeFill :
      (u_dut.next_kind_q == 2'd1) ? kudu_pkg::SlopeFlat : kudu_pkg::SlopeNone;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_sequencer #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .trig_i          (trig_i),
      .interlock_i     (interlock_i),
      .tick_i          (tick_i),
      .pre_tick_i      (pre_tick_i),
      .upd_load_i      (upd_load_i),
      .dac_update_i    (dac_update_i),
      .sat_i           (sat_i),
      .cfg_o           (),
      .fetch_start_o   (),
      .fetch_abort_o   (),
      .fetch_done_i    (fetch_done_i),
      .fetch_result_i  (fetch_result_i),
      .shadow_i        (shadow_i),
      .load_active_o   (load_active),
      .pf_start_o      (),
      .pf_abort_o      (),
      .pf_primed_i     (pf_primed_i),
      .pf_entry_valid_i(pf_entry_valid_i),
      .pop_o           (),
      .cap_start_o     (),
      .cap_abort_o     (),
      .cap_overflow_i  (cap_overflow_i),
      .cap_wr_err_i    (cap_wr_err_i),
      .cap_idle_i      (cap_idle_i),
      .rd_err_i        (rd_err_i),
      .rd_idle_i       (rd_idle_i),
      .wr_idle_i       (wr_idle_i),
      .stat_req_o      (),
      .stat_addr_o     (),
      .stat_rec_o      (),
      .stat_done_i     (stat_done_i),
      .stat_err_i      (stat_err_i),
      .peak_drive_sq_i (peak_drive_sq_i),
      .peak_field_sq_i (peak_field_sq_i),
      .emu_sat_count_i (emu_sat_count_i),
      .emu_state_sat_i (emu_state_sat_i),
      .emu_out_sat_i   (emu_out_sat_i),
      .mon_idle_i      (mon_idle_i),
      .adc_delay_o     (adc_delay),
      .role_o          (role),
      .force_zero_o    (),
      .phase_o         (phase),
      .busy_o          (),
      .irq_o           (),
      .status_o        (),
      .irq_ack_i       (irq_ack_i)
  );

  // The port properties of the load, the ADC delay and the role (also bound
  // into unit_seq).
  kudu_props_sequencer u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pre_tick_i   (pre_tick_i),
      .load_active_o(load_active),
      .phase_o      (phase),
      .adc_delay_o  (adc_delay),
      .role_o       (role),
      .kind_slope_i (kind_slope),
      .run_i        (u_dut.run_q)
  );

endmodule
