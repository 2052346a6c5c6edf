// Front of kudu_detune_est: |v_k|^2 and w = v_k * conj(v_(k-L)) exactly on two
// shared multipliers, then the leading-one position and the normalised
// hyperbolic operands (m + 1, m - 1) of ln |v_k|^2.
module kudu_detune_est_front
  import kudu_detune_est_pkg::*;
(
    input  logic                    clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // start_i in c1; the operands are held stable from c1 to c3.
    input  logic                    start_i,
    input  logic signed [DataW-1:0] v_re_i,
    input  logic signed [DataW-1:0] v_im_i,
    input  logic signed [DataW-1:0] p_re_i,
    input  logic signed [DataW-1:0] p_im_i,
    // done_o in c8; every output holds until the next start.
    output logic                    done_o,
    output logic        [ MagW-1:0] mag_sq_o,
    output logic signed [ProdW-1:0] w_re_o,
    output logic signed [ProdW-1:0] w_im_o,
    output logic        [LeadW-1:0] lead_o,
    output logic signed [CordW-1:0] hyp_x_o,
    output logic signed [CordW-1:0] hyp_y_o
);

  // Schedule (start_i in c1): operand registers take the three product pairs
  // in c1, c2, c3; the products come out in c4, c5, c6. c4: |v|^2; c5: w_re and
  // the leading one; c6: w_im and the mantissa shift; c7: m + 1 and m - 1.
  localparam int unsigned Stages = 7;  // stage s of the valid chain is cycle c2 + s
  localparam int unsigned MulW = 2 * DataW;
  localparam int unsigned MantShift = CordFrac;  // mantissa m in [1, 2) at 2^38
  localparam logic signed [CordW-1:0] One = CordW'(1) <<< CordFrac;

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], start_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Operand registers and the two multipliers
  // ---------------------------------------------------------------------------
  logic signed [DataW-1:0] op_a0_q;
  logic signed [DataW-1:0] op_b0_q;
  logic signed [DataW-1:0] op_a1_q;
  logic signed [DataW-1:0] op_b1_q;
  logic signed [ MulW-1:0] prod0;
  logic signed [ MulW-1:0] prod1;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      op_a0_q <= v_re_i;
      op_b0_q <= v_re_i;
      op_a1_q <= v_im_i;
      op_b1_q <= v_im_i;
    end else if (stage_q[0]) begin
      op_a0_q <= v_re_i;
      op_b0_q <= p_re_i;
      op_a1_q <= v_im_i;
      op_b1_q <= p_im_i;
    end else if (stage_q[1]) begin
      op_a0_q <= v_im_i;
      op_b0_q <= p_re_i;
      op_a1_q <= v_re_i;
      op_b1_q <= p_im_i;
    end
  end

  kudu_mul #(
      .A_W(DataW),
      .B_W(DataW)
  ) u_mul0 (
      .clk_i(clk_i),
      .a_i  (op_a0_q),
      .b_i  (op_b0_q),
      .p_o  (prod0)
  );

  kudu_mul #(
      .A_W(DataW),
      .B_W(DataW)
  ) u_mul1 (
      .clk_i(clk_i),
      .a_i  (op_a1_q),
      .b_i  (op_b1_q),
      .p_o  (prod1)
  );

  // ---------------------------------------------------------------------------
  // Sums, leading one, mantissa
  // ---------------------------------------------------------------------------
  logic        [ MagW-1:0] mag_sq_q;
  logic signed [ProdW-1:0] w_re_q;
  logic signed [ProdW-1:0] w_im_q;
  logic        [LeadW-1:0] lead_q;
  logic signed [CordW-1:0] mant_q;
  logic signed [CordW-1:0] hyp_x_q;
  logic signed [CordW-1:0] hyp_y_q;
  logic        [LeadW-1:0] lead_pos;
  // Both squares are at most 2^34, so their sum fits MagW bits unsigned.
  logic        [ MagW-1:0] square_sum;

  assign square_sum = prod0 + prod1;

  // Highest set bit of |v|^2 (0 for a zero value, whose logarithm is not used).
  always_comb begin
    lead_pos = '0;
    for (int bit_idx = 0; bit_idx < MagW; bit_idx++) begin
      if (mag_sq_q[bit_idx]) begin
        lead_pos = LeadW'(bit_idx);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      mag_sq_q <= square_sum;
    end
    if (stage_q[3]) begin
      w_re_q <= ProdW'(prod0) + ProdW'(prod1);
      lead_q <= lead_pos;
    end
    if (stage_q[4]) begin
      w_im_q <= ProdW'(prod0) - ProdW'(prod1);
      mant_q <= CordW'(mag_sq_q) <<< (LeadW'(MantShift) - lead_q);
    end
    if (stage_q[5]) begin
      hyp_x_q <= mant_q + One;
      hyp_y_q <= mant_q - One;
    end
  end

  assign done_o   = stage_q[6];
  assign mag_sq_o = mag_sq_q;
  assign w_re_o   = w_re_q;
  assign w_im_o   = w_im_q;
  assign lead_o   = lead_q;
  assign hyp_x_o  = hyp_x_q;
  assign hyp_y_o  = hyp_y_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One sample at a time: a start finds the front idle.
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (stage_q == '0));
  // |v|^2 is at most 2^35.
  a_mag_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_q[2] |-> (square_sum <= 36'h8_0000_0000));
  // The mantissa is normalised to [1, 2) whenever |v|^2 is not zero.
  a_mant_normal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_q[5] && (mag_sq_q != '0)) |-> ((mant_q >= One) && (mant_q < (One <<< 1))));
`endif

endmodule
