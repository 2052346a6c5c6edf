// Formal-only helper: the proof starts in reset. The initial value is the
// solver's first-cycle marker; this file is never synthesized or simulated.
module kudu_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // Every trace begins with reset asserted; later resets stay possible.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

endmodule
