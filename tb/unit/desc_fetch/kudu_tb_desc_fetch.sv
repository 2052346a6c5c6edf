// Test wrapper for kudu_desc_fetch: flattens fetch_result_t and the shadow and
// active desc_t outputs field by field, and shows the build's parameters.
module kudu_tb_desc_fetch
  import kudu_pkg::*;
#(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    output logic [7:0] param_axi_aw_o,
    output logic [15:0] param_max_samples_o,
    input logic start_i,
    input logic [31:0] addr_i,
    input logic abort_i,
    output logic rd_req_valid_o,
    output logic [AXI_AW-1:0] rd_req_addr_o,
    output logic [7:0] rd_req_len_o,
    input logic rd_req_ready_i,
    input logic rd_beat_valid_i,
    input logic [63:0] rd_beat_data_i,
    input logic rd_beat_last_i,
    input logic rd_beat_err_i,
    output logic done_o,
    output logic res_bus_err_o,
    output logic res_torn_o,
    output logic res_len_err_o,
    output logic res_align_err_o,
    output logic res_status_ok_o,
    input logic load_active_i,
    output logic [31:0] sh_tag_o,
    output logic sh_fb_en_o,
    output logic sh_ff_en_o,
    output logic sh_cap_en_o,
    output logic sh_det_emu_o,
    output logic sh_emu_ext_o,
    output logic sh_pole_exact_o,
    output logic [15:0] sh_fill_len_o,
    output logic [15:0] sh_flat_len_o,
    output logic [15:0] sh_decay_len_o,
    output logic [31:0] sh_sp_base_o,
    output logic [31:0] sh_gain_base_o,
    output logic [31:0] sh_ff_base_o,
    output logic [31:0] sh_ucap_base_o,
    output logic [31:0] sh_vcap_base_o,
    output logic [31:0] sh_status_base_o,
    output logic [63:0] sh_c_o,
    output logic [63:0] sh_d_o,
    output logic [63:0] sh_u0_o,
    output logic [63:0] sh_f_o,
    output logic [31:0] sh_w_half_t_o,
    output logic [31:0] sh_detune_start_o,
    output logic [31:0] sh_fill_slope_o,
    output logic [31:0] sh_flat_slope_o,
    output logic [63:0] sh_ub_o,
    output logic [15:0] sh_ub_start_o,
    output logic [15:0] sh_ub_len_o,
    output logic [31:0] ac_tag_o,
    output logic ac_fb_en_o,
    output logic ac_ff_en_o,
    output logic ac_cap_en_o,
    output logic ac_det_emu_o,
    output logic ac_emu_ext_o,
    output logic ac_pole_exact_o,
    output logic [15:0] ac_fill_len_o,
    output logic [15:0] ac_flat_len_o,
    output logic [15:0] ac_decay_len_o,
    output logic [31:0] ac_sp_base_o,
    output logic [31:0] ac_gain_base_o,
    output logic [31:0] ac_ff_base_o,
    output logic [31:0] ac_ucap_base_o,
    output logic [31:0] ac_vcap_base_o,
    output logic [31:0] ac_status_base_o,
    output logic [63:0] ac_c_o,
    output logic [63:0] ac_d_o,
    output logic [63:0] ac_u0_o,
    output logic [63:0] ac_f_o,
    output logic [31:0] ac_w_half_t_o,
    output logic [31:0] ac_detune_start_o,
    output logic [31:0] ac_fill_slope_o,
    output logic [31:0] ac_flat_slope_o,
    output logic [63:0] ac_ub_o,
    output logic [15:0] ac_ub_start_o,
    output logic [15:0] ac_ub_len_o
);

  fetch_result_t result;
  desc_t         shadow;
  desc_t         active;

  // The bench reads the parameters back so one source serves every build.
  assign param_axi_aw_o      = 8'(AXI_AW);
  assign param_max_samples_o = 16'(MAX_SAMPLES);

  assign res_bus_err_o       = result.bus_err;
  assign res_torn_o          = result.torn;
  assign res_len_err_o       = result.len_err;
  assign res_align_err_o     = result.align_err;
  assign res_status_ok_o     = result.status_ok;

  assign sh_tag_o            = shadow.tag;
  assign sh_fb_en_o          = shadow.fb_en;
  assign sh_ff_en_o          = shadow.ff_en;
  assign sh_cap_en_o         = shadow.cap_en;
  assign sh_det_emu_o        = shadow.det_emu;
  assign sh_emu_ext_o        = shadow.emu_ext;
  assign sh_pole_exact_o     = shadow.pole_exact;
  assign sh_fill_len_o       = shadow.fill_len;
  assign sh_flat_len_o       = shadow.flat_len;
  assign sh_decay_len_o      = shadow.decay_len;
  assign sh_sp_base_o        = shadow.sp_base;
  assign sh_gain_base_o      = shadow.gain_base;
  assign sh_ff_base_o        = shadow.ff_base;
  assign sh_ucap_base_o      = shadow.ucap_base;
  assign sh_vcap_base_o      = shadow.vcap_base;
  assign sh_status_base_o    = shadow.status_base;
  assign sh_c_o              = shadow.c;
  assign sh_d_o              = shadow.d;
  assign sh_u0_o             = shadow.u0;
  assign sh_f_o              = shadow.f;
  assign sh_w_half_t_o       = shadow.w_half_t;
  assign sh_detune_start_o   = shadow.detune_start;
  assign sh_fill_slope_o     = shadow.fill_slope;
  assign sh_flat_slope_o     = shadow.flat_slope;
  assign sh_ub_o             = shadow.ub;
  assign sh_ub_start_o       = shadow.ub_start;
  assign sh_ub_len_o         = shadow.ub_len;
  assign ac_tag_o            = active.tag;
  assign ac_fb_en_o          = active.fb_en;
  assign ac_ff_en_o          = active.ff_en;
  assign ac_cap_en_o         = active.cap_en;
  assign ac_det_emu_o        = active.det_emu;
  assign ac_emu_ext_o        = active.emu_ext;
  assign ac_pole_exact_o     = active.pole_exact;
  assign ac_fill_len_o       = active.fill_len;
  assign ac_flat_len_o       = active.flat_len;
  assign ac_decay_len_o      = active.decay_len;
  assign ac_sp_base_o        = active.sp_base;
  assign ac_gain_base_o      = active.gain_base;
  assign ac_ff_base_o        = active.ff_base;
  assign ac_ucap_base_o      = active.ucap_base;
  assign ac_vcap_base_o      = active.vcap_base;
  assign ac_status_base_o    = active.status_base;
  assign ac_c_o              = active.c;
  assign ac_d_o              = active.d;
  assign ac_u0_o             = active.u0;
  assign ac_f_o              = active.f;
  assign ac_w_half_t_o       = active.w_half_t;
  assign ac_detune_start_o   = active.detune_start;
  assign ac_fill_slope_o     = active.fill_slope;
  assign ac_flat_slope_o     = active.flat_slope;
  assign ac_ub_o             = active.ub;
  assign ac_ub_start_o       = active.ub_start;
  assign ac_ub_len_o         = active.ub_len;

  kudu_desc_fetch #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .addr_i         (addr_i),
      .abort_i        (abort_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_addr_o  (rd_req_addr_o),
      .rd_req_len_o   (rd_req_len_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_data_i (rd_beat_data_i),
      .rd_beat_last_i (rd_beat_last_i),
      .rd_beat_err_i  (rd_beat_err_i),
      .done_o         (done_o),
      .result_o       (result),
      .load_active_i  (load_active_i),
      .shadow_o       (shadow),
      .active_o       (active)
  );

endmodule
