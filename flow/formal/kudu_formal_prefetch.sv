// Formal harness for kudu_prefetch: free pulse set-up, abort, pop and request
// acceptance; the master returns beats only of bursts it accepted.
module kudu_formal_prefetch #(
    parameter int unsigned BURST_LEN = 8
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        start_i,
    input logic [31:0] sp_base_i,
    input logic [31:0] gain_base_i,
    input logic [31:0] ff_base_i,
    input logic [15:0] n_entries_i,
    input logic        fb_en_i,
    input logic        ff_en_i,
    input logic        abort_i,
    input logic        rd_req_ready_i,
    input logic        rd_beat_valid_i,
    input logic [63:0] rd_beat_data_i,
    input logic        rd_beat_last_i,
    input logic        rd_beat_err_i,
    input logic [ 1:0] rd_beat_tag_i,
    input logic        pop_i
);

  localparam int unsigned NumStreams = 3;
  localparam int unsigned OwedW = 6;  // beats of accepted bursts not yet returned
  localparam int unsigned SlotW = $clog2(kudu_pkg::FifoDepth + 1);

  logic             rd_req_valid;
  logic [      7:0] rd_req_len;
  logic [      1:0] rd_req_tag;
  logic             entry_valid;
  logic             req_accept;
  logic [OwedW-1:0] owed_q       [NumStreams];

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_prefetch #(
      .AXI_AW   (32),
      .DATA_W   (18),
      .BURST_LEN(BURST_LEN)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .sp_base_i      (sp_base_i),
      .gain_base_i    (gain_base_i),
      .ff_base_i      (ff_base_i),
      .n_entries_i    (n_entries_i),
      .fb_en_i        (fb_en_i),
      .ff_en_i        (ff_en_i),
      .abort_i        (abort_i),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_addr_o  (),
      .rd_req_len_o   (rd_req_len),
      .rd_req_tag_o   (rd_req_tag),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_data_i (rd_beat_data_i),
      .rd_beat_last_i (rd_beat_last_i),
      .rd_beat_err_i  (rd_beat_err_i),
      .rd_beat_tag_i  (rd_beat_tag_i),
      .pop_i          (pop_i),
      .entry_valid_o  (entry_valid),
      .primed_o       (),
      .rd_err_o       (),
      .sp_re_o        (),
      .sp_im_o        (),
      .gain_re_o      (),
      .gain_im_o      (),
      .ff_re_o        (),
      .ff_im_o        ()
  );

  // The port properties with the staging register (also bound into unit_prefetch).
  kudu_props_prefetch #(
      .SLOT_W(SlotW)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .fb_en_i        (fb_en_i),
      .ff_en_i        (ff_en_i),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_len_o   (rd_req_len),
      .rd_req_tag_o   (rd_req_tag),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_tag_i  (rd_beat_tag_i),
      .pop_i          (pop_i),
      .entry_valid_o  (entry_valid),
      .reserved_q     (u_dut.reserved_q),
      .landed_q       (u_dut.landed_q),
      .enabled_q      (u_dut.enabled_q),
      .stage_valid_q  (u_dut.stage_valid_q)
  );

  assign req_accept = rd_req_valid && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        owed_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        owed_q[s] <= owed_q[s] +
            ((req_accept && rd_req_tag == 2'(s)) ? OwedW'(rd_req_len) + OwedW'(1) : '0) -
            ((rd_beat_valid_i && rd_beat_tag_i == 2'(s)) ? OwedW'(1) : '0);
      end
    end
  end

  // A beat belongs to a burst accepted in an earlier cycle; a pulse starts
  // only with nothing in flight (the sequencer's drain guarantees both).
  always_comb begin
    if (rst_ni) begin
      if (rd_beat_valid_i) begin
        assume (rd_beat_tag_i != 2'd3);
        assume (owed_q[rd_beat_tag_i] != '0);
      end
      if (start_i) begin
        assume (!rd_req_valid);
        for (int s = 0; s < NumStreams; s++) begin
          assume (owed_q[s] == '0);
        end
      end
    end
  end

  // Every reserved slot is landed, owed by the master, or in the request not
  // yet accepted. Proved, and needed by the inductive step.
  for (genvar g = 0; g < NumStreams; g++) begin : g_stream
    h_reserved_located :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(u_dut.reserved_q[g]) == 32'(u_dut.landed_q[g]) + 32'(owed_q[g]) +
        ((rd_req_valid && rd_req_tag == 2'(g)) ? 32'(rd_req_len) + 32'd1 : 32'd0));
  end

endmodule
