// Formal harness for kudu_sequencer: every input free (partners, ticks,
// trigger, interlock, configuration), so the properties hold for any partner.
module kudu_formal_sequencer #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input kudu_pkg::cfg_t          cfg_i,
    input logic                    trig_i,
    input logic                    interlock_i,
    input logic                    tick_i,
    input logic                    pre_tick_i,
    input logic                    upd_load_i,
    input logic                    dac_update_i,
    input logic                    sat_i,
    input logic                    fetch_done_i,
    input kudu_pkg::fetch_result_t fetch_result_i,
    input kudu_pkg::desc_t         shadow_i,
    input logic                    pf_primed_i,
    input logic                    pf_entry_valid_i,
    input logic                    cap_overflow_i,
    input logic                    cap_wr_err_i,
    input logic                    cap_idle_i,
    input logic                    rd_err_i,
    input logic                    rd_idle_i,
    input logic                    wr_idle_i,
    input logic                    stat_done_i,
    input logic                    stat_err_i,
    input logic                    irq_ack_i
);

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
      .load_active_o   (),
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
      .role_o          (),
      .force_zero_o    (),
      .phase_o         (),
      .busy_o          (),
      .irq_o           (),
      .status_o        (),
      .irq_ack_i       (irq_ack_i)
  );

endmodule
