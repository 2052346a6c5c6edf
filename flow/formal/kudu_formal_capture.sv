// Formal harness for kudu_capture: free samples, abort, write-port handshakes
// and status requests; a pulse starts only with the unit idle (the drain's rule).
module kudu_formal_capture #(
    parameter int unsigned BURST_LEN = 8
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         start_i,
    input logic                  [31:0] ucap_base_i,
    input logic                  [31:0] vcap_base_i,
    input logic                  [15:0] n_samples_i,
    input logic                         cap_en_i,
    input logic                         abort_i,
    input logic                         push_i,
    input logic                  [17:0] u_re_i,
    input logic                  [17:0] u_im_i,
    input logic                  [17:0] v_re_i,
    input logic                  [17:0] v_im_i,
    input logic                         wr_req_ready_i,
    input logic                         wr_data_ready_i,
    input logic                         wr_resp_valid_i,
    input logic                         wr_resp_err_i,
    input logic                         stat_req_i,
    input logic                  [31:0] stat_addr_i,
    input kudu_pkg::status_rec_t        stat_rec_i
);

  logic idle;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_capture #(
      .AXI_AW   (32),
      .DATA_W   (18),
      .BURST_LEN(BURST_LEN)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .ucap_base_i    (ucap_base_i),
      .vcap_base_i    (vcap_base_i),
      .n_samples_i    (n_samples_i),
      .cap_en_i       (cap_en_i),
      .abort_i        (abort_i),
      .push_i         (push_i),
      .u_re_i         (u_re_i),
      .u_im_i         (u_im_i),
      .v_re_i         (v_re_i),
      .v_im_i         (v_im_i),
      .overflow_o     (),
      .wr_req_valid_o (),
      .wr_req_addr_o  (),
      .wr_req_len_o   (),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_data_valid_o(),
      .wr_data_o      (),
      .wr_data_last_o (),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_resp_valid_i(wr_resp_valid_i),
      .wr_resp_err_i  (wr_resp_err_i),
      .stat_req_i     (stat_req_i),
      .stat_addr_i    (stat_addr_i),
      .stat_rec_i     (stat_rec_i),
      .stat_done_o    (),
      .stat_err_o     (),
      .wr_err_o       (),
      .idle_o         (idle)
  );

  // The sequencer starts the capture only after a drain that saw it idle.
  always_comb begin
    if (rst_ni && start_i) begin
      assume (idle);
    end
  end

endmodule
