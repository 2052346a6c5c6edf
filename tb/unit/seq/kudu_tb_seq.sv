// Test wrapper for kudu_sequencer: flattens the struct ports (cfg_t, desc_t,
// fetch_result_t, status_rec_t, sample_role_t, status_t) for the C++ bench.
module kudu_tb_seq
  import kudu_pkg::*;
#(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        cfg_enable_i,
    input  logic        cfg_irq_en_i,
    input  logic [31:0] cfg_desc_addr_i,
    input  logic [15:0] cfg_start_delay_i,
    input  logic [ 3:0] cfg_rd_cache_i,
    input  logic [ 2:0] cfg_rd_prot_i,
    input  logic [ 3:0] cfg_wr_cache_i,
    input  logic [ 2:0] cfg_wr_prot_i,
    input  logic [ 3:0] cfg_adc_delay_i,
    output logic        cfgo_enable_o,
    output logic        cfgo_irq_en_o,
    output logic [31:0] cfgo_desc_addr_o,
    output logic [15:0] cfgo_start_delay_o,
    output logic [ 3:0] cfgo_rd_cache_o,
    output logic [ 2:0] cfgo_rd_prot_o,
    output logic [ 3:0] cfgo_wr_cache_o,
    output logic [ 2:0] cfgo_wr_prot_o,
    output logic [ 3:0] cfgo_adc_delay_o,
    input  logic        trig_i,
    input  logic        interlock_i,
    input  logic        tick_i,
    input  logic        pre_tick_i,
    input  logic        upd_load_i,
    input  logic        dac_update_i,
    input  logic        sat_i,
    output logic        fetch_start_o,
    output logic        fetch_abort_o,
    input  logic        fetch_done_i,
    input  logic        res_bus_err_i,
    input  logic        res_torn_i,
    input  logic        res_len_err_i,
    input  logic        res_align_err_i,
    input  logic        res_status_ok_i,
    input  logic [31:0] sh_tag_i,
    input  logic        sh_fb_en_i,
    input  logic        sh_ff_en_i,
    input  logic        sh_cap_en_i,
    input  logic        sh_det_emu_i,
    input  logic        sh_emu_ext_i,
    input  logic        sh_pole_exact_i,
    input  logic [15:0] sh_fill_len_i,
    input  logic [15:0] sh_flat_len_i,
    input  logic [15:0] sh_decay_len_i,
    input  logic [31:0] sh_sp_base_i,
    input  logic [31:0] sh_gain_base_i,
    input  logic [31:0] sh_ff_base_i,
    input  logic [31:0] sh_ucap_base_i,
    input  logic [31:0] sh_vcap_base_i,
    input  logic [31:0] sh_status_base_i,
    input  logic [15:0] sh_ub_start_i,
    input  logic [15:0] sh_ub_len_i,
    input  logic [63:0] sh_filler_i,
    output logic        load_active_o,
    output logic        pf_start_o,
    output logic        pf_abort_o,
    input  logic        pf_primed_i,
    input  logic        pf_entry_valid_i,
    output logic        pop_o,
    output logic        cap_start_o,
    output logic        cap_abort_o,
    input  logic        cap_overflow_i,
    input  logic        cap_wr_err_i,
    input  logic        cap_idle_i,
    input  logic        rd_err_i,
    input  logic        rd_idle_i,
    input  logic        wr_idle_i,
    output logic        stat_req_o,
    output logic [31:0] stat_addr_o,
    output logic [31:0] rec_tag_o,
    output logic [31:0] rec_pulse_count_o,
    output logic [31:0] rec_flags_o,
    output logic [15:0] rec_abort_index_o,
    output logic [15:0] rec_sat_count_o,
    output logic [15:0] rec_ignored_trigs_o,
    output logic [15:0] rec_emu_sat_count_o,
    output logic [31:0] rec_reserved_o,
    output logic [31:0] rec_peak_drive_sq_o,
    output logic [31:0] rec_peak_field_sq_o,
    input  logic        stat_done_i,
    input  logic        stat_err_i,
    input  logic [31:0] peak_drive_sq_i,
    input  logic [31:0] peak_field_sq_i,
    input  logic [15:0] emu_sat_count_i,
    input  logic        emu_state_sat_i,
    input  logic        emu_out_sat_i,
    input  logic        mon_idle_i,
    output logic [ 3:0] adc_delay_o,
    output logic        role_active_o,
    output logic        role_first_o,
    output logic        role_last_o,
    output logic [ 1:0] role_slope_o,
    output logic [ 1:0] role_next_slope_o,
    output logic        role_drive_en_o,
    output logic        role_capture_o,
    output logic        role_beam_o,
    output logic [15:0] role_index_o,
    output logic        force_zero_o,
    output logic [ 3:0] phase_o,
    output logic        busy_o,
    output logic        irq_o,
    output logic [31:0] st_tag_o,
    output logic [31:0] st_pulse_count_o,
    output logic [31:0] st_flags_o,
    output logic [15:0] st_abort_index_o,
    output logic [15:0] st_sat_count_o,
    output logic [15:0] st_ignored_trigs_o,
    output logic [15:0] st_emu_sat_count_o,
    output logic [31:0] st_reserved_o,
    output logic [31:0] st_peak_drive_sq_o,
    output logic [31:0] st_peak_field_sq_o,
    output logic        st_written_o,
    output logic        st_wr_err_o,
    input  logic        irq_ack_i
);

  cfg_t          cfg_in;
  cfg_t          cfg_out;
  fetch_result_t fetch_result;
  desc_t         shadow;
  status_rec_t   stat_rec;
  sample_role_t  role;
  phase_e        phase;
  status_t       status;

  assign cfg_in.enable          = cfg_enable_i;
  assign cfg_in.irq_en          = cfg_irq_en_i;
  assign cfg_in.desc_addr       = cfg_desc_addr_i;
  assign cfg_in.start_delay     = cfg_start_delay_i;
  assign cfg_in.rd_cache        = cfg_rd_cache_i;
  assign cfg_in.rd_prot         = cfg_rd_prot_i;
  assign cfg_in.wr_cache        = cfg_wr_cache_i;
  assign cfg_in.wr_prot         = cfg_wr_prot_i;
  assign cfg_in.adc_delay       = cfg_adc_delay_i;

  assign cfgo_enable_o          = cfg_out.enable;
  assign cfgo_irq_en_o          = cfg_out.irq_en;
  assign cfgo_desc_addr_o       = cfg_out.desc_addr;
  assign cfgo_start_delay_o     = cfg_out.start_delay;
  assign cfgo_rd_cache_o        = cfg_out.rd_cache;
  assign cfgo_rd_prot_o         = cfg_out.rd_prot;
  assign cfgo_wr_cache_o        = cfg_out.wr_cache;
  assign cfgo_wr_prot_o         = cfg_out.wr_prot;
  assign cfgo_adc_delay_o       = cfg_out.adc_delay;

  assign fetch_result.bus_err   = res_bus_err_i;
  assign fetch_result.torn      = res_torn_i;
  assign fetch_result.len_err   = res_len_err_i;
  assign fetch_result.align_err = res_align_err_i;
  assign fetch_result.status_ok = res_status_ok_i;

  // Fields the sequencer has no business with carry a filler pattern, so a
  // design that reads them by mistake sees changing garbage.
  assign shadow.tag             = sh_tag_i;
  assign shadow.fb_en           = sh_fb_en_i;
  assign shadow.ff_en           = sh_ff_en_i;
  assign shadow.cap_en          = sh_cap_en_i;
  assign shadow.det_emu         = sh_det_emu_i;
  assign shadow.emu_ext         = sh_emu_ext_i;
  assign shadow.pole_exact      = sh_pole_exact_i;
  assign shadow.fill_len        = sh_fill_len_i;
  assign shadow.flat_len        = sh_flat_len_i;
  assign shadow.decay_len       = sh_decay_len_i;
  assign shadow.sp_base         = sh_sp_base_i;
  assign shadow.gain_base       = sh_gain_base_i;
  assign shadow.ff_base         = sh_ff_base_i;
  assign shadow.ucap_base       = sh_ucap_base_i;
  assign shadow.vcap_base       = sh_vcap_base_i;
  assign shadow.status_base     = sh_status_base_i;
  assign shadow.c               = sh_filler_i;
  assign shadow.d               = ~sh_filler_i;
  assign shadow.u0              = {sh_filler_i[31:0], sh_filler_i[63:32]};
  assign shadow.f               = sh_filler_i ^ 64'h5a5a_5a5a_a5a5_a5a5;
  assign shadow.w_half_t        = sh_filler_i[31:0];
  assign shadow.detune_start    = sh_filler_i[63:32];
  assign shadow.fill_slope      = ~sh_filler_i[31:0];
  assign shadow.flat_slope      = ~sh_filler_i[63:32];
  assign shadow.ub              = {sh_filler_i[15:0], sh_filler_i[63:16]};
  assign shadow.ub_start        = sh_ub_start_i;
  assign shadow.ub_len          = sh_ub_len_i;

  assign rec_tag_o              = stat_rec.tag;
  assign rec_pulse_count_o      = stat_rec.pulse_count;
  assign rec_flags_o            = stat_rec.flags;
  assign rec_abort_index_o      = stat_rec.abort_index;
  assign rec_sat_count_o        = stat_rec.sat_count;
  assign rec_ignored_trigs_o    = stat_rec.ignored_trigs;
  assign rec_emu_sat_count_o    = stat_rec.emu_sat_count;
  assign rec_reserved_o         = stat_rec.reserved;
  assign rec_peak_drive_sq_o    = stat_rec.peak_drive_sq;
  assign rec_peak_field_sq_o    = stat_rec.peak_field_sq;

  assign role_active_o          = role.active;
  assign role_first_o           = role.first;
  assign role_last_o            = role.last;
  assign role_slope_o           = role.slope;
  assign role_next_slope_o      = role.next_slope;
  assign role_drive_en_o        = role.drive_en;
  assign role_capture_o         = role.capture;
  assign role_beam_o            = role.beam;
  assign role_index_o           = role.index;

  assign phase_o                = phase;

  assign st_tag_o               = status.rec.tag;
  assign st_pulse_count_o       = status.rec.pulse_count;
  assign st_flags_o             = status.rec.flags;
  assign st_abort_index_o       = status.rec.abort_index;
  assign st_sat_count_o         = status.rec.sat_count;
  assign st_ignored_trigs_o     = status.rec.ignored_trigs;
  assign st_emu_sat_count_o     = status.rec.emu_sat_count;
  assign st_reserved_o          = status.rec.reserved;
  assign st_peak_drive_sq_o     = status.rec.peak_drive_sq;
  assign st_peak_field_sq_o     = status.rec.peak_field_sq;
  assign st_written_o           = status.written;
  assign st_wr_err_o            = status.wr_err;

  kudu_sequencer #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_in),
      .trig_i          (trig_i),
      .interlock_i     (interlock_i),
      .tick_i          (tick_i),
      .pre_tick_i      (pre_tick_i),
      .upd_load_i      (upd_load_i),
      .dac_update_i    (dac_update_i),
      .sat_i           (sat_i),
      .cfg_o           (cfg_out),
      .fetch_start_o   (fetch_start_o),
      .fetch_abort_o   (fetch_abort_o),
      .fetch_done_i    (fetch_done_i),
      .fetch_result_i  (fetch_result),
      .shadow_i        (shadow),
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
      .stat_rec_o      (stat_rec),
      .stat_done_i     (stat_done_i),
      .stat_err_i      (stat_err_i),
      .peak_drive_sq_i (peak_drive_sq_i),
      .peak_field_sq_i (peak_field_sq_i),
      .emu_sat_count_i (emu_sat_count_i),
      .emu_state_sat_i (emu_state_sat_i),
      .emu_out_sat_i   (emu_out_sat_i),
      .mon_idle_i      (mon_idle_i),
      .adc_delay_o     (adc_delay_o),
      .role_o          (role),
      .force_zero_o    (force_zero_o),
      .phase_o         (phase),
      .busy_o          (busy_o),
      .irq_o           (irq_o),
      .status_o        (status),
      .irq_ack_i       (irq_ack_i)
  );

endmodule
