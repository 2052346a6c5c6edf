// I/Q detector for four IF samples per IF period: (I, Q) from the newest two
// samples with signs chosen by the IF phase; registered output, latency 1.
module kudu_iq_detector #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     valid_i,
    input  logic signed [DATA_W-1:0] x_i,
    input  logic        [       1:0] phase_i,
    output logic                     valid_o,
    output logic signed [DATA_W-1:0] i_o,
    output logic signed [DATA_W-1:0] q_o
);

  localparam logic signed [DATA_W-1:0] MaxVal = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] MinVal = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic [1:0] PhaseCos = 2'd0;  // I = x_n,       Q = x_(n-1)
  localparam logic [1:0] PhaseNegSin = 2'd1;  // I = x_(n-1),   Q = -x_n
  localparam logic [1:0] PhaseNegCos = 2'd2;  // I = -x_n,      Q = -x_(n-1)
  localparam logic [1:0] PhaseSin = 2'd3;  // I = -x_(n-1),  Q = x_n

  // Negating the most negative code would wrap to itself; clip it to full scale.
  function automatic logic signed [DATA_W-1:0] neg_sat(input logic signed [DATA_W-1:0] value);
    return (value == MinVal) ? MaxVal : -value;
  endfunction

  // The history is state (the previous tick's sample, across pulses), so it is
  // reset to the zero the model starts from; the outputs are qualified by valid_o.
  logic signed [DATA_W-1:0] prev_q;
  logic                     valid_q;
  logic signed [DATA_W-1:0] i_q;
  logic signed [DATA_W-1:0] q_q;
  logic signed [DATA_W-1:0] i_d;
  logic signed [DATA_W-1:0] q_d;

  always_comb begin
    unique case (phase_i)
      PhaseCos: begin
        i_d = x_i;
        q_d = prev_q;
      end
      PhaseNegSin: begin
        i_d = prev_q;
        q_d = neg_sat(x_i);
      end
      PhaseNegCos: begin
        i_d = neg_sat(x_i);
        q_d = neg_sat(prev_q);
      end
      PhaseSin: begin
        i_d = neg_sat(prev_q);
        q_d = x_i;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        prev_q <= x_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      i_q <= i_d;
      q_q <= q_d;
    end
  end

  assign valid_o = valid_q;
  assign i_o = i_q;
  assign q_o = q_q;

  if (DATA_W < 2) begin : g_bad_params
    $fatal(1, "kudu_iq_detector: DATA_W must be at least 2");
  end

`ifndef SYNTHESIS
  // One edge out of reset: no $past or |=> below reaches the cycle before a
  // reset, however short; the reset clears valid_o, so none is due at the first edge.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_valid_latency_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> !past_valid_q || valid_o);
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> past_valid_q && $past(
      valid_i
  ));
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({x_i, phase_i}));
  // A negated output never shows the most negative code.
  a_negation_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && phase_i == PhaseNegCos |=> !past_valid_q || (i_o != MinVal && q_o != MinVal));
`endif

endmodule
