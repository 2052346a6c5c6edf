// Test wrapper: kudu_round_sat at every parameter set the datapath uses, plus
// small sets that the testbench covers exhaustively. All share one input bus.
module kudu_tb_round_sat (
    input  logic signed [69:0] in_i,
    output logic signed [17:0] cal_out_o,
    output logic               cal_sat_o,
    output logic signed [17:0] wide_out_o,
    output logic               wide_sat_o,
    output logic signed [17:0] err_out_o,
    output logic               err_sat_o,
    output logic signed [27:0] gain_out_o,
    output logic               gain_sat_o,
    output logic signed [17:0] ff_out_o,
    output logic               ff_sat_o,
    output logic signed [17:0] ofs_out_o,
    output logic               ofs_sat_o,
    output logic signed [31:0] state_out_o,
    output logic               state_sat_o,
    output logic signed [17:0] emu_out_o,
    output logic               emu_sat_o,
    output logic signed [17:0] ext_out_o,
    output logic               ext_sat_o,
    output logic signed [ 3:0] tiny_out_o,
    output logic               tiny_sat_o
);

  // Calibrator product C*x and D*w: 37 bits, round by 15, saturate to 18.
  kudu_round_sat #(
      .IN_W (37),
      .SHIFT(15),
      .OUT_W(18)
  ) u_cal (
      .in_i (in_i[36:0]),
      .out_o(cal_out_o),
      .sat_o(cal_sat_o)
  );

  // Saturation only, no rounding.
  kudu_round_sat #(
      .IN_W (20),
      .SHIFT(0),
      .OUT_W(18)
  ) u_wide (
      .in_i (in_i[19:0]),
      .out_o(wide_out_o),
      .sat_o(wide_sat_o)
  );

  // Error SP - y: 19 bits to 18.
  kudu_round_sat #(
      .IN_W (19),
      .SHIFT(0),
      .OUT_W(18)
  ) u_err (
      .in_i (in_i[18:0]),
      .out_o(err_out_o),
      .sat_o(err_sat_o)
  );

  // GAIN*e: 37 bits, round by 9, kept at 28 bits.
  kudu_round_sat #(
      .IN_W (37),
      .SHIFT(9),
      .OUT_W(28)
  ) u_gain (
      .in_i (in_i[36:0]),
      .out_o(gain_out_o),
      .sat_o(gain_sat_o)
  );

  // g + FF: 29 bits to 18.
  kudu_round_sat #(
      .IN_W (29),
      .SHIFT(0),
      .OUT_W(18)
  ) u_ff (
      .in_i (in_i[28:0]),
      .out_o(ff_out_o),
      .sat_o(ff_sat_o)
  );

  // z + u0: 23 bits to 18.
  kudu_round_sat #(
      .IN_W (23),
      .SHIFT(0),
      .OUT_W(18)
  ) u_ofs (
      .in_i (in_i[22:0]),
      .out_o(ofs_out_o),
      .sat_o(ofs_sat_o)
  );

  // Emulator state sum: 70 bits, round by 34, saturate to STATE_W = 32.
  kudu_round_sat #(
      .IN_W (70),
      .SHIFT(34),
      .OUT_W(32)
  ) u_state (
      .in_i (in_i),
      .out_o(state_out_o),
      .sat_o(state_sat_o)
  );

  // Emulator output: state rounded by SF - N + 1 = 13 to 18 bits.
  kudu_round_sat #(
      .IN_W (32),
      .SHIFT(13),
      .OUT_W(18)
  ) u_emu (
      .in_i (in_i[31:0]),
      .out_o(emu_out_o),
      .sat_o(emu_sat_o)
  );

  // Result narrower than the output: sign extension, never saturates.
  kudu_round_sat #(
      .IN_W (16),
      .SHIFT(4),
      .OUT_W(18)
  ) u_ext (
      .in_i (in_i[15:0]),
      .out_o(ext_out_o),
      .sat_o(ext_sat_o)
  );

  // Small enough to test every input.
  kudu_round_sat #(
      .IN_W (12),
      .SHIFT(3),
      .OUT_W(4)
  ) u_tiny (
      .in_i (in_i[11:0]),
      .out_o(tiny_out_o),
      .sat_o(tiny_sat_o)
  );

endmodule
