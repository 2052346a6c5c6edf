// Formal harness for kudu_desc_fetch: start, abort, request acceptance, beats
// (data, last, error) and the active-set load all free.
module kudu_formal_desc_fetch #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        start_i,
    input logic [31:0] addr_i,
    input logic        abort_i,
    input logic        rd_req_ready_i,
    input logic        rd_beat_valid_i,
    input logic [63:0] rd_beat_data_i,
    input logic        rd_beat_last_i,
    input logic        rd_beat_err_i,
    input logic        load_active_i
);

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_desc_fetch #(
      .AXI_AW     (AXI_AW),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .addr_i         (addr_i),
      .abort_i        (abort_i),
      .rd_req_valid_o (),
      .rd_req_addr_o  (),
      .rd_req_len_o   (),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_data_i (rd_beat_data_i),
      .rd_beat_last_i (rd_beat_last_i),
      .rd_beat_err_i  (rd_beat_err_i),
      .done_o         (),
      .result_o       (),
      .load_active_i  (load_active_i),
      .shadow_o       (),
      .active_o       ()
  );

endmodule
