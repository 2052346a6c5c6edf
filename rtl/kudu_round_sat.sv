// Round half up by SHIFT bits (add half an output LSB, shift right
// arithmetically), then saturate to OUT_W bits. Combinational.
module kudu_round_sat #(
    parameter int unsigned IN_W  = 37,
    parameter int unsigned SHIFT = 15,
    parameter int unsigned OUT_W = 18
) (
    input  logic signed [ IN_W-1:0] in_i,
    output logic signed [OUT_W-1:0] out_o,
    output logic                    sat_o
);

  // One extra bit so the rounding add never overflows.
  localparam int unsigned SumW = IN_W + 1;
  localparam int unsigned ShW = SumW - SHIFT;

  logic signed [SumW-1:0] widened;
  // The low SHIFT bits of the rounded sum are shifted out by design.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SumW-1:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ ShW-1:0] shifted;

  assign widened = {in_i[IN_W-1], in_i};

  if (SHIFT > 0) begin : g_round
    assign rounded = widened + (SumW'(1) <<< (SHIFT - 1));
  end else begin : g_no_round
    assign rounded = widened;
  end

  assign shifted = rounded[SumW-1:SHIFT];

  if (ShW > OUT_W) begin : g_sat
    localparam logic signed [OUT_W-1:0] MaxVal = {1'b0, {(OUT_W - 1) {1'b1}}};
    localparam logic signed [OUT_W-1:0] MinVal = {1'b1, {(OUT_W - 1) {1'b0}}};
    logic fits;
    // The value fits when every bit above the output's sign equals the sign.
    assign fits  = (shifted[ShW-1:OUT_W-1] == {(ShW - OUT_W + 1) {shifted[ShW-1]}});
    assign out_o = fits ? shifted[OUT_W-1:0] : (shifted[ShW-1] ? MinVal : MaxVal);
    assign sat_o = !fits;
  end else begin : g_extend
    assign out_o = OUT_W'(shifted);
    assign sat_o = 1'b0;
  end

  if (IN_W < 2 || SHIFT >= IN_W) begin : g_bad_params
    $fatal(1, "kudu_round_sat: need IN_W >= 2 and SHIFT < IN_W");
  end

endmodule
