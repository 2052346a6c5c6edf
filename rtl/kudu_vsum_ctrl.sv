// Vector-sum control: IF phase counter on the strobe, the active calibration
// set (copied from the shadow set at the boundary strobe only), enable gating.
module kudu_vsum_ctrl
  import kudu_vsum_pkg::*;
(
    input  logic                             clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             strobe_i,
    input  logic                             boundary_i,
    input  vsum_cfg_t                        cfg_i,
    output logic      [      1:0]            phase_o,
    output logic      [      1:0]            sample_phase_o,
    output vsum_cfg_t                        active_o,
    output logic      [NumCh-1:0][CoefW-1:0] coef_re_o,
    output logic      [NumCh-1:0][CoefW-1:0] coef_im_o,
    output logic      [ OffW-1:0]            offset_re_o,
    output logic      [ OffW-1:0]            offset_im_o
);

  // Sample n has IF phase n mod 4 counted from the first strobe after reset,
  // the rule of the controller's sample timer, so both agree out of one reset.
  localparam logic [1:0] FirstPhase = 2'd0;

  logic      [1:0] phase_q;
  logic      [1:0] sample_phase_q;
  vsum_cfg_t       active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= FirstPhase;
      sample_phase_q <= FirstPhase;
    end else if (strobe_i) begin
      phase_q        <= phase_q + 2'd1;
      sample_phase_q <= phase_q;
    end
  end

  // The active set is reset to all channels off and zero offset, so the sum is
  // zero until the host's first set lands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (boundary_i) begin
      active_q <= cfg_i;
    end
  end

  // A disabled channel gets a zero coefficient, so the datapath needs no
  // enable select anywhere behind the operand chains.
  always_comb begin
    for (int ch = 0; ch < NumCh; ch++) begin
      coef_re_o[ch] = active_q.ch_en[ch] ? active_q.coef[ch].re : '0;
      coef_im_o[ch] = active_q.ch_en[ch] ? active_q.coef[ch].im : '0;
    end
  end

  assign phase_o = phase_q;
  assign sample_phase_o = sample_phase_q;
  assign active_o = active_q;
  assign offset_re_o = active_q.offset_re;
  assign offset_im_o = active_q.offset_im;

`ifndef SYNTHESIS
  // Strobes at least MinStrobeGap cycles apart: the operand chains and the
  // monitor copy of the detector outputs rely on it.
  localparam int unsigned GapW = $clog2(MinStrobeGap + 1);
  logic [GapW-1:0] since_strobe_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_strobe_q <= GapW'(MinStrobeGap);
    end else if (strobe_i) begin
      since_strobe_q <= GapW'(1);
    end else if (since_strobe_q != GapW'(MinStrobeGap)) begin
      since_strobe_q <= since_strobe_q + GapW'(1);
    end
  end
  // One edge out of reset: no check below compares with, or waits across, a
  // cycle before a reset, however short.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_strobe_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    strobe_i |-> since_strobe_q == GapW'(MinStrobeGap));
  a_cfg_known_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary_i |-> !$isunknown(cfg_i));
  // The active set changes only in the cycle after a boundary, and then to the shadow set.
  a_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && active_q != $past(
      active_q
  ) |-> $past(
      boundary_i
  ));
  a_active_takes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    boundary_i |=> !past_valid_q || active_q == $past(
      cfg_i
  ));
  a_phase_only_at_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && phase_q != $past(
      phase_q
  ) |-> $past(
      strobe_i
  ));
`endif

endmodule
