// Exact accumulator of kudu_detune_est in two halves with a registered carry:
// the low half adds in the cycle of add_i, the high half with the carry in the
// next, so no add is wider than about half the sum. Adds may come back to back.
module kudu_detune_est_acc #(
    parameter int unsigned WIDTH = 54,
    parameter int unsigned LO_W  = 27
) (
    input  logic             clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // clear_i empties the sum before an add in the same cycle.
    input  logic             clear_i,
    input  logic             add_i,
    input  logic [WIDTH-1:0] op_i,
    // The sum of every add is on sum_o two cycles after its add_i.
    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned HiW = WIDTH - LO_W;

  logic [LO_W-1:0] lo_q;
  logic [ HiW-1:0] hi_q;
  logic [ HiW-1:0] hi_op_q;
  logic            carry_q;
  logic            hi_pend_q;
  logic [  LO_W:0] lo_sum;
  logic [LO_W-1:0] lo_base;

  assign lo_base = clear_i ? '0 : lo_q;
  assign lo_sum  = {1'b0, lo_base} + {1'b0, (add_i ? op_i[LO_W-1:0] : '0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_q      <= '0;
      hi_q      <= '0;
      hi_op_q   <= '0;
      carry_q   <= 1'b0;
      hi_pend_q <= 1'b0;
    end else begin
      if (clear_i || add_i) begin
        lo_q <= lo_sum[LO_W-1:0];
      end
      carry_q   <= add_i && lo_sum[LO_W];
      hi_op_q   <= add_i ? op_i[WIDTH-1:LO_W] : '0;
      hi_pend_q <= add_i;
      if (clear_i) begin
        hi_q <= '0;
      end else if (hi_pend_q) begin
        hi_q <= hi_q + hi_op_q + HiW'(carry_q);
      end
    end
  end

  assign sum_o = {hi_q, lo_q};

`ifndef SYNTHESIS
  // A clear never meets the high half of an add still on its way.
  a_clear_after_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !hi_pend_q);
`endif

  if (LO_W < 1 || LO_W >= WIDTH) begin : g_bad_params
    $fatal(1, "kudu_detune_est_acc: need 1 <= LO_W < WIDTH");
  end

endmodule
