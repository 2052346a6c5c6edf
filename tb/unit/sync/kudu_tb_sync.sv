// Test wrapper: kudu_sync with reset value 0 and 1 at one bit (trigger,
// interlock) and an 8-bit instance with a mixed reset value.
module kudu_tb_sync (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       low_d_i,
    input  logic       high_d_i,
    input  logic [7:0] bus_d_i,
    output logic       low_q_o,
    output logic       high_q_o,
    output logic [7:0] bus_q_o
);

  kudu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_low (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (low_d_i),
      .q_o   (low_q_o)
  );

  kudu_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_high (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (high_d_i),
      .q_o   (high_q_o)
  );

  kudu_sync #(
      .WIDTH      (8),
      .RESET_VALUE(8'hA5)
  ) u_sync_bus (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (bus_d_i),
      .q_o   (bus_q_o)
  );

endmodule
