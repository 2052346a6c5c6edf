// Bench wrapper of kudu_lsq beside kudu_llrf: the accumulator takes
// kudu_llrf's monitor port, busy_o, and the rising edge of busy_o as its
// boundary strobe. Struct ports are flat vectors.
module kudu_tb_lsq_bench #(
    parameter int unsigned SAMPLE_DIV = 128,
    parameter int unsigned POLY_ORDER = 2
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // kudu_llrf cfg_i, field by field
    input  logic                                                cfg_enable_i,
    input  logic                                                cfg_irq_en_i,
    input  logic        [                                 31:0] cfg_desc_addr_i,
    input  logic        [                                 15:0] cfg_start_delay_i,
    input  logic        [                                  3:0] cfg_rd_cache_i,
    input  logic        [                                  2:0] cfg_rd_prot_i,
    input  logic        [                                  3:0] cfg_wr_cache_i,
    input  logic        [                                  2:0] cfg_wr_prot_i,
    input  logic        [                                  3:0] cfg_adc_delay_i,
    input  logic                                                trig_i,
    input  logic                                                interlock_i,
    output logic                                                adc_strobe_o,
    output logic                                                dac_update_o,
    output logic signed [                                 17:0] dac_i_o,
    output logic signed [                                 17:0] dac_q_o,
    // AXI write address
    output logic        [           kudu_pkg::AxiIwDefault-1:0] aw_id_o,
    output logic        [           kudu_pkg::AxiAwDefault-1:0] aw_addr_o,
    output logic        [                                  7:0] aw_len_o,
    output logic        [                                  2:0] aw_size_o,
    output logic        [                                  1:0] aw_burst_o,
    output logic                                                aw_lock_o,
    output logic        [                                  3:0] aw_cache_o,
    output logic        [                                  2:0] aw_prot_o,
    output logic        [                                  3:0] aw_qos_o,
    output logic                                                aw_valid_o,
    input  logic                                                aw_ready_i,
    // AXI write data
    output logic        [           kudu_pkg::AxiDwDefault-1:0] w_data_o,
    output logic        [         kudu_pkg::AxiDwDefault/8-1:0] w_strb_o,
    output logic                                                w_last_o,
    output logic                                                w_valid_o,
    input  logic                                                w_ready_i,
    // AXI write response
    input  logic        [           kudu_pkg::AxiIwDefault-1:0] b_id_i,
    input  logic        [                                  1:0] b_resp_i,
    input  logic                                                b_valid_i,
    output logic                                                b_ready_o,
    // AXI read address
    output logic        [           kudu_pkg::AxiIwDefault-1:0] ar_id_o,
    output logic        [           kudu_pkg::AxiAwDefault-1:0] ar_addr_o,
    output logic        [                                  7:0] ar_len_o,
    output logic        [                                  2:0] ar_size_o,
    output logic        [                                  1:0] ar_burst_o,
    output logic                                                ar_lock_o,
    output logic        [                                  3:0] ar_cache_o,
    output logic        [                                  2:0] ar_prot_o,
    output logic        [                                  3:0] ar_qos_o,
    output logic                                                ar_valid_o,
    input  logic                                                ar_ready_i,
    // AXI read data
    input  logic        [           kudu_pkg::AxiIwDefault-1:0] r_id_i,
    input  logic        [           kudu_pkg::AxiDwDefault-1:0] r_data_i,
    input  logic        [                                  1:0] r_resp_i,
    input  logic                                                r_last_i,
    input  logic                                                r_valid_i,
    output logic                                                r_ready_o,
    output logic                                                irq_o,
    input  logic                                                irq_ack_i,
    output logic                                                busy_o,
    output logic        [                                  3:0] phase_o,
    output logic        [                                 31:0] status_flags_o,
    output logic        [                                 15:0] status_abort_index_o,
    output logic        [                                 15:0] status_sat_count_o,
    // kudu_llrf monitor port
    output logic                                                mon_valid_o,
    output logic signed [                                 17:0] mon_u_i_o,
    output logic signed [                                 17:0] mon_u_q_o,
    output logic signed [                                 17:0] mon_v_i_o,
    output logic signed [                                 17:0] mon_v_q_o,
    output logic        [                                 15:0] mon_index_o,
    output logic        [                                  1:0] mon_phase_o,
    output logic                                                mon_first_o,
    output logic                                                mon_last_o,
    // kudu_lsq
    input  logic        [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_cfg_i,
    output logic                                                boundary_o,
    output logic                                                lsq_done_o,
    output logic        [$bits(kudu_lsq_pkg::lsq_record_t)-1:0] lsq_record_o,
    output logic        [   $bits(kudu_lsq_pkg::lsq_cfg_t)-1:0] lsq_active_o
);

  localparam int unsigned DataW = 18;

  logic                                  strobe;
  logic                                  busy;
  logic                                  busy_q;
  logic                                  boundary;
  logic                                  mon_valid;
  logic signed               [DataW-1:0] mon_u_i;
  logic signed               [DataW-1:0] mon_u_q;
  logic signed               [DataW-1:0] mon_v_i;
  logic signed               [DataW-1:0] mon_v_q;
  logic                      [     15:0] mon_index;
  logic                      [      1:0] mon_phase;
  logic                                  mon_first;
  logic                                  mon_last;
  kudu_lsq_pkg::lsq_cfg_t                lsq_cfg;
  kudu_lsq_pkg::lsq_cfg_t                lsq_active;
  kudu_lsq_pkg::lsq_record_t             lsq_record;

  // The boundary is busy_o's rising edge: an accepted trigger.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
    end
  end
  assign boundary = busy && !busy_q;

  assign lsq_cfg  = lsq_cfg_i;

  kudu_lsq #(
      .POLY_ORDER(POLY_ORDER)
  ) u_lsq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (lsq_cfg),
      .boundary_i (boundary),
      .busy_i     (busy),
      .mon_valid_i(mon_valid),
      .mon_u_i_i  (mon_u_i),
      .mon_u_q_i  (mon_u_q),
      .mon_v_i_i  (mon_v_i),
      .mon_v_q_i  (mon_v_q),
      .mon_index_i(mon_index),
      .mon_phase_i(mon_phase),
      .mon_first_i(mon_first),
      .mon_last_i (mon_last),
      .done_o     (lsq_done_o),
      .record_o   (lsq_record),
      .active_o   (lsq_active)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  kudu_tb_top #(
      .SAMPLE_DIV(SAMPLE_DIV)
  ) u_llrf (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_enable_i          (cfg_enable_i),
      .cfg_irq_en_i          (cfg_irq_en_i),
      .cfg_desc_addr_i       (cfg_desc_addr_i),
      .cfg_start_delay_i     (cfg_start_delay_i),
      .cfg_rd_cache_i        (cfg_rd_cache_i),
      .cfg_rd_prot_i         (cfg_rd_prot_i),
      .cfg_wr_cache_i        (cfg_wr_cache_i),
      .cfg_wr_prot_i         (cfg_wr_prot_i),
      .cfg_adc_delay_i       (cfg_adc_delay_i),
      .trig_i                (trig_i),
      .interlock_i           (interlock_i),
      .adc_strobe_o          (strobe),
      .adc_data_i            ('0),
      .dac_update_o          (dac_update_o),
      .dac_i_o               (dac_i_o),
      .dac_q_o               (dac_q_o),
      .ext_drive_i_i         ('0),
      .ext_drive_q_i         ('0),
      .emu_if_o              (),
      .emu_v_valid_o         (),
      .emu_v_i_o             (),
      .emu_v_q_o             (),
      .aw_id_o               (aw_id_o),
      .aw_addr_o             (aw_addr_o),
      .aw_len_o              (aw_len_o),
      .aw_size_o             (aw_size_o),
      .aw_burst_o            (aw_burst_o),
      .aw_lock_o             (aw_lock_o),
      .aw_cache_o            (aw_cache_o),
      .aw_prot_o             (aw_prot_o),
      .aw_qos_o              (aw_qos_o),
      .aw_valid_o            (aw_valid_o),
      .aw_ready_i            (aw_ready_i),
      .w_data_o              (w_data_o),
      .w_strb_o              (w_strb_o),
      .w_last_o              (w_last_o),
      .w_valid_o             (w_valid_o),
      .w_ready_i             (w_ready_i),
      .b_id_i                (b_id_i),
      .b_resp_i              (b_resp_i),
      .b_valid_i             (b_valid_i),
      .b_ready_o             (b_ready_o),
      .ar_id_o               (ar_id_o),
      .ar_addr_o             (ar_addr_o),
      .ar_len_o              (ar_len_o),
      .ar_size_o             (ar_size_o),
      .ar_burst_o            (ar_burst_o),
      .ar_lock_o             (ar_lock_o),
      .ar_cache_o            (ar_cache_o),
      .ar_prot_o             (ar_prot_o),
      .ar_qos_o              (ar_qos_o),
      .ar_valid_o            (ar_valid_o),
      .ar_ready_i            (ar_ready_i),
      .r_id_i                (r_id_i),
      .r_data_i              (r_data_i),
      .r_resp_i              (r_resp_i),
      .r_last_i              (r_last_i),
      .r_valid_i             (r_valid_i),
      .r_ready_o             (r_ready_o),
      .irq_o                 (irq_o),
      .irq_ack_i             (irq_ack_i),
      .busy_o                (busy),
      .phase_o               (phase_o),
      .status_tag_o          (),
      .status_pulse_count_o  (),
      .status_flags_o        (status_flags_o),
      .status_abort_index_o  (status_abort_index_o),
      .status_sat_count_o    (status_sat_count_o),
      .status_ignored_trigs_o(),
      .status_emu_sat_count_o(),
      .status_reserved_o     (),
      .status_peak_drive_sq_o(),
      .status_peak_field_sq_o(),
      .status_written_o      (),
      .status_wr_err_o       (),
      .mon_valid_o           (mon_valid),
      .mon_u_i_o             (mon_u_i),
      .mon_u_q_o             (mon_u_q),
      .mon_v_i_o             (mon_v_i),
      .mon_v_q_o             (mon_v_q),
      .mon_index_o           (mon_index),
      .mon_phase_o           (mon_phase),
      .mon_first_o           (mon_first),
      .mon_last_o            (mon_last),
      .param_sample_div_o    (),
      .param_max_samples_o   (),
      .param_burst_len_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign adc_strobe_o = strobe;
  assign busy_o = busy;
  assign boundary_o = boundary;
  assign mon_valid_o = mon_valid;
  assign mon_u_i_o = mon_u_i;
  assign mon_u_q_o = mon_u_q;
  assign mon_v_i_o = mon_v_i;
  assign mon_v_q_o = mon_v_q;
  assign mon_index_o = mon_index;
  assign mon_phase_o = mon_phase;
  assign mon_first_o = mon_first;
  assign mon_last_o = mon_last;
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
