// Formal harness for kudu_capture: free samples, abort, write-port handshakes
// and status requests; a pulse starts only with the unit idle (the drain's rule).
// With STATUS_WRITE the status request follows the sequencer (a strobe with the
// unit idle, nothing pushed until it is done) and the status burst is checked.
module kudu_formal_capture #(
    parameter int unsigned BURST_LEN    = 8,
    parameter bit          STATUS_WRITE = 1'b0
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

  localparam int unsigned AxiAw = 32;
  localparam int unsigned RespW = 4;

  logic             idle;
  logic             wr_req_valid;
  logic [AxiAw-1:0] wr_req_addr;
  logic [      7:0] wr_req_len;
  logic             wr_data_valid;
  logic [     63:0] wr_data;
  logic             wr_data_last;
  logic             stat_done;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_capture #(
      .AXI_AW   (AxiAw),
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
      .wr_req_valid_o (wr_req_valid),
      .wr_req_addr_o  (wr_req_addr),
      .wr_req_len_o   (wr_req_len),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_o      (wr_data),
      .wr_data_last_o (wr_data_last),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_resp_valid_i(wr_resp_valid_i),
      .wr_resp_err_i  (wr_resp_err_i),
      .stat_req_i     (stat_req_i),
      .stat_addr_i    (stat_addr_i),
      .stat_rec_i     (stat_rec_i),
      .stat_done_o    (stat_done),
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

  if (STATUS_WRITE) begin : g_status
    // Write bursts whose last W beat is taken, less responses given: the master
    // answers only a burst it has all the data of.
    logic [RespW-1:0] unanswered_q;
    logic             stat_req_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unanswered_q    <= '0;
        stat_req_prev_q <= 1'b0;
      end else begin
        unanswered_q <= unanswered_q + ((wr_data_valid && wr_data_ready_i && wr_data_last) ? RespW'(1) : '0) -
            (wr_resp_valid_i ? RespW'(1) : '0);
        stat_req_prev_q <= stat_req_i;
      end
    end

    // The sequencer's status request: a one-cycle strobe after the drain, with
    // the unit idle; no pulse and no sample until the write is done.
    always_comb begin
      if (rst_ni) begin
        if (wr_resp_valid_i) begin
          assume (unanswered_q != '0);
        end
        if (stat_req_i) begin
          assume (!stat_req_prev_q && idle && !u_props.status_q && !push_i && !start_i);
        end
        if (u_props.status_q) begin
          assume (!push_i && !start_i);
        end
      end
    end

    // The status write's port properties (also bound into unit_capture); the
    // links read the unit's write state by its own encoding (idle 0; u, v and
    // status requests 1, 3, 5; their data 2, 4, 6; status response 7).
    kudu_props_capture #(
        .AXI_AW(AxiAw),
        .SLOT_W($clog2(kudu_pkg::CapDepth + 1))
    ) u_props (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .stat_req_i(stat_req_i),
        .stat_addr_i(stat_addr_i),
        .stat_rec_i(stat_rec_i),
        .idle_o(idle),
        .wr_req_valid_o(wr_req_valid),
        .wr_req_addr_o(wr_req_addr),
        .wr_req_len_o(wr_req_len),
        .wr_req_ready_i(wr_req_ready_i),
        .wr_data_valid_o(wr_data_valid),
        .wr_data_o(wr_data),
        .wr_data_last_o(wr_data_last),
        .wr_data_ready_i(wr_data_ready_i),
        .stat_done_o(stat_done),
        .quiet_i((u_dut.count_q == '0) && (u_dut.cap_outstanding_q == '0)),
        .pending_i(u_dut.stat_pending_q),
        .int_addr_i(u_dut.stat_addr_q),
        .int_rec_i(u_dut.stat_rec_q),
        .st_idle_i(u_dut.state_q == 3'd0),
        .st_req_i(u_dut.state_q == 3'd5),
        .st_data_i(u_dut.state_q == 3'd6),
        .st_resp_i(u_dut.state_q == 3'd7),
        .beats_loaded_i(u_dut.beats_loaded_q),
        .burst_beats_i(u_dut.burst_beats_q),
        .st_any_req_i((u_dut.state_q == 3'd1) || (u_dut.state_q == 3'd3) || (u_dut.state_q == 3'd5)),
        .st_any_data_i ((u_dut.state_q == 3'd2) || (u_dut.state_q == 3'd4) || (u_dut.state_q == 3'd6))
    );
  end

endmodule
