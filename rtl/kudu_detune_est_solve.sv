// Per-pulse solve of kudu_detune_est: the determinants D, -N_l, N_d, N_b of the
// least-squares lines from the exact sums, on one multiplier over 17-bit limbs
// into a column accumulator, then three rounded quotients by D.
module kudu_detune_est_solve
  import kudu_detune_est_pkg::*;
(
    input  logic                   clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                   start_i,
    // The window counts ride in the record beside the solve, not through it.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sums_t                  sums_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   busy_o,
    output logic                   done_o,
    output logic                   fit_ok_o,
    output logic signed [AngW-1:0] w_half_t_o,
    output logic signed [AngW-1:0] dw_start_o,
    output logic signed [AngW-1:0] dw_slope_o,
    output logic                   wh_sat_o,
    output logic                   start_sat_o,
    output logic                   slope_sat_o
);

  // ---------------------------------------------------------------------------
  // Operands and limbs
  // ---------------------------------------------------------------------------
  // Every sum is held in 69 bits (three unsigned 17-bit limbs and a signed
  // 18-bit top limb). An operand of K limbs uses limbs 0 .. K-1, the last one
  // signed: enough for each sum's range (section 5 of the specification).
  localparam int unsigned LimbW = 17;
  localparam int unsigned MulInW = LimbW + 1;
  localparam int unsigned MulW = 2 * MulInW;
  localparam int unsigned OpW = 3 * LimbW + MulInW;
  localparam int unsigned Ops = 7;
  localparam int unsigned AccW = 42;  // column sums: at most 5 products of 35 bits and a carry
  localparam int unsigned Cols = 5;  // result columns 0 .. 4
  localparam int unsigned ResW = Cols * LimbW;  // the largest numerator |N_b| < 2^79
  localparam int unsigned DenW = 48;  // D < 2^48
  localparam int unsigned NumW = 81;  // dividends: -N_l * 2^7, N_d * 2^12, N_b
  localparam int unsigned WhShift = 7;  // ln LSB 2^-26 to E format, halved
  localparam int unsigned SlopeShift = 12;  // E format to the slope's LSB 2^-46
  localparam int unsigned Exprs = 4;
  localparam int unsigned MacLen = 44;
  localparam int unsigned PcW = $clog2(MacLen);
  localparam int unsigned MulLatency = 3;  // operand register and kudu_mul

  localparam logic [2:0] OpN = 3'd0;
  localparam logic [2:0] OpSj = 3'd1;
  localparam logic [2:0] OpSjj = 3'd2;
  localparam logic [2:0] OpSl = 3'd3;
  localparam logic [2:0] OpSjl = 3'd4;
  localparam logic [2:0] OpSd = 3'd5;
  localparam logic [2:0] OpSjd = 3'd6;

  localparam logic [1:0] ExprD = 2'd0;  // D = n S_jj - S_j^2
  localparam logic [1:0] ExprMl = 2'd1;  // -N_l = S_j S_l - n S_jl
  localparam logic [1:0] ExprNd = 2'd2;  // N_d = n S_jd - S_j S_d
  localparam logic [1:0] ExprNb = 2'd3;  // N_b = S_jj S_d - S_j S_jd

  // One multiply-accumulate of the program.
  typedef struct packed {
    logic [2:0] op_a;
    logic [1:0] limb_a;
    logic       top_a;    // limb_a is the operand's signed top limb
    logic [2:0] op_b;
    logic [1:0] limb_b;
    logic       top_b;
    logic       neg;      // subtract the product
    logic       first;    // first product of an expression: the accumulator restarts
    logic       new_col;  // first product of a later column: emit a limb, shift
    logic       last;     // last product of an expression: flush after it
    logic [1:0] expr;
  } mac_t;

  localparam int unsigned MacBits = $bits(mac_t);
  typedef logic [MacLen*MacBits-1:0] mac_prog_t;

  // The program, column by column: for each expression A*B - U*V, every limb
  // pair (i, c - i) of A*B and then of U*V in column c.
  function automatic mac_prog_t build_program();
    int unsigned limbs[Ops] = '{1, 2, 3, 3, 4, 3, 4};
    logic [2:0] ex_a[Exprs] = '{OpN, OpSj, OpN, OpSjj};
    logic [2:0] ex_b[Exprs] = '{OpSjj, OpSl, OpSjd, OpSd};
    logic [2:0] ex_u[Exprs] = '{OpSj, OpN, OpSj, OpSj};
    logic [2:0] ex_v[Exprs] = '{OpSj, OpSjl, OpSd, OpSjd};
    mac_prog_t prog;
    int idx;
    prog = '0;
    idx  = 0;
    for (int expr = 0; expr < Exprs; expr++) begin
      int ka;
      int kb;
      int ku;
      int kv;
      int col_max;
      ka = int'(limbs[ex_a[expr]]);
      kb = int'(limbs[ex_b[expr]]);
      ku = int'(limbs[ex_u[expr]]);
      kv = int'(limbs[ex_v[expr]]);
      col_max = ((ka + kb) > (ku + kv)) ? (ka + kb - 2) : (ku + kv - 2);
      for (int col = 0; col <= col_max; col++) begin
        logic col_open;
        col_open = 1'b1;
        for (int term = 0; term < 2; term++) begin
          int k1;
          int k2;
          logic [2:0] o1;
          logic [2:0] o2;
          k1 = (term == 0) ? ka : ku;
          k2 = (term == 0) ? kb : kv;
          o1 = (term == 0) ? ex_a[expr] : ex_u[expr];
          o2 = (term == 0) ? ex_b[expr] : ex_v[expr];
          for (int limb = 0; limb < k1; limb++) begin
            if ((col - limb >= 0) && (col - limb < k2) && (idx < MacLen)) begin
              mac_t step;
              step.op_a = o1;
              step.limb_a = 2'(limb);
              step.top_a = (limb == k1 - 1);
              step.op_b = o2;
              step.limb_b = 2'(col - limb);
              step.top_b = (col - limb == k2 - 1);
              step.neg = (term == 1);
              step.first = col_open && (col == 0);
              step.new_col = col_open && (col != 0);
              step.last = 1'b0;
              step.expr = 2'(expr);
              prog[idx*MacBits+:MacBits] = step;
              col_open = 1'b0;
              idx++;
            end
          end
        end
      end
      if (idx > 0) begin
        mac_t closing;
        closing = prog[(idx-1)*MacBits+:MacBits];
        closing.last = 1'b1;
        prog[(idx-1)*MacBits+:MacBits] = closing;
      end
    end
    return prog;
  endfunction

  localparam mac_prog_t Program = build_program();

  function automatic logic signed [MulInW-1:0] limb_of(input logic signed [OpW-1:0] value,
                                                       input logic [1:0] idx, input logic top);
    logic [MulInW-1:0] raw;
    raw = value[LimbW*idx+:MulInW];
    return top ? $signed(raw) : $signed({1'b0, raw[LimbW-1:0]});
  endfunction

  // a + b or a - b with one adder: the subtract's +1 rides in an extra low bit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [AccW-1:0] add_sub(
      input logic signed [AccW-1:0] a, input logic signed [AccW-1:0] b, input logic sub);
    logic [AccW:0] sum_ext;
    sum_ext = {a, 1'b1} + {b ^ {AccW{sub}}, sub};
    return sum_ext[AccW:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    StIdle  = 3'd0,
    StMac   = 3'd1,
    StDivWh = 3'd2,
    StDivSl = 3'd3,
    StDivSt = 3'd4,
    StDone  = 3'd5
  } state_e;

  state_e                                state_q;
  logic                                  issue_q;
  logic        [       PcW-1:0]          pc_q;
  logic                                  div_start_q;
  logic                                  div_busy;
  logic                                  div_done;
  logic signed [      AngW-1:0]          div_quo;
  logic                                  div_sat;
  logic                                  fit_ok_q;
  logic                                  done_q;
  logic        [     Exprs-1:0]          flushed_q;

  // Packed arrays: registers, never a memory.
  logic        [       Ops-1:0][OpW-1:0] ops_q;
  logic signed [    MulInW-1:0]          op_a_q;
  logic signed [    MulInW-1:0]          op_b_q;
  logic signed [      MulW-1:0]          prod;
  mac_t        [MulLatency-1:0]          ctl_q;
  logic        [MulLatency-1:0]          ctl_valid_q;
  mac_t                                  entry;

  assign entry = Program[pc_q*MacBits+:MacBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      issue_q     <= 1'b0;
      pc_q        <= '0;
      div_start_q <= 1'b0;
      fit_ok_q    <= 1'b0;
      done_q      <= 1'b0;
      ctl_valid_q <= '0;
    end else begin
      done_q      <= 1'b0;
      div_start_q <= 1'b0;
      ctl_valid_q <= {ctl_valid_q[MulLatency-2:0], issue_q};
      if (issue_q) begin
        pc_q <= pc_q + PcW'(1);
        if (pc_q == PcW'(MacLen - 1)) begin
          issue_q <= 1'b0;
        end
      end
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q  <= StMac;
            issue_q  <= 1'b1;
            pc_q     <= '0;
            fit_ok_q <= (sums_i.n_fit >= CountW'(2));
          end
        end
        StMac: begin
          if (flushed_q[ExprNb]) begin
            state_q     <= StDivWh;
            div_start_q <= 1'b1;
          end
        end
        StDivWh, StDivSl: begin
          if (div_done) begin
            state_q     <= (state_q == StDivWh) ? StDivSl : StDivSt;
            div_start_q <= 1'b1;
          end
        end
        StDivSt: begin
          if (div_done) begin
            state_q <= StDone;
          end
        end
        default: begin
          state_q <= StIdle;
          done_q  <= 1'b1;
        end
      endcase
    end
  end

  // Operands: datapath, taken at the start.
  always_ff @(posedge clk_i) begin
    if ((state_q == StIdle) && start_i) begin
      ops_q[OpN]   <= OpW'(sums_i.n_fit);
      ops_q[OpSj]  <= OpW'(sums_i.sum_j);
      ops_q[OpSjj] <= OpW'(sums_i.sum_jj);
      ops_q[OpSl]  <= OpW'(sums_i.sum_l);
      ops_q[OpSjl] <= OpW'(sums_i.sum_jl);
      ops_q[OpSd]  <= OpW'(sums_i.sum_d);
      ops_q[OpSjd] <= OpW'(sums_i.sum_jd);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: one limb product per cycle
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      op_a_q <= limb_of(ops_q[entry.op_a], entry.limb_a, entry.top_a);
      op_b_q <= limb_of(ops_q[entry.op_b], entry.limb_b, entry.top_b);
    end
    ctl_q[0] <= entry;
    for (int stage = 1; stage < MulLatency; stage++) begin
      ctl_q[stage] <= ctl_q[stage-1];
    end
  end

  kudu_mul #(
      .A_W(MulInW),
      .B_W(MulInW)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (op_a_q),
      .b_i  (op_b_q),
      .p_o  (prod)
  );

  // ---------------------------------------------------------------------------
  // Column accumulator and the expression results
  // ---------------------------------------------------------------------------
  // The accumulator uses the flags of its program entry, not the operands.
  /* verilator lint_off UNUSEDSIGNAL */
  mac_t                                    acc_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    acc_valid;
  logic signed [      AccW-1:0]            acc_q;
  logic signed [      AccW-1:0]            acc_base;
  logic signed [      AccW-1:0]            acc_carry;  // the column sum moved to the next column
  logic        [           2:0]            col_q;
  logic        [           1:0]            expr_q;
  logic        [      Cols-1:0][LimbW-1:0] limbs_q;
  logic                                    flush_q;
  logic        [     Exprs-1:0][ ResW-1:0] res_q;
  logic        [Cols*LimbW-1:0]            low_limbs;
  logic        [      ResW-1:0]            low_mask;
  logic signed [      ResW-1:0]            flush_value;

  assign acc_ctl   = ctl_q[MulLatency-1];
  assign acc_valid = ctl_valid_q[MulLatency-1];
  assign acc_carry = acc_q >>> LimbW;
  assign acc_base  = acc_ctl.first ? '0 : (acc_ctl.new_col ? acc_carry : acc_q);

  assign low_limbs = limbs_q;
  // Limbs below the flushed column, then the whole signed accumulator above them.
  assign low_mask    = (ResW'(1) << (LimbW * col_q)) - ResW'(1);
  assign flush_value = (ResW'(acc_q) <<< (LimbW * col_q)) | (low_limbs & low_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q     <= '0;
      expr_q    <= '0;
      flush_q   <= 1'b0;
      flushed_q <= '0;
    end else begin
      flush_q <= acc_valid && acc_ctl.last;
      if ((state_q == StIdle) && start_i) begin
        flushed_q <= '0;
      end else if (flush_q) begin
        flushed_q[expr_q] <= 1'b1;
      end
      if (acc_valid) begin
        if (acc_ctl.first) begin
          col_q  <= '0;
          expr_q <= acc_ctl.expr;
        end else if (acc_ctl.new_col) begin
          col_q <= col_q + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid) begin
      acc_q <= add_sub(acc_base, AccW'(prod), acc_ctl.neg);
      for (int col = 0; col < Cols; col++) begin
        if (acc_ctl.new_col && !acc_ctl.first && (col_q == 3'(col))) begin
          limbs_q[col] <= acc_q[LimbW-1:0];
        end
      end
    end
    // The flush reads the accumulator before the next expression's first product.
    for (int expr = 0; expr < Exprs; expr++) begin
      if (flush_q && (expr_q == 2'(expr))) begin
        res_q[expr] <= flush_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rounded quotients by D
  // ---------------------------------------------------------------------------
  logic signed [NumW-1:0] div_num;
  logic        [DenW-1:0] div_den;
  logic signed [AngW-1:0] wh_q;
  logic signed [AngW-1:0] slope_q;
  logic signed [AngW-1:0] dstart_q;
  logic                   wh_sat_q;
  logic                   slope_sat_q;
  logic                   dstart_sat_q;

  assign div_den = DenW'(res_q[ExprD]);
  always_comb begin
    case (state_q)
      StDivWh: div_num = NumW'(res_q[ExprMl]) <<< WhShift;
      StDivSl: div_num = NumW'(res_q[ExprNd]) <<< SlopeShift;
      default: div_num = NumW'(res_q[ExprNb]);
    endcase
  end

  kudu_detune_est_div #(
      .NUM_W(NumW),
      .DEN_W(DenW),
      .QUO_W(AngW)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(div_start_q),
      .num_i  (div_num),
      .den_i  (div_den),
      .busy_o (div_busy),
      .done_o (div_done),
      .quo_o  (div_quo),
      .sat_o  (div_sat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wh_q         <= '0;
      slope_q      <= '0;
      dstart_q     <= '0;
      wh_sat_q     <= 1'b0;
      slope_sat_q  <= 1'b0;
      dstart_sat_q <= 1'b0;
    end else if (div_done) begin
      // Fewer than two samples leave D = 0: the estimates read zero.
      case (state_q)
        StDivWh: begin
          wh_q     <= fit_ok_q ? div_quo : '0;
          wh_sat_q <= fit_ok_q && div_sat;
        end
        StDivSl: begin
          slope_q     <= fit_ok_q ? div_quo : '0;
          slope_sat_q <= fit_ok_q && div_sat;
        end
        default: begin
          dstart_q     <= fit_ok_q ? div_quo : '0;
          dstart_sat_q <= fit_ok_q && div_sat;
        end
      endcase
    end
  end

  assign busy_o      = (state_q != StIdle);
  assign done_o      = done_q;
  assign fit_ok_o    = fit_ok_q;
  assign w_half_t_o  = wh_q;
  assign dw_start_o  = dstart_q;
  assign dw_slope_o  = slope_q;
  assign wh_sat_o    = wh_sat_q;
  assign start_sat_o = dstart_sat_q;
  assign slope_sat_o = slope_sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A value fits a signed field of bits + 1 bits when all bits above are its sign.
  function automatic logic num_fits(input logic signed [ResW-1:0] value, input int bits);
    logic signed [ResW-1:0] top;
    top = value >>> bits;
    return (top == '0) || (top == '1);
  endfunction

  logic signed [AccW:0] acc_exact;
  assign acc_exact = acc_ctl.neg ? (AccW + 1)'(acc_base) - (AccW + 1)'(prod) :
                                   (AccW + 1)'(acc_base) + (AccW + 1)'(prod);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == StIdle));
  // The column accumulator never wraps.
  a_acc_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_valid |-> (acc_exact[AccW] == acc_exact[AccW-1]));
  // D is non-negative and below 2^48 (the divisor's width).
  a_den_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StDivWh) |-> (res_q[ExprD] < (ResW'(1) << DenW)));
  // Each numerator's dividend fits the divider.
  a_num_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StDivWh) |-> num_fits(
      res_q[ExprMl], NumW - 1 - WhShift
  ) && num_fits(
      res_q[ExprNd], NumW - 1 - SlopeShift
  ) && num_fits(
      res_q[ExprNb], NumW - 1
  ));
  a_div_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start_q |-> !div_busy);
  // The program is issued whole: the last entry closes the last expression.
  a_program_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_q && (pc_q == PcW'(MacLen - 1))) |-> (entry.last && (entry.expr == ExprNb)));
`endif

endmodule
