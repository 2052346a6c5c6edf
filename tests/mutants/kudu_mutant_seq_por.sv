// Equivalence harness for the sequencer's reset-value mutant: kudu_sequencer with
// its reset held low in the first cycle, so that the proof starts from reset.
module kudu_mutant_seq_por #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  kudu_pkg::cfg_t                 cfg_i,
    input  logic                           trig_i,
    input  logic                           interlock_i,
    input  logic                           tick_i,
    input  logic                           pre_tick_i,
    input  logic                           upd_load_i,
    input  logic                           dac_update_i,
    input  logic                           sat_i,
    output kudu_pkg::cfg_t                 cfg_o,
    output logic                           fetch_start_o,
    output logic                           fetch_abort_o,
    input  logic                           fetch_done_i,
    input  kudu_pkg::fetch_result_t        fetch_result_i,
    input  kudu_pkg::desc_t                shadow_i,
    output logic                           load_active_o,
    output logic                           pf_start_o,
    output logic                           pf_abort_o,
    input  logic                           pf_primed_i,
    input  logic                           pf_entry_valid_i,
    output logic                           pop_o,
    output logic                           cap_start_o,
    output logic                           cap_abort_o,
    input  logic                           cap_overflow_i,
    input  logic                           cap_wr_err_i,
    input  logic                           cap_idle_i,
    input  logic                           rd_err_i,
    input  logic                           rd_idle_i,
    input  logic                           wr_idle_i,
    output logic                           stat_req_o,
    output logic                    [31:0] stat_addr_o,
    output kudu_pkg::status_rec_t          stat_rec_o,
    input  logic                           stat_done_i,
    input  logic                           stat_err_i,
    output kudu_pkg::sample_role_t         role_o,
    output logic                           force_zero_o,
    output kudu_pkg::phase_e               phase_o,
    output logic                           busy_o,
    output logic                           irq_o,
    output kudu_pkg::status_t              status_o,
    input  logic                           irq_ack_i
);

  // Power-on reset of the proof only: the solver's first cycle is a reset cycle,
  // as it is on silicon, where rst_ni is low at power-up. The initial value is
  // the point of this harness (the solver starts from it), so its warning is
  // waived; it is never part of the design.
  /* verilator lint_off PROCASSINIT */
  logic por_done_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic seq_rst_n;

  always_ff @(posedge clk_i) begin
    por_done_q <= 1'b1;
  end

  assign seq_rst_n = rst_ni && por_done_q;

  kudu_sequencer #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (seq_rst_n),
      .cfg_i           (cfg_i),
      .trig_i          (trig_i),
      .interlock_i     (interlock_i),
      .tick_i          (tick_i),
      .pre_tick_i      (pre_tick_i),
      .upd_load_i      (upd_load_i),
      .dac_update_i    (dac_update_i),
      .sat_i           (sat_i),
      .cfg_o           (cfg_o),
      .fetch_start_o   (fetch_start_o),
      .fetch_abort_o   (fetch_abort_o),
      .fetch_done_i    (fetch_done_i),
      .fetch_result_i  (fetch_result_i),
      .shadow_i        (shadow_i),
      .load_active_o   (load_active_o),
      .pf_start_o      (pf_start_o),
      .pf_abort_o      (pf_abort_o),
      .pf_primed_i     (pf_primed_i),
      .pf_entry_valid_i(pf_entry_valid_i),
      .pop_o           (pop_o),
      .cap_start_o     (cap_start_o),
      .cap_abort_o     (cap_abort_o),
      .cap_overflow_i  (cap_overflow_i),
      .cap_wr_err_i    (cap_wr_err_i),
      .cap_idle_i      (cap_idle_i),
      .rd_err_i        (rd_err_i),
      .rd_idle_i       (rd_idle_i),
      .wr_idle_i       (wr_idle_i),
      .stat_req_o      (stat_req_o),
      .stat_addr_o     (stat_addr_o),
      .stat_rec_o      (stat_rec_o),
      .stat_done_i     (stat_done_i),
      .stat_err_i      (stat_err_i),
      .role_o          (role_o),
      .force_zero_o    (force_zero_o),
      .phase_o         (phase_o),
      .busy_o          (busy_o),
      .irq_o           (irq_o),
      .status_o        (status_o),
      .irq_ack_i       (irq_ack_i)
  );

endmodule
