// Test wrapper: two independent kudu_fifo of depth 16 at the widths the block
// uses, 36 bits and 72 bits.
module kudu_tb_fifo (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        narrow_flush_i,
    input  logic        narrow_push_i,
    input  logic [35:0] narrow_data_i,
    input  logic        narrow_pop_i,
    output logic        narrow_full_o,
    output logic        narrow_empty_o,
    output logic [35:0] narrow_data_o,
    output logic [ 4:0] narrow_count_o,
    input  logic        wide_flush_i,
    input  logic        wide_push_i,
    input  logic [71:0] wide_data_i,
    input  logic        wide_pop_i,
    output logic        wide_full_o,
    output logic        wide_empty_o,
    output logic [71:0] wide_data_o,
    output logic [ 4:0] wide_count_o
);

  localparam int unsigned Depth = 16;

  kudu_fifo #(
      .WIDTH(36),
      .DEPTH(Depth)
  ) u_fifo_narrow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(narrow_flush_i),
      .push_i (narrow_push_i),
      .data_i (narrow_data_i),
      .pop_i  (narrow_pop_i),
      .full_o (narrow_full_o),
      .empty_o(narrow_empty_o),
      .data_o (narrow_data_o),
      .count_o(narrow_count_o)
  );

  kudu_fifo #(
      .WIDTH(72),
      .DEPTH(Depth)
  ) u_fifo_wide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(wide_flush_i),
      .push_i (wide_push_i),
      .data_i (wide_data_i),
      .pop_i  (wide_pop_i),
      .full_o (wide_full_o),
      .empty_o(wide_empty_o),
      .data_o (wide_data_o),
      .count_o(wide_count_o)
  );

endmodule
