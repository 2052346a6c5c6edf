// kudu_llrf's pins as the companion bench wrappers share them: the ports a wrapper exports
// for kudu_tb_top (clock, configuration, trigger, DAC, AXI, interrupt, status, monitor), their
// connections to it, and the boundary strobe. A wrapper adds only its own pins: interlock_i,
// adc_data_i, ext_drive and its companion's ports.
`ifndef KUDU_TB_LLRF_PORTS_SVH
`define KUDU_TB_LLRF_PORTS_SVH

// Port declarations at kudu_llrf's default DATA_W of 18; the wrapper writes the comma after.
`define KUDU_TB_LLRF_PORTS \
    input  logic                                       clk_i, \
    input  logic                                       rst_ni, \
    input  logic                                       cfg_enable_i, \
    input  logic                                       cfg_irq_en_i, \
    input  logic        [                        31:0] cfg_desc_addr_i, \
    input  logic        [                        15:0] cfg_start_delay_i, \
    input  logic        [                         3:0] cfg_rd_cache_i, \
    input  logic        [                         2:0] cfg_rd_prot_i, \
    input  logic        [                         3:0] cfg_wr_cache_i, \
    input  logic        [                         2:0] cfg_wr_prot_i, \
    input  logic        [                         3:0] cfg_adc_delay_i, \
    input  logic                                       trig_i, \
    output logic                                       adc_strobe_o, \
    output logic                                       dac_update_o, \
    output logic signed [                        17:0] dac_i_o, \
    output logic signed [                        17:0] dac_q_o, \
    output logic        [  kudu_pkg::AxiIwDefault-1:0] aw_id_o, \
    output logic        [  kudu_pkg::AxiAwDefault-1:0] aw_addr_o, \
    output logic        [                         7:0] aw_len_o, \
    output logic        [                         2:0] aw_size_o, \
    output logic        [                         1:0] aw_burst_o, \
    output logic                                       aw_lock_o, \
    output logic        [                         3:0] aw_cache_o, \
    output logic        [                         2:0] aw_prot_o, \
    output logic        [                         3:0] aw_qos_o, \
    output logic                                       aw_valid_o, \
    input  logic                                       aw_ready_i, \
    output logic        [  kudu_pkg::AxiDwDefault-1:0] w_data_o, \
    output logic        [kudu_pkg::AxiDwDefault/8-1:0] w_strb_o, \
    output logic                                       w_last_o, \
    output logic                                       w_valid_o, \
    input  logic                                       w_ready_i, \
    input  logic        [  kudu_pkg::AxiIwDefault-1:0] b_id_i, \
    input  logic        [                         1:0] b_resp_i, \
    input  logic                                       b_valid_i, \
    output logic                                       b_ready_o, \
    output logic        [  kudu_pkg::AxiIwDefault-1:0] ar_id_o, \
    output logic        [  kudu_pkg::AxiAwDefault-1:0] ar_addr_o, \
    output logic        [                         7:0] ar_len_o, \
    output logic        [                         2:0] ar_size_o, \
    output logic        [                         1:0] ar_burst_o, \
    output logic                                       ar_lock_o, \
    output logic        [                         3:0] ar_cache_o, \
    output logic        [                         2:0] ar_prot_o, \
    output logic        [                         3:0] ar_qos_o, \
    output logic                                       ar_valid_o, \
    input  logic                                       ar_ready_i, \
    input  logic        [  kudu_pkg::AxiIwDefault-1:0] r_id_i, \
    input  logic        [  kudu_pkg::AxiDwDefault-1:0] r_data_i, \
    input  logic        [                         1:0] r_resp_i, \
    input  logic                                       r_last_i, \
    input  logic                                       r_valid_i, \
    output logic                                       r_ready_o, \
    output logic                                       irq_o, \
    input  logic                                       irq_ack_i, \
    output logic                                       busy_o, \
    output logic        [                         3:0] phase_o, \
    output logic        [                        31:0] status_tag_o, \
    output logic        [                        31:0] status_pulse_count_o, \
    output logic        [                        31:0] status_flags_o, \
    output logic        [                        15:0] status_abort_index_o, \
    output logic        [                        15:0] status_sat_count_o, \
    output logic        [                        15:0] status_ignored_trigs_o, \
    output logic        [                        15:0] status_emu_sat_count_o, \
    output logic        [                        31:0] status_reserved_o, \
    output logic        [                        31:0] status_peak_drive_sq_o, \
    output logic        [                        31:0] status_peak_field_sq_o, \
    output logic                                       status_written_o, \
    output logic                                       status_wr_err_o, \
    output logic                                       mon_valid_o, \
    output logic signed [                        17:0] mon_u_i_o, \
    output logic signed [                        17:0] mon_u_q_o, \
    output logic signed [                        17:0] mon_v_i_o, \
    output logic signed [                        17:0] mon_v_q_o, \
    output logic        [                        15:0] mon_index_o, \
    output logic        [                         1:0] mon_phase_o, \
    output logic                                       mon_first_o, \
    output logic                                       mon_last_o

// The same ports onto kudu_tb_top, by name; the emulator taps and the elaborated parameters
// stay open (the C++ side knows its build). The wrapper writes the comma after.
`define KUDU_TB_LLRF_CONNECT \
      .clk_i                 (clk_i), \
      .rst_ni                (rst_ni), \
      .cfg_enable_i          (cfg_enable_i), \
      .cfg_irq_en_i          (cfg_irq_en_i), \
      .cfg_desc_addr_i       (cfg_desc_addr_i), \
      .cfg_start_delay_i     (cfg_start_delay_i), \
      .cfg_rd_cache_i        (cfg_rd_cache_i), \
      .cfg_rd_prot_i         (cfg_rd_prot_i), \
      .cfg_wr_cache_i        (cfg_wr_cache_i), \
      .cfg_wr_prot_i         (cfg_wr_prot_i), \
      .cfg_adc_delay_i       (cfg_adc_delay_i), \
      .trig_i                (trig_i), \
      .adc_strobe_o          (adc_strobe_o), \
      .dac_update_o          (dac_update_o), \
      .dac_i_o               (dac_i_o), \
      .dac_q_o               (dac_q_o), \
      .emu_if_o              (), \
      .emu_v_valid_o         (), \
      .emu_v_i_o             (), \
      .emu_v_q_o             (), \
      .aw_id_o               (aw_id_o), \
      .aw_addr_o             (aw_addr_o), \
      .aw_len_o              (aw_len_o), \
      .aw_size_o             (aw_size_o), \
      .aw_burst_o            (aw_burst_o), \
      .aw_lock_o             (aw_lock_o), \
      .aw_cache_o            (aw_cache_o), \
      .aw_prot_o             (aw_prot_o), \
      .aw_qos_o              (aw_qos_o), \
      .aw_valid_o            (aw_valid_o), \
      .aw_ready_i            (aw_ready_i), \
      .w_data_o              (w_data_o), \
      .w_strb_o              (w_strb_o), \
      .w_last_o              (w_last_o), \
      .w_valid_o             (w_valid_o), \
      .w_ready_i             (w_ready_i), \
      .b_id_i                (b_id_i), \
      .b_resp_i              (b_resp_i), \
      .b_valid_i             (b_valid_i), \
      .b_ready_o             (b_ready_o), \
      .ar_id_o               (ar_id_o), \
      .ar_addr_o             (ar_addr_o), \
      .ar_len_o              (ar_len_o), \
      .ar_size_o             (ar_size_o), \
      .ar_burst_o            (ar_burst_o), \
      .ar_lock_o             (ar_lock_o), \
      .ar_cache_o            (ar_cache_o), \
      .ar_prot_o             (ar_prot_o), \
      .ar_qos_o              (ar_qos_o), \
      .ar_valid_o            (ar_valid_o), \
      .ar_ready_i            (ar_ready_i), \
      .r_id_i                (r_id_i), \
      .r_data_i              (r_data_i), \
      .r_resp_i              (r_resp_i), \
      .r_last_i              (r_last_i), \
      .r_valid_i             (r_valid_i), \
      .r_ready_o             (r_ready_o), \
      .irq_o                 (irq_o), \
      .irq_ack_i             (irq_ack_i), \
      .busy_o                (busy_o), \
      .phase_o               (phase_o), \
      .status_tag_o          (status_tag_o), \
      .status_pulse_count_o  (status_pulse_count_o), \
      .status_flags_o        (status_flags_o), \
      .status_abort_index_o  (status_abort_index_o), \
      .status_sat_count_o    (status_sat_count_o), \
      .status_ignored_trigs_o(status_ignored_trigs_o), \
      .status_emu_sat_count_o(status_emu_sat_count_o), \
      .status_reserved_o     (status_reserved_o), \
      .status_peak_drive_sq_o(status_peak_drive_sq_o), \
      .status_peak_field_sq_o(status_peak_field_sq_o), \
      .status_written_o      (status_written_o), \
      .status_wr_err_o       (status_wr_err_o), \
      .mon_valid_o           (mon_valid_o), \
      .mon_u_i_o             (mon_u_i_o), \
      .mon_u_q_o             (mon_u_q_o), \
      .mon_v_i_o             (mon_v_i_o), \
      .mon_v_q_o             (mon_v_q_o), \
      .mon_index_o           (mon_index_o), \
      .mon_phase_o           (mon_phase_o), \
      .mon_first_o           (mon_first_o), \
      .mon_last_o            (mon_last_o), \
      .param_sample_div_o    (), \
      .param_max_samples_o   (), \
      .param_burst_len_o     ()

// The companions' boundary strobe, declared as `boundary`: the rising edge of busy_o, an
// accepted trigger (after every sample of the previous pulse, before the next one's first).
`define KUDU_TB_LLRF_BOUNDARY \
  logic busy_q; \
  logic boundary; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      busy_q <= 1'b0; \
    end else begin \
      busy_q <= busy_o; \
    end \
  end \
  assign boundary = busy_o && !busy_q;

`endif  // KUDU_TB_LLRF_PORTS_SVH
