// Simulation wrapper of kudu_llrf for the C++ Verilator harness: default AXI struct types,
// every struct port flattened to plain ports, parameters passed through. With KUDU_GATE_LEVEL
// defined it wraps the synthesized netlist instead, whose struct ports are plain packed vectors
// and whose parameters are fixed at kudu_llrf's defaults.
module kudu_tb_top #(
    parameter int unsigned DATA_W      = 18,
    parameter int unsigned STATE_W     = 32,
    parameter int unsigned AXI_DW      = 64,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned SAMPLE_DIV  = 500,
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned AXI_IW      = 4,
    parameter int unsigned BURST_LEN   = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // cfg_i, field by field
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
    output logic signed [                  DATA_W-1:0] emu_if_o,
    output logic                                       emu_v_valid_o,
    output logic signed [                  DATA_W-1:0] emu_v_i_o,
    output logic signed [                  DATA_W-1:0] emu_v_q_o,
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
    // status_o, field by field
    output logic        [                        31:0] status_tag_o,
    output logic        [                        31:0] status_pulse_count_o,
    output logic        [                        31:0] status_flags_o,
    output logic        [                        15:0] status_abort_index_o,
    output logic        [                        15:0] status_sat_count_o,
    output logic        [                        15:0] status_ignored_trigs_o,
    output logic        [                        15:0] status_emu_sat_count_o,
    output logic        [                        31:0] status_reserved_o,
    output logic        [                        31:0] status_peak_drive_sq_o,
    output logic        [                        31:0] status_peak_field_sq_o,
    output logic                                       status_written_o,
    output logic                                       status_wr_err_o,
    // Monitor port
    output logic                                       mon_valid_o,
    output logic signed [                  DATA_W-1:0] mon_u_i_o,
    output logic signed [                  DATA_W-1:0] mon_u_q_o,
    output logic signed [                  DATA_W-1:0] mon_v_i_o,
    output logic signed [                  DATA_W-1:0] mon_v_q_o,
    output logic        [                        15:0] mon_index_o,
    output logic        [                         1:0] mon_phase_o,
    output logic                                       mon_first_o,
    output logic                                       mon_last_o,
    // Elaborated parameters, so the harness times itself on the build it runs
    output logic        [                        31:0] param_sample_div_o,
    output logic        [                        31:0] param_max_samples_o,
    output logic        [                        31:0] param_burst_len_o
);

  kudu_pkg::cfg_t                                      cfg;
  kudu_pkg::axi_req_t                                  axi_req;
  kudu_pkg::axi_rsp_t                                  axi_rsp;
  kudu_pkg::status_t                                   status;

  // The block is connected through plain vectors in both builds: the netlist keeps the
  // packed layout of each struct, so a packed struct maps onto its port vector bit for bit.
  logic               [    $bits(kudu_pkg::cfg_t)-1:0] cfg_bits;
  logic               [$bits(kudu_pkg::axi_req_t)-1:0] axi_req_bits;
  logic               [$bits(kudu_pkg::axi_rsp_t)-1:0] axi_rsp_bits;
  logic               [ $bits(kudu_pkg::status_t)-1:0] status_bits;
  logic               [                           3:0] phase_bits;

`ifdef KUDU_GATE_LEVEL
  // The netlist was built with kudu_llrf's default parameters; a harness build that
  // asks for others would time itself against values the netlist does not have.
  localparam int unsigned NetlistDataW = 18;
  localparam int unsigned NetlistMaxSamples = 4096;
  localparam int unsigned NetlistSampleDiv = 500;
  localparam int unsigned NetlistBurstLen = 8;
  if (DATA_W != NetlistDataW || MAX_SAMPLES != NetlistMaxSamples ||
      SAMPLE_DIV != NetlistSampleDiv || BURST_LEN != NetlistBurstLen) begin : g_bad_gl_params
    $fatal(1, "kudu_tb_top: the gate-level netlist has the default parameters only");
  end
`endif

  assign cfg.enable = cfg_enable_i;
  assign cfg.irq_en = cfg_irq_en_i;
  assign cfg.desc_addr = cfg_desc_addr_i;
  assign cfg.start_delay = cfg_start_delay_i;
  assign cfg.rd_cache = cfg_rd_cache_i;
  assign cfg.rd_prot = cfg_rd_prot_i;
  assign cfg.wr_cache = cfg_wr_cache_i;
  assign cfg.wr_prot = cfg_wr_prot_i;
  assign cfg.adc_delay = cfg_adc_delay_i;
  assign cfg_bits = cfg;

`ifdef KUDU_GATE_LEVEL
  // The netlist: no parameters, struct ports as plain vectors.
  kudu_llrf u_llrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_bits),
      .trig_i       (trig_i),
      .interlock_i  (interlock_i),
      .adc_strobe_o (adc_strobe_o),
      .adc_data_i   (adc_data_i),
      .dac_update_o (dac_update_o),
      .dac_i_o      (dac_i_o),
      .dac_q_o      (dac_q_o),
      .ext_drive_i_i(ext_drive_i_i),
      .ext_drive_q_i(ext_drive_q_i),
      .emu_if_o     (emu_if_o),
      .emu_v_valid_o(emu_v_valid_o),
      .emu_v_i_o    (emu_v_i_o),
      .emu_v_q_o    (emu_v_q_o),
      .axi_req_o    (axi_req_bits),
      .axi_rsp_i    (axi_rsp_bits),
      .irq_o        (irq_o),
      .irq_ack_i    (irq_ack_i),
      .busy_o       (busy_o),
      .phase_o      (phase_bits),
      .status_o     (status_bits),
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
`else
  kudu_llrf #(
      .DATA_W     (DATA_W),
      .STATE_W    (STATE_W),
      .AXI_DW     (AXI_DW),
      .MAX_SAMPLES(MAX_SAMPLES),
      .SAMPLE_DIV (SAMPLE_DIV),
      .AXI_AW     (AXI_AW),
      .AXI_IW     (AXI_IW),
      .BURST_LEN  (BURST_LEN),
      .axi_req_t  (kudu_pkg::axi_req_t),
      .axi_rsp_t  (kudu_pkg::axi_rsp_t)
  ) u_llrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_bits),
      .trig_i       (trig_i),
      .interlock_i  (interlock_i),
      .adc_strobe_o (adc_strobe_o),
      .adc_data_i   (adc_data_i),
      .dac_update_o (dac_update_o),
      .dac_i_o      (dac_i_o),
      .dac_q_o      (dac_q_o),
      .ext_drive_i_i(ext_drive_i_i),
      .ext_drive_q_i(ext_drive_q_i),
      .emu_if_o     (emu_if_o),
      .emu_v_valid_o(emu_v_valid_o),
      .emu_v_i_o    (emu_v_i_o),
      .emu_v_q_o    (emu_v_q_o),
      .axi_req_o    (axi_req_bits),
      .axi_rsp_i    (axi_rsp_bits),
      .irq_o        (irq_o),
      .irq_ack_i    (irq_ack_i),
      .busy_o       (busy_o),
      .phase_o      (phase_bits),
      .status_o     (status_bits),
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
`endif

  assign axi_req = axi_req_bits;
  assign status = status_bits;
  assign phase_o = phase_bits;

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
  assign axi_rsp_bits = axi_rsp;

  assign status_tag_o = status.rec.tag;
  assign status_pulse_count_o = status.rec.pulse_count;
  assign status_flags_o = status.rec.flags;
  assign status_abort_index_o = status.rec.abort_index;
  assign status_sat_count_o = status.rec.sat_count;
  assign status_ignored_trigs_o = status.rec.ignored_trigs;
  assign status_emu_sat_count_o = status.rec.emu_sat_count;
  assign status_reserved_o = status.rec.reserved;
  assign status_peak_drive_sq_o = status.rec.peak_drive_sq;
  assign status_peak_field_sq_o = status.rec.peak_field_sq;
  assign status_written_o = status.written;
  assign status_wr_err_o = status.wr_err;

  assign param_sample_div_o = SAMPLE_DIV;
  assign param_max_samples_o = MAX_SAMPLES;
  assign param_burst_len_o = BURST_LEN;

endmodule
