// Test wrapper: kudu_mul at the operand widths of the controller (18x18) and of
// the emulator's split products (17x17, 19x17 and swaps), plus a small set.
module kudu_tb_mul (
    input  logic               clk_i,
    input  logic signed [18:0] a_i,
    input  logic signed [18:0] b_i,
    output logic signed [35:0] p18x18_o,
    output logic signed [36:0] p18x19_o,
    output logic signed [36:0] p19x18_o,
    output logic signed [33:0] p17x17_o,
    output logic signed [35:0] p19x17_o,
    output logic signed [35:0] p17x19_o,
    output logic signed [ 8:0] p4x5_o
);

  kudu_mul #(
      .A_W(18),
      .B_W(18)
  ) u_mul_18x18 (
      .clk_i(clk_i),
      .a_i  (a_i[17:0]),
      .b_i  (b_i[17:0]),
      .p_o  (p18x18_o)
  );

  kudu_mul #(
      .A_W(18),
      .B_W(19)
  ) u_mul_18x19 (
      .clk_i(clk_i),
      .a_i  (a_i[17:0]),
      .b_i  (b_i),
      .p_o  (p18x19_o)
  );

  kudu_mul #(
      .A_W(19),
      .B_W(18)
  ) u_mul_19x18 (
      .clk_i(clk_i),
      .a_i  (a_i),
      .b_i  (b_i[17:0]),
      .p_o  (p19x18_o)
  );

  kudu_mul #(
      .A_W(17),
      .B_W(17)
  ) u_mul_17x17 (
      .clk_i(clk_i),
      .a_i  (a_i[16:0]),
      .b_i  (b_i[16:0]),
      .p_o  (p17x17_o)
  );

  kudu_mul #(
      .A_W(19),
      .B_W(17)
  ) u_mul_19x17 (
      .clk_i(clk_i),
      .a_i  (a_i),
      .b_i  (b_i[16:0]),
      .p_o  (p19x17_o)
  );

  kudu_mul #(
      .A_W(17),
      .B_W(19)
  ) u_mul_17x19 (
      .clk_i(clk_i),
      .a_i  (a_i[16:0]),
      .b_i  (b_i),
      .p_o  (p17x19_o)
  );

  // Small enough to cover every operand pair.
  kudu_mul #(
      .A_W(4),
      .B_W(5)
  ) u_mul_4x5 (
      .clk_i(clk_i),
      .a_i  (a_i[3:0]),
      .b_i  (b_i[4:0]),
      .p_o  (p4x5_o)
  );

endmodule
