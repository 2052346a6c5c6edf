// kudu_lsq row datapath: a fixed microprogram of partial products on one shared
// 18x18 multiplier, forming the base functions, the two-product temporaries and
// the shifted addends that go to the accumulator file.
module kudu_lsq_mac
  import kudu_lsq_pkg::*;
#(
    parameter int unsigned POLY_ORDER = 2
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     row_start_i,
    input  logic                     row_first_i,
    input  logic        [IndexW-1:0] row_n_i,
    input  logic        [       3:0] row_shift_i,
    input  logic signed [ DataW-1:0] row_vr_i,
    input  logic signed [ DataW-1:0] row_vi_i,
    input  logic signed [ DataW-1:0] row_vpr_i,
    input  logic signed [ DataW-1:0] row_vpi_i,
    input  logic signed [ DataW-1:0] row_ur_i,
    input  logic signed [ DataW-1:0] row_ui_i,
    output logic                     clear_o,
    output logic                     add_valid_o,
    output logic        [AccIdW-1:0] add_dest_o,
    output logic        [  AccW-1:0] add_value_o,
    output logic                     add_cin_o,
    output logic                     running_o
);

  localparam int unsigned NumOps = num_ops(POLY_ORDER);
  localparam int unsigned StepW = $clog2(MaxOps + 1);

  typedef lsq_op_t [MaxOps-1:0] prog_t;

  // Arguments are small constants; only their low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lsq_op_t make_op(int unsigned src_a, int unsigned src_b, int unsigned shift,
                                      bit negate, bit acc_en, int unsigned acc_id, bit tmp_en,
                                      int unsigned tmp_id, bit tmp_first, bit w_en,
                                      int unsigned w_id);
    lsq_op_t op;
    op.src_a = SrcW_'(src_a);
    op.src_b = SrcW_'(src_b);
    op.ctl.valid = 1'b1;
    op.ctl.shift = 2'(shift);
    op.ctl.negate = negate;
    op.ctl.acc_en = acc_en;
    op.ctl.acc_id = AccIdW'(acc_id);
    op.ctl.tmp_en = tmp_en;
    op.ctl.tmp_id = 2'(tmp_id);
    op.ctl.tmp_first = tmp_first;
    op.ctl.w_en = w_en;
    op.ctl.w_id = 3'(w_id);
    return op;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned tmp_acc(int unsigned tmp_id);
    case (tmp_id)
      TmpP: return AccP;
      TmpQ: return AccQ;
      TmpR: return AccR;
      default: return AccX;
    endcase
  endfunction

  // The row's microprogram. Order keeps every operand ready: a temporary or a
  // base weight is usable four steps after its last product.
  function automatic prog_t build_prog(int unsigned order);
    prog_t prog;
    int unsigned step;
    prog = '0;
    step = 0;
    // Temporaries P, Q, R, X and their j = 0 sums.
    prog[step++] = make_op(SrcVpr, SrcVpr, 0, 0, 1, AccP, 1, TmpP, 1, 0, 0);
    prog[step++] = make_op(SrcVpi, SrcVpi, 0, 0, 1, AccP, 1, TmpP, 0, 0, 0);
    prog[step++] = make_op(SrcVpr, SrcUr, 0, 0, 1, AccQ, 1, TmpQ, 1, 0, 0);
    prog[step++] = make_op(SrcVpi, SrcUi, 0, 0, 1, AccQ, 1, TmpQ, 0, 0, 0);
    prog[step++] = make_op(SrcVpr, SrcUi, 0, 0, 1, AccR, 1, TmpR, 1, 0, 0);
    prog[step++] = make_op(SrcVpi, SrcUr, 0, 1, 1, AccR, 1, TmpR, 0, 0, 0);
    prog[step++] = make_op(SrcVpr, SrcVi, 0, 0, 1, AccX, 1, TmpX, 1, 0, 0);
    prog[step++] = make_op(SrcVpi, SrcVr, 0, 1, 1, AccX, 1, TmpX, 0, 0, 0);
    // W(1,1) = b1 * b1, which also gives b2.
    prog[step++] = make_op(SrcB1, SrcB1, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(1, 1));
    // Sums that need no weight.
    prog[step++] = make_op(SrcUr, SrcUr, 0, 0, 1, AccU, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcUi, SrcUi, 0, 0, 1, AccU, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcVpr, SrcVr, 0, 0, 1, AccS, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcVpi, SrcVi, 0, 0, 1, AccS, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcUr, SrcVr, 0, 0, 1, AccG, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcUi, SrcVi, 0, 0, 1, AccG, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcUr, SrcVi, 0, 0, 1, AccH, 0, 0, 0, 0, 0);
    prog[step++] = make_op(SrcUi, SrcVr, 0, 1, 1, AccH, 0, 0, 0, 0, 0);
    if (order >= 2) begin
      // W(1,2) = b1 * b2, which also gives b3; W(2,2).
      prog[step++] = make_op(SrcB1, SrcB2, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(1, 2));
      prog[step++] = make_op(SrcB2, SrcB2, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(2, 2));
    end
    for (int unsigned j = 1; j <= order; j++) begin
      for (int unsigned t = 0; t < NumTmp; t++) begin
        for (int unsigned ch = 0; ch < 3; ch++) begin
          prog[step++] =
              make_op(SrcTmp + 3 * t + ch, SrcB1 + j - 1, ch, 0, 1, tmp_acc(t) + j, 0, 0, 0, 0, 0);
        end
      end
      if (j == 1 && order >= 3) begin
        prog[step++] = make_op(SrcB1, SrcB3, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(1, 3));
        prog[step++] = make_op(SrcB2, SrcB3, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(2, 3));
        prog[step++] = make_op(SrcB3, SrcB3, 0, 0, 0, 0, 0, 0, 0, 1, pair_index(3, 3));
      end
    end
    for (int unsigned i = 1; i <= order; i++) begin
      for (int unsigned j = i; j <= order; j++) begin
        for (int unsigned cp = 0; cp < 3; cp++) begin
          for (int unsigned cw = 0; cw < 2; cw++) begin
            prog[
            step++
            ] = make_op(
                SrcTmp + 3 * TmpP + cp,
                SrcW + 2 * pair_index(
                    i, j
                ) + cw,
                cp + cw,
                0,
                1,
                AccPP + pair_index(
                    i, j
                ),
                0,
                0,
                0,
                0,
                0
            );
          end
        end
      end
    end
    return prog;
  endfunction

  localparam prog_t Prog = build_prog(POLY_ORDER);

  // Step sequencer.
  logic running_q;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step_now;
  logic issue;
  lsq_op_t op_now;

  assign issue = row_start_i || running_q;
  assign step_now = row_start_i ? '0 : step_q;
  assign op_now = issue ? Prog[step_now] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      step_q <= '0;
    end else if (issue) begin
      if (step_now == StepW'(NumOps - 1)) begin
        running_q <= 1'b0;
        step_q <= '0;
      end else begin
        running_q <= 1'b1;
        step_q <= step_now + StepW'(1);
      end
    end
  end

  // Base functions and weights. b1 is formed in the row's first step cycle.
  logic [BaseFrac-1:0] base_1_q;
  logic [BaseFrac-1:0] base_2_q;
  logic [BaseFrac-1:0] base_3_q;
  logic [WeightW-1:0] weight_q[NumPairs];
  logic signed [TempW-1:0] temp_q[NumTmp];
  logic [BaseFrac-1:0] base_1_next;
  logic [IndexW-1:0] span_max;
  logic [IndexW-1:0] n_clipped;
  logic [3:0] span_shift;

  assign span_shift = (row_shift_i > 4'(MaxShift)) ? 4'(MaxShift) : row_shift_i;
  assign span_max = (IndexW'(1) << span_shift) - IndexW'(1);
  assign n_clipped = (row_n_i > span_max) ? span_max : row_n_i;
  // n_clipped < 2^span_shift, so the shifted value stays below 2^17.
  /* verilator lint_off WIDTHTRUNC */
  assign base_1_next = BaseFrac'({n_clipped, 17'd0} >> span_shift);
  /* verilator lint_on WIDTHTRUNC */

  always_ff @(posedge clk_i) begin
    if (row_start_i) begin
      base_1_q <= base_1_next;
    end
  end

  // Operand select into the multiplier's operand registers.
  function automatic logic signed [DataW-1:0] chunk_of_temp(logic signed [TempW-1:0] value,
                                                            int unsigned chunk);
    case (chunk)
      0: return $signed({1'b0, value[16:0]});
      1: return $signed({1'b0, value[33:17]});
      default: return DataW'($signed(value[TempW-1:34]));
    endcase
  endfunction

  function automatic logic signed [DataW-1:0] chunk_of_weight(logic [WeightW-1:0] value,
                                                              int unsigned chunk);
    if (chunk == 0) return $signed({1'b0, value[16:0]});
    return $signed({1'b0, value[33:17]});
  endfunction

  logic signed [DataW-1:0] sources[NumSrc];

  always_comb begin
    sources[SrcVr]  = row_vr_i;
    sources[SrcVi]  = row_vi_i;
    sources[SrcVpr] = row_vpr_i;
    sources[SrcVpi] = row_vpi_i;
    sources[SrcUr]  = row_ur_i;
    sources[SrcUi]  = row_ui_i;
    sources[SrcB1]  = $signed({1'b0, base_1_q});
    sources[SrcB2]  = $signed({1'b0, base_2_q});
    sources[SrcB3]  = $signed({1'b0, base_3_q});
    for (int unsigned t = 0; t < NumTmp; t++) begin
      for (int unsigned ch = 0; ch < 3; ch++) begin
        sources[SrcTmp+3*t+ch] = chunk_of_temp(temp_q[t], ch);
      end
    end
    for (int unsigned w = 0; w < NumPairs; w++) begin
      for (int unsigned ch = 0; ch < 2; ch++) begin
        sources[SrcW+2*w+ch] = chunk_of_weight(weight_q[w], ch);
      end
    end
  end

  logic signed [DataW-1:0] operand_a_q;
  logic signed [DataW-1:0] operand_b_q;
  logic signed [ProdW-1:0] product;
  lsq_ctl_t op_mul_q;
  lsq_ctl_t op_mid_q;
  lsq_ctl_t op_out_q;

  always_ff @(posedge clk_i) begin
    operand_a_q <= sources[op_now.src_a];
    operand_b_q <= sources[op_now.src_b];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_mul_q <= '0;
      op_mid_q <= '0;
      op_out_q <= '0;
    end else begin
      op_mul_q <= op_now.ctl;
      op_mid_q <= op_mul_q;
      op_out_q <= op_mid_q;
    end
  end

  kudu_mul #(
      .A_W(DataW),
      .B_W(DataW)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (operand_a_q),
      .b_i  (operand_b_q),
      .p_o  (product)
  );

  // Product stage: temporaries, weights, and the shifted addend.
  logic signed [TempW-1:0] product_wide;
  logic signed [TempW-1:0] product_signed;
  logic signed [AccW-1:0] addend_wide;
  logic [AccW-1:0] addend_shifted;

  assign product_wide = TempW'(product);
  assign product_signed = op_out_q.negate ? -product_wide : product_wide;
  assign addend_wide = AccW'(product);
  assign addend_shifted = addend_wide <<< (BaseFrac * op_out_q.shift);

  always_ff @(posedge clk_i) begin
    if (op_out_q.valid && op_out_q.tmp_en) begin
      temp_q[op_out_q.tmp_id] <= op_out_q.tmp_first ? product_signed :
          temp_q[op_out_q.tmp_id] + product_signed;
    end
    if (op_out_q.valid && op_out_q.w_en) begin
      weight_q[op_out_q.w_id] <= WeightW'(product);
      if (op_out_q.w_id == 3'(pair_index(1, 1))) begin
        base_2_q <= product[WeightW-1:BaseFrac];
      end
      if (op_out_q.w_id == 3'(pair_index(1, 2))) begin
        base_3_q <= product[WeightW-1:BaseFrac];
      end
    end
    add_value_o <= op_out_q.negate ? ~addend_shifted : addend_shifted;
    add_dest_o  <= op_out_q.acc_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_o <= 1'b0;
      add_cin_o   <= 1'b0;
    end else begin
      add_valid_o <= op_out_q.valid && op_out_q.acc_en;
      add_cin_o   <= op_out_q.negate;
    end
  end

  assign clear_o   = row_start_i && row_first_i;
  assign running_o = issue || op_mul_q.valid || op_mid_q.valid || op_out_q.valid || add_valid_o;

`ifndef SYNTHESIS
  // A new row never starts while the previous one is still being issued.
  a_no_row_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_start_i |-> !running_q);
  // Weights are products of 17-bit base functions: below 2^34, never negative.
  a_weight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_out_q.valid && op_out_q.w_en) |-> (product[ProdW-1:WeightW] == '0));
  // The temporary adder never overflows its 37 bits.
  logic signed [TempW:0] temp_sum_check;
  assign temp_sum_check = (TempW + 1)'(temp_q[op_out_q.tmp_id]) + (TempW + 1)'(product_signed);
  a_temp_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_out_q.valid && op_out_q.tmp_en && !op_out_q.tmp_first) |->
                   (temp_sum_check[TempW] == temp_sum_check[TempW-1]));
`endif

  if (POLY_ORDER < 1 || POLY_ORDER > MaxOrder) begin : g_bad_order
    $fatal(1, "kudu_lsq_mac: POLY_ORDER must be 1 to 3");
  end

endmodule
