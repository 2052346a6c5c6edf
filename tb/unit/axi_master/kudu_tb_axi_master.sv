// Test wrapper for kudu_axi_master at the default widths: flattens the AXI4
// request and response structs channel by channel for the C++ slave.
module kudu_tb_axi_master
  import kudu_pkg::*;
#(
    parameter int unsigned BURST_LEN = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] rd_cache_i,
    input logic [2:0] rd_prot_i,
    input logic [3:0] wr_cache_i,
    input logic [2:0] wr_prot_i,
    input logic desc_req_valid_i,
    input logic [AxiAw-1:0] desc_req_addr_i,
    input logic [7:0] desc_req_len_i,
    output logic desc_req_ready_o,
    output logic desc_beat_valid_o,
    output logic [63:0] desc_beat_data_o,
    output logic desc_beat_last_o,
    output logic desc_beat_err_o,
    input logic pf_req_valid_i,
    input logic [AxiAw-1:0] pf_req_addr_i,
    input logic [7:0] pf_req_len_i,
    input logic [1:0] pf_req_tag_i,
    output logic pf_req_ready_o,
    output logic pf_beat_valid_o,
    output logic [63:0] pf_beat_data_o,
    output logic pf_beat_last_o,
    output logic pf_beat_err_o,
    output logic [1:0] pf_beat_tag_o,
    input logic wr_req_valid_i,
    input logic [AxiAw-1:0] wr_req_addr_i,
    input logic [7:0] wr_req_len_i,
    output logic wr_req_ready_o,
    input logic wr_data_valid_i,
    input logic [63:0] wr_data_i,
    input logic wr_data_last_i,
    output logic wr_data_ready_o,
    output logic wr_resp_valid_o,
    output logic wr_resp_err_o,
    output logic rd_idle_o,
    output logic wr_idle_o,
    output logic [AxiIw-1:0] aw_id_o,
    output logic [AxiAw-1:0] aw_addr_o,
    output logic [7:0] aw_len_o,
    output logic [2:0] aw_size_o,
    output logic [1:0] aw_burst_o,
    output logic aw_lock_o,
    output logic [3:0] aw_cache_o,
    output logic [2:0] aw_prot_o,
    output logic [3:0] aw_qos_o,
    output logic aw_valid_o,
    input logic aw_ready_i,
    output logic [AxiIw-1:0] ar_id_o,
    output logic [AxiAw-1:0] ar_addr_o,
    output logic [7:0] ar_len_o,
    output logic [2:0] ar_size_o,
    output logic [1:0] ar_burst_o,
    output logic ar_lock_o,
    output logic [3:0] ar_cache_o,
    output logic [2:0] ar_prot_o,
    output logic [3:0] ar_qos_o,
    output logic ar_valid_o,
    input logic ar_ready_i,
    output logic [63:0] w_data_o,
    output logic [7:0] w_strb_o,
    output logic w_last_o,
    output logic w_valid_o,
    input logic w_ready_i,
    input logic [AxiIw-1:0] b_id_i,
    input logic [1:0] b_resp_i,
    input logic b_valid_i,
    output logic b_ready_o,
    input logic [AxiIw-1:0] r_id_i,
    input logic [63:0] r_data_i,
    input logic [1:0] r_resp_i,
    input logic r_last_i,
    input logic r_valid_i,
    output logic r_ready_o
);

  localparam int unsigned AxiAw = AxiAwDefault;
  localparam int unsigned AxiIw = AxiIwDefault;

  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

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
  assign axi_rsp.aw_ready = aw_ready_i;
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
  assign axi_rsp.ar_ready = ar_ready_i;
  assign w_data_o = axi_req.w.data;
  assign w_strb_o = axi_req.w.strb;
  assign w_last_o = axi_req.w.last;
  assign w_valid_o = axi_req.w_valid;
  assign axi_rsp.w_ready = w_ready_i;
  assign axi_rsp.b.id = b_id_i;
  assign axi_rsp.b.resp = b_resp_i;
  assign axi_rsp.b_valid = b_valid_i;
  assign b_ready_o = axi_req.b_ready;
  assign axi_rsp.r.id = r_id_i;
  assign axi_rsp.r.data = r_data_i;
  assign axi_rsp.r.resp = r_resp_i;
  assign axi_rsp.r.last = r_last_i;
  assign axi_rsp.r_valid = r_valid_i;
  assign r_ready_o = axi_req.r_ready;

  kudu_axi_master #(
      .AXI_AW   (AxiAwDefault),
      .AXI_DW   (AxiDwDefault),
      .AXI_IW   (AxiIwDefault),
      .BURST_LEN(BURST_LEN),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_cache_i(rd_cache_i),
      .rd_prot_i(rd_prot_i),
      .wr_cache_i(wr_cache_i),
      .wr_prot_i(wr_prot_i),
      .desc_req_valid_i(desc_req_valid_i),
      .desc_req_addr_i(desc_req_addr_i),
      .desc_req_len_i(desc_req_len_i),
      .desc_req_ready_o(desc_req_ready_o),
      .desc_beat_valid_o(desc_beat_valid_o),
      .desc_beat_data_o(desc_beat_data_o),
      .desc_beat_last_o(desc_beat_last_o),
      .desc_beat_err_o(desc_beat_err_o),
      .pf_req_valid_i(pf_req_valid_i),
      .pf_req_addr_i(pf_req_addr_i),
      .pf_req_len_i(pf_req_len_i),
      .pf_req_tag_i(pf_req_tag_i),
      .pf_req_ready_o(pf_req_ready_o),
      .pf_beat_valid_o(pf_beat_valid_o),
      .pf_beat_data_o(pf_beat_data_o),
      .pf_beat_last_o(pf_beat_last_o),
      .pf_beat_err_o(pf_beat_err_o),
      .pf_beat_tag_o(pf_beat_tag_o),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_addr_i(wr_req_addr_i),
      .wr_req_len_i(wr_req_len_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i(wr_data_i),
      .wr_data_last_i(wr_data_last_i),
      .wr_resp_valid_o(wr_resp_valid_o),
      .wr_resp_err_o(wr_resp_err_o),
      .rd_idle_o(rd_idle_o),
      .wr_idle_o(wr_idle_o),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

endmodule
