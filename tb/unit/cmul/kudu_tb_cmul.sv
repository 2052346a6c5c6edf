// Test wrapper: kudu_cmul at the controller's 18x18 and at an unequal 17x19
// set, sharing one valid and one operand bus.
module kudu_tb_cmul (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic signed [17:0] a_re_i,
    input  logic signed [17:0] a_im_i,
    input  logic signed [18:0] b_re_i,
    input  logic signed [18:0] b_im_i,
    output logic               sq_valid_o,
    output logic signed [36:0] sq_re_o,
    output logic signed [36:0] sq_im_o,
    output logic               odd_valid_o,
    output logic signed [36:0] odd_re_o,
    output logic signed [36:0] odd_im_o
);

  kudu_cmul #(
      .A_W(18),
      .B_W(18)
  ) u_cmul_18x18 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_re_i (a_re_i),
      .a_im_i (a_im_i),
      .b_re_i (b_re_i[17:0]),
      .b_im_i (b_im_i[17:0]),
      .valid_o(sq_valid_o),
      .p_re_o (sq_re_o),
      .p_im_o (sq_im_o)
  );

  kudu_cmul #(
      .A_W(17),
      .B_W(19)
  ) u_cmul_17x19 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_re_i (a_re_i[16:0]),
      .a_im_i (a_im_i[16:0]),
      .b_re_i (b_re_i),
      .b_im_i (b_im_i),
      .valid_o(odd_valid_o),
      .p_re_o (odd_re_o),
      .p_im_o (odd_im_o)
  );

endmodule
