// Formal harness for kudu_axi_master: free clients and a free AXI4 slave that
// answers only bursts it was given (R after AR, B after AW, in order).
module kudu_formal_axi_master (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic               [ 3:0] rd_cache_i,
    input logic               [ 2:0] rd_prot_i,
    input logic               [ 3:0] wr_cache_i,
    input logic               [ 2:0] wr_prot_i,
    input logic                      desc_req_valid_i,
    input logic               [31:0] desc_req_addr_i,
    input logic               [ 7:0] desc_req_len_i,
    input logic                      pf_req_valid_i,
    input logic               [31:0] pf_req_addr_i,
    input logic               [ 7:0] pf_req_len_i,
    input logic               [ 1:0] pf_req_tag_i,
    input logic                      wr_req_valid_i,
    input logic               [31:0] wr_req_addr_i,
    input logic               [ 7:0] wr_req_len_i,
    input logic                      wr_data_valid_i,
    input logic               [63:0] wr_data_i,
    input logic                      wr_data_last_i,
    input kudu_pkg::axi_rsp_t        axi_rsp_i
);

  localparam int unsigned OwedW = 3;  // up to four bursts, with room to show a fifth

  kudu_pkg::axi_req_t             axi_req;
  logic                           rd_idle;
  logic                           wr_idle;
  logic                           desc_beat_valid;
  logic                           desc_beat_last;
  logic                           pf_beat_valid;
  logic                           pf_beat_last;
  logic                           wr_resp_valid;
  // Slave side: bursts handed over on AR or AW and not yet answered in full.
  logic               [OwedW-1:0] ar_owed_q;
  logic               [OwedW-1:0] aw_owed_q;
  logic                           ar_handshake;
  logic                           aw_handshake;
  logic                           r_last_handshake;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_axi_master #(
      .AXI_AW   (32),
      .AXI_DW   (64),
      .AXI_IW   (4),
      .BURST_LEN(8)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_cache_i       (rd_cache_i),
      .rd_prot_i        (rd_prot_i),
      .wr_cache_i       (wr_cache_i),
      .wr_prot_i        (wr_prot_i),
      .desc_req_valid_i (desc_req_valid_i),
      .desc_req_addr_i  (desc_req_addr_i),
      .desc_req_len_i   (desc_req_len_i),
      .desc_req_ready_o (),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_data_o (),
      .desc_beat_last_o (desc_beat_last),
      .desc_beat_err_o  (),
      .pf_req_valid_i   (pf_req_valid_i),
      .pf_req_addr_i    (pf_req_addr_i),
      .pf_req_len_i     (pf_req_len_i),
      .pf_req_tag_i     (pf_req_tag_i),
      .pf_req_ready_o   (),
      .pf_beat_valid_o  (pf_beat_valid),
      .pf_beat_data_o   (),
      .pf_beat_last_o   (pf_beat_last),
      .pf_beat_err_o    (),
      .pf_beat_tag_o    (),
      .wr_req_valid_i   (wr_req_valid_i),
      .wr_req_addr_i    (wr_req_addr_i),
      .wr_req_len_i     (wr_req_len_i),
      .wr_req_ready_o   (),
      .wr_data_valid_i  (wr_data_valid_i),
      .wr_data_i        (wr_data_i),
      .wr_data_last_i   (wr_data_last_i),
      .wr_data_ready_o  (),
      .wr_resp_valid_o  (wr_resp_valid),
      .wr_resp_err_o    (),
      .rd_idle_o        (rd_idle),
      .wr_idle_o        (wr_idle),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp_i)
  );

  assign ar_handshake = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign aw_handshake = axi_req.aw_valid && axi_rsp_i.aw_ready;
  // RREADY and BREADY are always high, so every valid beat is a handshake.
  assign r_last_handshake = axi_rsp_i.r_valid && axi_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_owed_q <= '0;
      aw_owed_q <= '0;
    end else begin
      ar_owed_q <= ar_owed_q + OwedW'(ar_handshake) - OwedW'(r_last_handshake);
      aw_owed_q <= aw_owed_q + OwedW'(aw_handshake) - OwedW'(axi_rsp_i.b_valid);
    end
  end

  // The slave answers only what it was asked: an R beat or a B needs a burst
  // handed over in an earlier cycle.
  always_comb begin
    if (rst_ni) begin
      if (axi_rsp_i.r_valid) begin
        assume (ar_owed_q != '0);
      end
      if (axi_rsp_i.b_valid) begin
        assume (aw_owed_q != '0);
      end
    end
  end

  // Where each open burst is: in the master's AR/AW register, at the slave,
  // or as a last beat or response registered on its way back to the client.
  // Proved, and needed by the inductive step.
  h_rd_bursts_located :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(u_dut.rd_outstanding) == 32'(axi_req.ar_valid) + 32'(ar_owed_q) +
      32'((desc_beat_valid && desc_beat_last) || (pf_beat_valid && pf_beat_last)));
  h_wr_bursts_located :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(u_dut.wr_outstanding_q) == 32'(axi_req.aw_valid) + 32'(aw_owed_q) + 32'(wr_resp_valid));

endmodule
