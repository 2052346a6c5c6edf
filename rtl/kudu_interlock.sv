// kudu_interlock: quench and field-limit interlock on kudu_llrf's monitor port.
// Squares |u|^2 and |v|^2, checks limits and decay ratios over runs of samples
// and drives a latched trip, 4 cycles after the offending sample's valid.
module kudu_interlock
  import kudu_interlock_pkg::*;
#(
    parameter int unsigned DATA_W = 18
) (
    input  logic                         clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                         cfg_i,
    input  logic                         boundary_i,
    input  logic                         mon_valid_i,
    input  logic signed [    DATA_W-1:0] mon_u_i_i,
    input  logic signed [    DATA_W-1:0] mon_u_q_i,
    input  logic signed [    DATA_W-1:0] mon_v_i_i,
    input  logic signed [    DATA_W-1:0] mon_v_q_i,
    input  logic        [    IndexW-1:0] mon_index_i,
    input  logic        [           1:0] mon_phase_i,
    input  logic                         mon_first_i,
    input  logic                         clear_i,
    output logic                         trip_o,
    output cause_e                       trip_cause_o,
    output logic        [    IndexW-1:0] trip_index_o,
    output logic        [TripCountW-1:0] trip_count_o,
    output logic                         gone_o,
    output cfg_t                         cfg_active_o
);

  localparam logic [1:0] SinceMax = 2'(RatioSpacing);

  // ---------------------------------------------------------------------------
  // Active configuration: loaded at the boundary strobe and once after reset
  // ---------------------------------------------------------------------------
  logic loaded_q;
  cfg_t cfg_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      cfg_active_q <= '0;
    end else begin
      loaded_q <= 1'b1;
      if (boundary_i || !loaded_q) begin
        cfg_active_q <= cfg_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample order: restart (no predecessor) and spacing, formed at the valid
  // ---------------------------------------------------------------------------
  logic              has_prev_q;
  logic [IndexW-1:0] prev_index_q;
  logic [       1:0] since_q;  // cycles since the last valid, saturating
  logic              restart_c0;
  logic              spaced_c0;

  assign restart_c0 = mon_first_i || !has_prev_q || (mon_index_i != prev_index_q + IndexW'(1));
  assign spaced_c0  = (since_q == SinceMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_prev_q   <= 1'b0;
      prev_index_q <= '0;
      since_q      <= SinceMax;
    end else begin
      if (boundary_i) begin
        has_prev_q <= 1'b0;
      end else if (mon_valid_i) begin
        has_prev_q <= 1'b1;
      end
      if (mon_valid_i) begin
        prev_index_q <= mon_index_i;
        since_q      <= 2'd1;
      end else if (since_q != SinceMax) begin
        since_q <= since_q + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample pipeline c1..c3, beside the squares
  // ---------------------------------------------------------------------------
  localparam int unsigned Stages = 3;

  logic              valid_q  [Stages];
  logic              restart_q[Stages];
  logic              spaced_q [Stages];
  logic [IndexW-1:0] index_q  [Stages];
  logic [       1:0] phase_q  [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        valid_q[stage]   <= 1'b0;
        restart_q[stage] <= 1'b0;
        spaced_q[stage]  <= 1'b0;
        index_q[stage]   <= '0;
        phase_q[stage]   <= MonNone;
      end
    end else begin
      valid_q[0]   <= mon_valid_i;
      restart_q[0] <= restart_c0;
      spaced_q[0]  <= spaced_c0;
      index_q[0]   <= mon_index_i;
      phase_q[0]   <= mon_phase_i;
      for (int stage = 1; stage < Stages; stage++) begin
        valid_q[stage]   <= valid_q[stage-1];
        restart_q[stage] <= restart_q[stage-1];
        spaced_q[stage]  <= spaced_q[stage-1];
        index_q[stage]   <= index_q[stage-1];
        phase_q[stage]   <= phase_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Squared magnitudes (loaded in c2, used in c3) and ratio thresholds
  // ---------------------------------------------------------------------------
  logic [MagW-1:0] mag_u_sq;
  logic [MagW-1:0] mag_v_sq;
  logic [MagW-1:0] decay_thresh;
  logic [MagW-1:0] fall_thresh;

  kudu_interlock_square #(
      .DATA_W(DATA_W)
  ) u_square_u (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (mon_u_i_i),
      .im_i    (mon_u_q_i),
      .load_i  (valid_q[1]),
      .mag_sq_o(mag_u_sq)
  );

  kudu_interlock_square #(
      .DATA_W(DATA_W)
  ) u_square_v (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .re_i    (mon_v_i_i),
      .im_i    (mon_v_q_i),
      .load_i  (valid_q[1]),
      .mag_sq_o(mag_v_sq)
  );

  // Free running on the last loaded |v|^2: in a sample's compare cycle they
  // hold the previous sample's thresholds when the samples are spaced.
  kudu_interlock_ratio #(
      .MAG_W  (MagW),
      .RATIO_W(RatioW)
  ) u_ratio_decay (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ratio_i (cfg_active_q.decay_ratio),
      .mag_sq_i(mag_v_sq),
      .thresh_o(decay_thresh)
  );

  kudu_interlock_ratio #(
      .MAG_W  (MagW),
      .RATIO_W(RatioW)
  ) u_ratio_fall (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ratio_i (cfg_active_q.fall_ratio),
      .mag_sq_i(mag_v_sq),
      .thresh_o(fall_thresh)
  );

  // ---------------------------------------------------------------------------
  // Compare stage c3 and the trip latch
  // ---------------------------------------------------------------------------
  kudu_interlock_trip u_trip (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_active_q),
      .eval_i        (valid_q[2]),
      .restart_i     (restart_q[2]),
      .spaced_i      (spaced_q[2]),
      .index_i       (index_q[2]),
      .phase_i       (phase_q[2]),
      .mag_v_sq_i    (mag_v_sq),
      .mag_u_sq_i    (mag_u_sq),
      .decay_thresh_i(decay_thresh),
      .fall_thresh_i (fall_thresh),
      .clear_i       (clear_i),
      .trip_o        (trip_o),
      .cause_o       (trip_cause_o),
      .index_o       (trip_index_o),
      .count_o       (trip_count_o),
      .gone_o        (gone_o)
  );

  assign cfg_active_o = cfg_active_q;

  if (DATA_W != DataW) begin : g_bad_params
    $fatal(1, "kudu_interlock: DATA_W must be kudu_interlock_pkg::DataW (18)");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to TripLatency: no check below compares
  // with a cycle before a reset, however short.
  localparam int unsigned AgeW = $clog2(TripLatency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(TripLatency);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  // The active set changes only at the boundary strobe or in the first cycle
  // after reset.
  a_active_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q != '0) && !$stable(
      cfg_active_q
  ) |-> $past(
      boundary_i
  ) || !$past(
      loaded_q
  ));
  // A swap never meets a sample in flight (kudu_llrf's busy_o rises between pulses).
  a_boundary_between_samples :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    boundary_i |-> !mon_valid_i && !valid_q[0] && !valid_q[1] && !valid_q[2]);
  // The trip rises exactly TripLatency cycles after a sample's valid; the reset
  // clears the sample pipeline and the latch, so none rises in the first edges.
  a_trip_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (reset_age_q != '0) && $rose(
      trip_o
  ) |-> (reset_age_q == AgeFull) && $past(
      mon_valid_i, TripLatency
  ));
  a_monitor_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_i |-> !$isunknown(
      {mon_u_i_i, mon_u_q_i, mon_v_i_i, mon_v_q_i, mon_index_i, mon_phase_i, mon_first_i}
  ));
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mon_valid_i, boundary_i, clear_i}
  ));
`endif

endmodule
