// Two-flop synchronizer for asynchronous level inputs (trigger, interlock).
// Each bit is synchronized on its own; multi-bit values must be Gray or quasi-static.
module kudu_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // First stage may go metastable; the second gives it a full cycle to resolve.
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  if (WIDTH < 1) begin : g_bad_params
    $fatal(1, "kudu_sync: WIDTH must be at least 1");
  end

`ifndef SYNTHESIS
  // Two edges out of reset, the output is the input of two edges before.
  logic [1:0] armed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else begin
      armed_q <= {armed_q[0], 1'b1};
    end
  end
  a_two_flop_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q[1] |-> q_o == $past(d_i, 2));
`endif

endmodule
