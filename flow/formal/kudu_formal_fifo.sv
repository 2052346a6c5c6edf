// Formal harness for kudu_fifo: free push, pop and flush at depth 16 (the
// prefetch and capture depth), 4 (the AXI master's queues) and 5 (not a power of two).
module kudu_formal_fifo (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] flush_i,
    input logic [2:0] push_i,
    input logic [2:0] pop_i,
    input logic [3:0] data_i
);

  localparam int unsigned DataW = 4;  // the data path plays no part in these properties

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_fifo #(
      .WIDTH(DataW),
      .DEPTH(16)
  ) u_fifo_16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i[0]),
      .push_i (push_i[0]),
      .data_i (data_i),
      .pop_i  (pop_i[0]),
      .full_o (),
      .empty_o(),
      .data_o (),
      .count_o()
  );

  kudu_fifo #(
      .WIDTH(DataW),
      .DEPTH(4)
  ) u_fifo_4 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i[1]),
      .push_i (push_i[1]),
      .data_i (data_i),
      .pop_i  (pop_i[1]),
      .full_o (),
      .empty_o(),
      .data_o (),
      .count_o()
  );

  kudu_fifo #(
      .WIDTH(DataW),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i[2]),
      .push_i (push_i[2]),
      .data_i (data_i),
      .pop_i  (pop_i[2]),
      .full_o (),
      .empty_o(),
      .data_o (),
      .count_o()
  );

endmodule
