// Iterative vectoring CORDIC of kudu_detune_est: drives y to zero and
// accumulates the angle in z, 36 steps of a shift cycle and an add cycle each.
// Circular mode gives atan2(y, x); hyperbolic mode gives atanh(y / x).
module kudu_detune_est_cordic
  import kudu_detune_est_pkg::*;
#(
    parameter bit HYPERBOLIC = 1'b0
) (
    input  logic                    clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    start_i,
    input  logic signed [CordW-1:0] x_i,
    input  logic signed [CordW-1:0] y_i,
    output logic                    done_o,
    output logic signed [CordW-1:0] z_o
);

  // A 42-bit add behind a variable shifter does not fit one 2 ns cycle at the
  // slow corner, so each step has a shift cycle (operands shifted, direction and
  // angle registered) and an add cycle. start_i in cycle t: step s shifts in
  // t + 1 + 2s and adds in t + 2 + 2s; done_o and z_o come in t + 73.
  localparam int unsigned StepW = $clog2(CordSteps);
  localparam logic [StepW-1:0] LastStep = StepW'(CordSteps - 1);

  typedef enum logic {
    PhaseShift = 1'b0,
    PhaseAdd   = 1'b1
  } phase_e;

  function automatic logic [LeadW-1:0] step_shift(input logic [StepW-1:0] step);
    if (HYPERBOLIC) begin
      return HypShift[step];
    end
    return step;
  endfunction

  function automatic logic [CordW-1:0] step_angle(input logic [StepW-1:0] step);
    if (HYPERBOLIC) begin
      return AtanhTab[step];
    end
    return AtanTab[step];
  endfunction

  // a + b or a - b with one adder: the subtract's +1 rides in an extra low bit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CordW-1:0] add_sub(
      input logic signed [CordW-1:0] a, input logic signed [CordW-1:0] b, input logic sub);
    logic [CordW:0] sum_ext;
    sum_ext = {a, 1'b1} + {b ^ {CordW{sub}}, sub};
    return sum_ext[CordW:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic               run_q;
  phase_e             phase_q;
  logic   [StepW-1:0] step_q;
  logic               done_q;
  logic               last_add;

  assign last_add = run_q && (phase_q == PhaseAdd) && (step_q == LastStep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      phase_q <= PhaseShift;
      step_q  <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= last_add;
      if (start_i) begin
        run_q   <= 1'b1;
        phase_q <= PhaseShift;
        step_q  <= '0;
      end else if (run_q) begin
        if (phase_q == PhaseShift) begin
          phase_q <= PhaseAdd;
        end else begin
          phase_q <= PhaseShift;
          step_q  <= step_q + StepW'(1);
          if (last_add) begin
            run_q <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath: unreset, qualified by run_q
  // ---------------------------------------------------------------------------
  logic signed [CordW-1:0] x_q;
  logic signed [CordW-1:0] y_q;
  logic signed [CordW-1:0] z_q;
  logic signed [CordW-1:0] dx_q;  // y >>> shift, the x update's term
  logic signed [CordW-1:0] dy_q;  // x >>> shift, the y update's term
  logic signed [CordW-1:0] angle_q;
  logic                    y_neg_q;
  logic signed [CordW-1:0] z_out_q;
  logic signed [CordW-1:0] x_next;
  logic signed [CordW-1:0] y_next;
  logic signed [CordW-1:0] z_next;
  logic                    x_sub;

  // y < 0: circular x -= dx, hyperbolic x += dx; y += dy; z -= angle.
  assign x_sub  = HYPERBOLIC ? !y_neg_q : y_neg_q;
  assign x_next = add_sub(x_q, dx_q, x_sub);
  assign y_next = add_sub(y_q, dy_q, !y_neg_q);
  assign z_next = add_sub(z_q, angle_q, y_neg_q);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x_q <= x_i;
      y_q <= y_i;
      z_q <= '0;
    end else if (run_q && (phase_q == PhaseShift)) begin
      dx_q    <= y_q >>> step_shift(step_q);
      dy_q    <= x_q >>> step_shift(step_q);
      angle_q <= step_angle(step_q);
      y_neg_q <= y_q[CordW-1];
    end else if (run_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
    end
    if (last_add) begin
      z_out_q <= z_next;
    end
  end

  assign done_o = done_q;
  assign z_o    = z_out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic signed [CordW:0] x_exact;
  logic signed [CordW:0] y_exact;
  assign x_exact = x_sub ? (CordW + 1)'(x_q) - (CordW + 1)'(dx_q) :
                           (CordW + 1)'(x_q) + (CordW + 1)'(dx_q);
  assign y_exact = y_neg_q ? (CordW + 1)'(y_q) + (CordW + 1)'(dy_q) :
                             (CordW + 1)'(y_q) - (CordW + 1)'(dy_q);

  // A run is never restarted while it is going.
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q);
  // The 42-bit datapath never wraps.
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (run_q && (phase_q == PhaseAdd)) |->
      ((x_exact[CordW] == x_exact[CordW-1]) && (y_exact[CordW] == y_exact[CordW-1])));
  // Edges since the reset released, up to the run's length: a run that a
  // reset cuts off, however short the reset, is not due to finish.
  localparam int unsigned RunDelay = 2 * CordSteps + 1;
  localparam int unsigned AgeW = $clog2(RunDelay + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(RunDelay);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  // Fixed latency: done 73 cycles after the start.
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> ##RunDelay (done_o || (reset_age_q != AgeFull)));
  a_done_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o |=> (reset_age_q == '0) || !done_o);
`endif

endmodule
