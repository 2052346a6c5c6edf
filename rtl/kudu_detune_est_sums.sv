// Exact least-squares sums of kudu_detune_est: n, j, j^2, ln, j*ln, dw, j*dw and
// the window counts of one pulse. The j products share one multiplier (ln and
// dw split into 16-bit halves); the wide sums add in two halves.
module kudu_detune_est_sums
  import kudu_detune_est_pkg::*;
(
    input  logic                   clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // One sample: clear_i starts a pulse (sums emptied before this sample),
    // take_i fits it, masked_i and sat_i count it in the window.
    input  logic                   add_i,
    input  logic                   clear_i,
    input  logic                   take_i,
    input  logic                   masked_i,
    input  logic                   sat_i,
    input  logic        [  JW-1:0] j_i,
    input  logic        [ LnW-1:0] ln_i,
    input  logic signed [AngW-1:0] dw_i,
    // Settled 10 cycles after add_i.
    output sums_t                  sums_o
);

  // Schedule (add_i in cycle a): a + 1 count, j, ln and dw adds and the clear;
  // operand registers take j*j, j*ln_lo, j*ln_hi, j*dw_lo, j*dw_hi in a + 1 ..
  // a + 5; their products come in a + 4 .. a + 8 and add there.
  localparam int unsigned Issues = 5;
  localparam int unsigned Stages = Issues + 3;  // issue chain plus the multiplier
  localparam int unsigned MulInW = 18;
  localparam int unsigned MulW = 2 * MulInW;
  localparam int unsigned HalfW = 16;

  logic                     ctx_valid_q;
  logic                     ctx_clear_q;
  logic                     ctx_take_q;
  logic                     ctx_masked_q;
  logic                     ctx_sat_q;
  logic        [    JW-1:0] ctx_j_q;
  logic        [   LnW-1:0] ctx_ln_q;
  logic signed [  AngW-1:0] ctx_dw_q;
  logic        [Stages-1:0] stage_q;  // stage s is cycle a + 2 + s

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q  <= 1'b0;
      ctx_clear_q  <= 1'b0;
      ctx_take_q   <= 1'b0;
      ctx_masked_q <= 1'b0;
      ctx_sat_q    <= 1'b0;
      stage_q      <= '0;
    end else begin
      ctx_valid_q <= add_i;
      stage_q     <= {stage_q[Stages-2:0], ctx_valid_q};
      if (add_i) begin
        ctx_clear_q  <= clear_i;
        ctx_take_q   <= take_i;
        ctx_masked_q <= masked_i;
        ctx_sat_q    <= sat_i;
      end
    end
  end

  // Sample operands: datapath, qualified by ctx_valid_q and the stages.
  always_ff @(posedge clk_i) begin
    if (add_i) begin
      ctx_j_q  <= j_i;
      ctx_ln_q <= ln_i;
      ctx_dw_q <= dw_i;
    end
  end

  // ---------------------------------------------------------------------------
  // The j products
  // ---------------------------------------------------------------------------
  logic signed [MulInW-1:0] op_a_q;
  logic signed [MulInW-1:0] op_b_q;
  logic signed [  MulW-1:0] prod;

  always_ff @(posedge clk_i) begin
    op_a_q <= MulInW'(ctx_j_q);
    if (ctx_valid_q) begin
      op_b_q <= MulInW'(ctx_j_q);
    end else if (stage_q[0]) begin
      op_b_q <= MulInW'(ctx_ln_q[HalfW-1:0]);
    end else if (stage_q[1]) begin
      op_b_q <= MulInW'(ctx_ln_q[LnW-1:HalfW]);
    end else if (stage_q[2]) begin
      op_b_q <= MulInW'(ctx_dw_q[HalfW-1:0]);
    end else if (stage_q[3]) begin
      op_b_q <= MulInW'($signed(ctx_dw_q[AngW-1:HalfW]));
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
  // Counts and narrow sums (one add each)
  // ---------------------------------------------------------------------------
  logic [CountW-1:0] n_fit_q;
  logic [CountW-1:0] n_masked_q;
  logic [CountW-1:0] n_sat_q;
  logic [ SumJW-1:0] sum_j_q;
  logic [CountW-1:0] n_fit_base;
  logic [CountW-1:0] n_masked_base;
  logic [CountW-1:0] n_sat_base;
  logic [ SumJW-1:0] sum_j_base;

  assign n_fit_base    = ctx_clear_q ? '0 : n_fit_q;
  assign n_masked_base = ctx_clear_q ? '0 : n_masked_q;
  assign n_sat_base    = ctx_clear_q ? '0 : n_sat_q;
  assign sum_j_base    = ctx_clear_q ? '0 : sum_j_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_fit_q    <= '0;
      n_masked_q <= '0;
      n_sat_q    <= '0;
      sum_j_q    <= '0;
    end else if (ctx_valid_q) begin
      n_fit_q    <= n_fit_base + CountW'(ctx_take_q);
      n_masked_q <= n_masked_base + CountW'(ctx_masked_q);
      n_sat_q    <= n_sat_base + CountW'(ctx_sat_q);
      sum_j_q    <= sum_j_base + (ctx_take_q ? SumJW'(ctx_j_q) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Wide sums
  // ---------------------------------------------------------------------------
  logic              clear_wide;
  logic              add_first;
  logic              add_jj;
  logic              add_jl_lo;
  logic              add_jl_hi;
  logic              add_jd_lo;
  logic              add_jd_hi;
  logic [SumJJW-1:0] sum_jj;
  logic [ SumLW-1:0] sum_l;
  logic [SumJLW-1:0] sum_jl;
  logic [ SumDW-1:0] sum_d;
  logic [SumJDW-1:0] sum_jd;
  logic [SumJLW-1:0] jl_op;
  logic [SumJDW-1:0] jd_op;

  assign clear_wide = ctx_valid_q && ctx_clear_q;
  assign add_first  = ctx_valid_q && ctx_take_q;
  assign add_jj     = stage_q[2] && ctx_take_q;
  assign add_jl_lo  = stage_q[3] && ctx_take_q;
  assign add_jl_hi  = stage_q[4] && ctx_take_q;
  assign add_jd_lo  = stage_q[5] && ctx_take_q;
  assign add_jd_hi  = stage_q[6] && ctx_take_q;
  // The low halves' products are non-negative; the high half of dw is signed.
  assign jl_op      = add_jl_hi ? (SumJLW'(prod) << HalfW) : SumJLW'(prod);
  assign jd_op      = add_jd_hi ? (SumJDW'(prod) << HalfW) : SumJDW'(prod);

  kudu_detune_est_acc #(
      .WIDTH(SumJJW),
      .LO_W (18)
  ) u_acc_jj (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_wide),
      .add_i  (add_jj),
      .op_i   (SumJJW'(prod)),
      .sum_o  (sum_jj)
  );

  kudu_detune_est_acc #(
      .WIDTH(SumLW),
      .LO_W (22)
  ) u_acc_l (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_wide),
      .add_i  (add_first),
      .op_i   (SumLW'(ctx_ln_q)),
      .sum_o  (sum_l)
  );

  kudu_detune_est_acc #(
      .WIDTH(SumJLW),
      .LO_W (27)
  ) u_acc_jl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_wide),
      .add_i  (add_jl_lo || add_jl_hi),
      .op_i   (jl_op),
      .sum_o  (sum_jl)
  );

  kudu_detune_est_acc #(
      .WIDTH(SumDW),
      .LO_W (22)
  ) u_acc_d (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_wide),
      .add_i  (add_first),
      .op_i   (SumDW'(ctx_dw_q)),
      .sum_o  (sum_d)
  );

  kudu_detune_est_acc #(
      .WIDTH(SumJDW),
      .LO_W (28)
  ) u_acc_jd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_wide),
      .add_i  (add_jd_lo || add_jd_hi),
      .op_i   (jd_op),
      .sum_o  (sum_jd)
  );

  assign sums_o = '{
          n_fit: n_fit_q,
          n_masked: n_masked_q,
          n_sat: n_sat_q,
          sum_j: sum_j_q,
          sum_jj: sum_jj,
          sum_l: sum_l,
          sum_jl: sum_jl,
          sum_d: sum_d,
          sum_jd: sum_jd
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One sample at a time: the next add waits until the last one has settled.
  a_add_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    add_i |-> !ctx_valid_q && (stage_q == '0));
  // The window never holds more than MaxWindow samples, so no count wraps.
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_valid_q |-> (n_fit_base < CountW'(MaxWindow)) && (n_masked_base < CountW'(MaxWindow)) &&
                    (n_sat_base < CountW'(MaxWindow)));
`endif

endmodule
