// Bench top for kudu_predistort behind kudu_llrf: the DAC pins and dac_update_o
// drive the predistorter, whose output leaves to the C++ klystron model; its
// result returns on ext_drive. busy_o's rising edge is the boundary strobe.
module kudu_bench_predistort #(
    parameter int unsigned DATA_W      = 18,
    parameter int unsigned SAMPLE_DIV  = 128,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned DEPTH       = 256
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // kudu_llrf cfg_i, field by field
    input  logic                                       cfg_enable_i,
    input  logic                                       cfg_irq_en_i,
    input  logic        [                        31:0] cfg_desc_addr_i,
    input  logic        [                        15:0] cfg_start_delay_i,
    input  logic        [                         3:0] cfg_rd_cache_i,
    input  logic        [                         2:0] cfg_rd_prot_i,
    input  logic        [                         3:0] cfg_wr_cache_i,
    input  logic        [                         2:0] cfg_wr_prot_i,
    input  logic        [                         3:0] cfg_adc_delay_i,
    input  logic                                       trig_i,
    input  logic                                       interlock_i,
    output logic                                       adc_strobe_o,
    input  logic signed [                  DATA_W-1:0] adc_data_i,
    output logic                                       dac_update_o,
    output logic signed [                  DATA_W-1:0] dac_i_o,
    output logic signed [                  DATA_W-1:0] dac_q_o,
    input  logic signed [                  DATA_W-1:0] ext_drive_i_i,
    input  logic signed [                  DATA_W-1:0] ext_drive_q_i,
    // AXI write address
    output logic        [  kudu_pkg::AxiIwDefault-1:0] aw_id_o,
    output logic        [  kudu_pkg::AxiAwDefault-1:0] aw_addr_o,
    output logic        [                         7:0] aw_len_o,
    output logic        [                         2:0] aw_size_o,
    output logic        [                         1:0] aw_burst_o,
    output logic                                       aw_lock_o,
    output logic        [                         3:0] aw_cache_o,
    output logic        [                         2:0] aw_prot_o,
    output logic        [                         3:0] aw_qos_o,
    output logic                                       aw_valid_o,
    input  logic                                       aw_ready_i,
    // AXI write data
    output logic        [  kudu_pkg::AxiDwDefault-1:0] w_data_o,
    output logic        [kudu_pkg::AxiDwDefault/8-1:0] w_strb_o,
    output logic                                       w_last_o,
    output logic                                       w_valid_o,
    input  logic                                       w_ready_i,
    // AXI write response
    input  logic        [  kudu_pkg::AxiIwDefault-1:0] b_id_i,
    input  logic        [                         1:0] b_resp_i,
    input  logic                                       b_valid_i,
    output logic                                       b_ready_o,
    // AXI read address
    output logic        [  kudu_pkg::AxiIwDefault-1:0] ar_id_o,
    output logic        [  kudu_pkg::AxiAwDefault-1:0] ar_addr_o,
    output logic        [                         7:0] ar_len_o,
    output logic        [                         2:0] ar_size_o,
    output logic        [                         1:0] ar_burst_o,
    output logic                                       ar_lock_o,
    output logic        [                         3:0] ar_cache_o,
    output logic        [                         2:0] ar_prot_o,
    output logic        [                         3:0] ar_qos_o,
    output logic                                       ar_valid_o,
    input  logic                                       ar_ready_i,
    // AXI read data
    input  logic        [  kudu_pkg::AxiIwDefault-1:0] r_id_i,
    input  logic        [  kudu_pkg::AxiDwDefault-1:0] r_data_i,
    input  logic        [                         1:0] r_resp_i,
    input  logic                                       r_last_i,
    input  logic                                       r_valid_i,
    output logic                                       r_ready_o,
    output logic                                       irq_o,
    input  logic                                       irq_ack_i,
    output logic                                       busy_o,
    output logic        [                         3:0] phase_o,
    output logic        [                        31:0] status_flags_o,
    output logic                                       mon_valid_o,
    output logic signed [                  DATA_W-1:0] mon_u_i_o,
    output logic signed [                  DATA_W-1:0] mon_u_q_o,
    output logic signed [                  DATA_W-1:0] mon_v_i_o,
    output logic signed [                  DATA_W-1:0] mon_v_q_o,
    output logic        [                        15:0] mon_index_o,
    output logic        [                         1:0] mon_phase_o,
    output logic                                       mon_first_o,
    output logic                                       mon_last_o,
    // kudu_predistort: shadow settings and table write port from the host
    input  logic                                       pd_bypass_i,
    input  logic                                       pd_wr_valid_i,
    input  logic        [           $clog2(DEPTH)-1:0] pd_wr_addr_i,
    input  logic        [                2*DATA_W-1:0] pd_wr_data_i,
    input  logic                                       pd_commit_i,
    output logic                                       pd_boundary_o,
    output logic                                       pd_out_valid_o,
    output logic signed [                  DATA_W-1:0] pd_out_i_o,
    output logic signed [                  DATA_W-1:0] pd_out_q_o,
    output logic                                       pd_sat_o,
    output logic                                       pd_sat_sticky_o,
    output logic        [                        15:0] pd_sat_count_o,
    output logic                                       pd_active_bank_o,
    output logic                                       pd_swap_pending_o,
    output logic                                       pd_table_valid_o
);

  kudu_pkg::cfg_t            cfg;
  kudu_pkg::axi_req_t        axi_req;
  kudu_pkg::axi_rsp_t        axi_rsp;
  kudu_pkg::status_t         status;
  kudu_pkg::phase_e          phase;
  kudu_predistort_pkg::cfg_t pd_cfg;
  logic                      busy_q;
  logic                      boundary;

  assign cfg.enable = cfg_enable_i;
  assign cfg.irq_en = cfg_irq_en_i;
  assign cfg.desc_addr = cfg_desc_addr_i;
  assign cfg.start_delay = cfg_start_delay_i;
  assign cfg.rd_cache = cfg_rd_cache_i;
  assign cfg.rd_prot = cfg_rd_prot_i;
  assign cfg.wr_cache = cfg_wr_cache_i;
  assign cfg.wr_prot = cfg_wr_prot_i;
  assign cfg.adc_delay = cfg_adc_delay_i;
  assign pd_cfg.bypass = pd_bypass_i;

  kudu_llrf #(
      .DATA_W     (DATA_W),
      .MAX_SAMPLES(MAX_SAMPLES),
      .SAMPLE_DIV (SAMPLE_DIV),
      .axi_req_t  (kudu_pkg::axi_req_t),
      .axi_rsp_t  (kudu_pkg::axi_rsp_t)
  ) u_llrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .trig_i       (trig_i),
      .interlock_i  (interlock_i),
      .adc_strobe_o (adc_strobe_o),
      .adc_data_i   (adc_data_i),
      .dac_update_o (dac_update_o),
      .dac_i_o      (dac_i_o),
      .dac_q_o      (dac_q_o),
      .ext_drive_i_i(ext_drive_i_i),
      .ext_drive_q_i(ext_drive_q_i),
      .emu_if_o     (),
      .emu_v_valid_o(),
      .emu_v_i_o    (),
      .emu_v_q_o    (),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .irq_o        (irq_o),
      .irq_ack_i    (irq_ack_i),
      .busy_o       (busy_o),
      .phase_o      (phase),
      .status_o     (status),
      .mon_valid_o  (mon_valid_o),
      .mon_u_i_o    (mon_u_i_o),
      .mon_u_q_o    (mon_u_q_o),
      .mon_v_i_o    (mon_v_i_o),
      .mon_v_q_o    (mon_v_q_o),
      .mon_index_o  (mon_index_o),
      .mon_phase_o  (mon_phase_o),
      .mon_first_o  (mon_first_o),
      .mon_last_o   (mon_last_o)
  );

  // The integrator's boundary: the rising edge of busy_o (an accepted trigger).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_o;
    end
  end
  assign boundary = busy_o && !busy_q;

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

  assign aw_id_o = axi_req.aw.id;
  assign aw_addr_o = axi_req.aw.addr;
  assign aw_len_o = axi_req.aw.len;
  assign aw_size_o = axi_req.aw.size;
  assign aw_burst_o = axi_req.aw.burst;
  assign aw_lock_o = axi_req.aw.lock;
  assign aw_cache_o = axi_req.aw.cache;
  assign aw_prot_o = axi_req.aw.prot;
  assign aw_qos_o = axi_req.aw.qos;
  assign aw_valid_o = axi_req.aw_valid;
  assign w_data_o = axi_req.w.data;
  assign w_strb_o = axi_req.w.strb;
  assign w_last_o = axi_req.w.last;
  assign w_valid_o = axi_req.w_valid;
  assign b_ready_o = axi_req.b_ready;
  assign ar_id_o = axi_req.ar.id;
  assign ar_addr_o = axi_req.ar.addr;
  assign ar_len_o = axi_req.ar.len;
  assign ar_size_o = axi_req.ar.size;
  assign ar_burst_o = axi_req.ar.burst;
  assign ar_lock_o = axi_req.ar.lock;
  assign ar_cache_o = axi_req.ar.cache;
  assign ar_prot_o = axi_req.ar.prot;
  assign ar_qos_o = axi_req.ar.qos;
  assign ar_valid_o = axi_req.ar_valid;
  assign r_ready_o = axi_req.r_ready;

  assign axi_rsp.aw_ready = aw_ready_i;
  assign axi_rsp.w_ready = w_ready_i;
  assign axi_rsp.b.id = b_id_i;
  assign axi_rsp.b.resp = b_resp_i;
  assign axi_rsp.b_valid = b_valid_i;
  assign axi_rsp.ar_ready = ar_ready_i;
  assign axi_rsp.r.id = r_id_i;
  assign axi_rsp.r.data = r_data_i;
  assign axi_rsp.r.resp = r_resp_i;
  assign axi_rsp.r.last = r_last_i;
  assign axi_rsp.r_valid = r_valid_i;

  assign phase_o = phase;
  assign status_flags_o = status.rec.flags;

endmodule
