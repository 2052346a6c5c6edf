// The top-level properties of flow/formal/top.sby, run in simulation: bound into
// kudu_llrf on its own nets, for a Verilator build under the top-level harness.
bind kudu_llrf kudu_formal_top_sva #(
    .DATA_W(DATA_W)
) u_top_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .trig_i       (trig_i),
    .interlock_i  (interlock_i),
    .cfg_enable_i (cfg_i.enable),
    .cfg_irq_en_i (cfg_i.irq_en),
    .busy_i       (busy_o),
    .phase_i      (phase_o),
    .dac_update_i (dac_update_o),
    .dac_i_i      (dac_i_o),
    .dac_q_i      (dac_q_o),
    .irq_i        (irq_o),
    .irq_ack_i    (irq_ack_i),
    .status_i     (status_o),
    .capture_i    (capture),
    .pre_tick_i   (pre_tick),
    .upd_load_i   (upd_load),
    .abort_i      (pf_abort),
    .load_active_i(load_active),
    .adc_delay_i  (adc_delay),
    .shadow_i     (shadow),
    .active_i     (active),
    .mon_idle_i   (mon_idle),
    .emu_busy_i   (emu_busy)
);
