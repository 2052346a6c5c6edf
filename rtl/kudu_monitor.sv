// Monitor port and pulse statistics: a registered per-sample stream of each
// pulse sample's drive, field, index and phase for companion blocks, and the
// per-pulse peaks of |u|^2 and |y|^2 and the emulator's saturation count.
module kudu_monitor #(
    parameter int unsigned DATA_W = 18
) (
    input  logic                                              clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                              busy_i,
    input  logic                                              dac_update_i,
    // The monitor reads only the fields that describe the sample itself.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kudu_pkg::sample_role_t                            upd_role_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed            [              DATA_W-1:0] u_re_i,
    input  logic signed            [              DATA_W-1:0] u_im_i,
    input  logic signed            [              DATA_W-1:0] y_re_i,
    input  logic signed            [              DATA_W-1:0] y_im_i,
    input  logic                                              emu_valid_i,
    input  logic                                              emu_state_sat_i,
    input  logic                                              emu_out_sat_i,
    output logic                                              mon_valid_o,
    output logic signed            [              DATA_W-1:0] mon_u_re_o,
    output logic signed            [              DATA_W-1:0] mon_u_im_o,
    output logic signed            [              DATA_W-1:0] mon_v_re_o,
    output logic signed            [              DATA_W-1:0] mon_v_im_o,
    output logic                   [kudu_pkg::SampleIdxW-1:0] mon_index_o,
    output logic                   [                     1:0] mon_phase_o,
    output logic                                              mon_first_o,
    output logic                                              mon_last_o,
    output logic                   [   kudu_pkg::PeakSqW-1:0] peak_drive_sq_o,
    output logic                   [   kudu_pkg::PeakSqW-1:0] peak_field_sq_o,
    output logic                   [                    15:0] emu_sat_count_o,
    output logic                                              emu_state_sat_o,
    output logic                                              emu_out_sat_o,
    output logic                                              idle_o
);

  localparam int unsigned IndexW = kudu_pkg::SampleIdxW;
  localparam int unsigned PeakSqW = kudu_pkg::PeakSqW;
  localparam int unsigned CountW = $bits(emu_sat_count_o);  // saturating, as the record's counts

  // ---------------------------------------------------------------------------
  // Squared magnitude: each square has LSB 2^-2(N-1); the peaks have LSB 2^-31,
  // so the sum is shifted by 2(N-1) - 31 (right by 3 at N = 18).
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdW = 2 * DATA_W;
  // (-2^(N-1))^2 is the largest square, so the sum of two fits 2N unsigned bits.
  localparam int unsigned SumW = 2 * DATA_W;
  localparam int SqShift = 2 * (DATA_W - 1) - 31;
  localparam logic [PeakSqW-1:0] PeakMax = '1;
  localparam logic [CountW-1:0] CountMax = '1;

  // Statistics schedule, in cycles after the DAC update: one square issued per
  // cycle into the shared multiplier (latency MulLatency), each pair summed
  // when its second square lands, each sum compared with its peak a cycle later.
  localparam int unsigned MulLatency = 2;
  localparam int unsigned StIssueUre = 0;
  localparam int unsigned StIssueUim = 1;
  localparam int unsigned StIssueYre = 2;
  localparam int unsigned StIssueYim = 3;
  localparam int unsigned StDrivePart = StIssueUre + MulLatency;
  localparam int unsigned StDriveSum = StIssueUim + MulLatency;
  localparam int unsigned StDrivePeak = StDriveSum + 1;
  localparam int unsigned StFieldPart = StIssueYre + MulLatency;
  localparam int unsigned StFieldSum = StIssueYim + MulLatency;
  localparam int unsigned StFieldPeak = StFieldSum + 1;
  localparam int unsigned StatStages = StFieldPeak + 1;

  function automatic logic [1:0] phase_code(input kudu_pkg::slope_sel_e slope);
    if (slope == kudu_pkg::SlopeFill) begin
      return kudu_pkg::MonFill;
    end
    if (slope == kudu_pkg::SlopeFlat) begin
      return kudu_pkg::MonFlattop;
    end
    return kudu_pkg::MonDecay;
  endfunction

  // A pulse sample's DAC update: a running, not aborted pulse's fill,
  // flattop or decay sample.
  logic pulse_update;
  logic busy_q;
  logic stats_clear;
  assign pulse_update = dac_update_i && upd_role_i.active;
  assign stats_clear  = busy_i && !busy_q;

  // ---------------------------------------------------------------------------
  // Monitor port registers: they hold between valids
  // ---------------------------------------------------------------------------
  logic                     mon_valid_q;
  logic signed [DATA_W-1:0] mon_u_re_q;
  logic signed [DATA_W-1:0] mon_u_im_q;
  logic signed [DATA_W-1:0] mon_v_re_q;
  logic signed [DATA_W-1:0] mon_v_im_q;
  logic        [IndexW-1:0] mon_index_q;
  logic        [       1:0] mon_phase_q;
  logic                     mon_first_q;
  logic                     mon_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_valid_q <= 1'b0;
      mon_u_re_q  <= '0;
      mon_u_im_q  <= '0;
      mon_v_re_q  <= '0;
      mon_v_im_q  <= '0;
      mon_index_q <= '0;
      mon_phase_q <= '0;
      mon_first_q <= 1'b0;
      mon_last_q  <= 1'b0;
    end else begin
      mon_valid_q <= pulse_update;
      if (pulse_update) begin
        mon_u_re_q  <= u_re_i;
        mon_u_im_q  <= u_im_i;
        mon_v_re_q  <= y_re_i;
        mon_v_im_q  <= y_im_i;
        mon_index_q <= upd_role_i.index;
        mon_phase_q <= phase_code(upd_role_i.slope);
        mon_first_q <= upd_role_i.first;
        mon_last_q  <= upd_role_i.last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Squares on one shared multiplier, from the monitor registers
  // ---------------------------------------------------------------------------
  logic        [StatStages-1:0] stat_q;
  logic signed [    DATA_W-1:0] square_op;
  logic signed [     ProdW-1:0] square;

  always_comb begin
    square_op = '0;
    if (stat_q[StIssueUre]) begin
      square_op = mon_u_re_q;
    end else if (stat_q[StIssueUim]) begin
      square_op = mon_u_im_q;
    end else if (stat_q[StIssueYre]) begin
      square_op = mon_v_re_q;
    end else if (stat_q[StIssueYim]) begin
      square_op = mon_v_im_q;
    end
  end

  kudu_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_square (
      .clk_i(clk_i),
      .a_i  (square_op),
      .b_i  (square_op),
      .p_o  (square)
  );

  // The sum of a pair of squares, scaled to the peaks' LSB and clipped. A
  // square is never negative, so its low SumW bits are its value.
  logic [SumW-1:0] square_part_q;
  // Bits below the peaks' LSB are dropped by the floor.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] pair_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PeakSqW-1:0] pair_scaled;

  assign pair_sum = square_part_q + $unsigned(square);

  if (SqShift >= 0) begin : g_scale_down
    localparam int unsigned ScaledW = SumW - SqShift;
    logic [ScaledW-1:0] shifted;
    assign shifted = pair_sum[SumW-1:SqShift];
    if (ScaledW > PeakSqW) begin : g_clip
      assign pair_scaled = (shifted[ScaledW-1:PeakSqW] != '0) ? PeakMax : shifted[PeakSqW-1:0];
    end else begin : g_fit
      assign pair_scaled = PeakSqW'(shifted);
    end
  end else begin : g_scale_up
    localparam int unsigned UpShift = -SqShift;
    localparam int unsigned ScaledW = SumW + UpShift;
    logic [ScaledW-1:0] shifted;
    assign shifted = {pair_sum, {UpShift{1'b0}}};
    if (ScaledW > PeakSqW) begin : g_clip
      assign pair_scaled = (shifted[ScaledW-1:PeakSqW] != '0) ? PeakMax : shifted[PeakSqW-1:0];
    end else begin : g_fit
      assign pair_scaled = PeakSqW'(shifted);
    end
  end

  // Datapath registers, qualified by the statistics schedule.
  logic [PeakSqW-1:0] drive_sq_q;
  logic [PeakSqW-1:0] field_sq_q;

  always_ff @(posedge clk_i) begin
    if (stat_q[StDrivePart] || stat_q[StFieldPart]) begin
      square_part_q <= $unsigned(square);
    end
    if (stat_q[StDriveSum]) begin
      drive_sq_q <= pair_scaled;
    end
    if (stat_q[StFieldSum]) begin
      field_sq_q <= pair_scaled;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse statistics
  // ---------------------------------------------------------------------------
  logic [PeakSqW-1:0] peak_drive_q;
  logic [PeakSqW-1:0] peak_field_q;
  logic [ CountW-1:0] emu_count_q;
  logic               emu_state_sat_q;
  logic               emu_out_sat_q;
  logic               emu_pending_q;  // a pulse sample's emulator result is due
  logic               emu_counted;

  // Each DAC update starts one emulator update, so a result pairs with the
  // update before it; only those of pulse samples count.
  assign emu_counted = emu_valid_i && emu_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      stat_q          <= '0;
      emu_pending_q   <= 1'b0;
      peak_drive_q    <= '0;
      peak_field_q    <= '0;
      emu_count_q     <= '0;
      emu_state_sat_q <= 1'b0;
      emu_out_sat_q   <= 1'b0;
    end else begin
      busy_q <= busy_i;
      stat_q <= {stat_q[StatStages-2:0], pulse_update};
      if (dac_update_i) begin
        emu_pending_q <= upd_role_i.active;
      end else if (emu_valid_i) begin
        emu_pending_q <= 1'b0;
      end
      // An accepted trigger clears the figures; the pulse's first sample
      // comes at least a sample tick later, so nothing of it is lost.
      if (stats_clear) begin
        peak_drive_q    <= '0;
        peak_field_q    <= '0;
        emu_count_q     <= '0;
        emu_state_sat_q <= 1'b0;
        emu_out_sat_q   <= 1'b0;
      end else begin
        if (stat_q[StDrivePeak] && (drive_sq_q > peak_drive_q)) begin
          peak_drive_q <= drive_sq_q;
        end
        if (stat_q[StFieldPeak] && (field_sq_q > peak_field_q)) begin
          peak_field_q <= field_sq_q;
        end
        if (emu_counted) begin
          if ((emu_state_sat_i || emu_out_sat_i) && (emu_count_q != CountMax)) begin
            emu_count_q <= emu_count_q + CountW'(1);
          end
          emu_state_sat_q <= emu_state_sat_q || emu_state_sat_i;
          emu_out_sat_q   <= emu_out_sat_q || emu_out_sat_i;
        end
      end
    end
  end

  assign mon_valid_o     = mon_valid_q;
  assign mon_u_re_o      = mon_u_re_q;
  assign mon_u_im_o      = mon_u_im_q;
  assign mon_v_re_o      = mon_v_re_q;
  assign mon_v_im_o      = mon_v_im_q;
  assign mon_index_o     = mon_index_q;
  assign mon_phase_o     = mon_phase_q;
  assign mon_first_o     = mon_first_q;
  assign mon_last_o      = mon_last_q;
  assign peak_drive_sq_o = peak_drive_q;
  assign peak_field_sq_o = peak_field_q;
  assign emu_sat_count_o = emu_count_q;
  assign emu_state_sat_o = emu_state_sat_q;
  assign emu_out_sat_o   = emu_out_sat_q;
  // A pulse sample arriving now counts as pending, so the drain never sees
  // the monitor idle in the cycle of the last update.
  assign idle_o          = !emu_pending_q && (stat_q == '0) && !pulse_update;

  // ---------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------
  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_monitor: DATA_W must lie in 16 .. 18");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  c_mon_last :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_o && mon_last_o);
  c_mon_peak_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (stat_q[StDriveSum] || stat_q[StFieldSum]) && (pair_scaled == PeakMax));
  c_mon_emu_count_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    emu_counted && (emu_state_sat_i || emu_out_sat_i) && (emu_count_q == CountMax));

  // One edge out of reset: no $past, $stable or |=> below reaches the cycle
  // before a reset, however short (the reset clears the stream and the
  // figures); the reset clears mon_valid_o, so none is due at the first edge.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // The stream: one cycle, the cycle after a pulse sample's DAC update.
  a_mon_valid_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_o |-> past_valid_q && $past(
      pulse_update
  ));
  a_mon_valid_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mon_valid_o |=> !past_valid_q || !mon_valid_o);
  a_mon_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pulse_update |=> !past_valid_q || ($stable(
      mon_u_re_o
  ) && $stable(
      mon_u_im_o
  ) && $stable(
      mon_v_re_o
  ) && $stable(
      mon_v_im_o
  ) && $stable(
      mon_index_o
  ) && $stable(
      mon_phase_o
  ) && $stable(
      mon_first_o
  ) && $stable(
      mon_last_o
  )));
  // Samples are far enough apart that the squares of one are done before the
  // next, and its emulator result has come back.
  a_stats_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pulse_update |-> (stat_q == '0));
  a_emu_result_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_update_i |-> !emu_pending_q);
  // Within a pulse the figures only grow, and the count never wraps.
  a_peaks_grow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stats_clear |=> !past_valid_q || ((peak_drive_sq_o >= $past(
      peak_drive_sq_o
  )) && (peak_field_sq_o >= $past(
      peak_field_sq_o
  )) && (emu_sat_count_o >= $past(
      emu_sat_count_o
  ))));
  a_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stats_clear |=> !past_valid_q || ((peak_drive_sq_o == '0) &&
                                                                             (peak_field_sq_o == '0) &&
                                                                             (emu_sat_count_o == '0) &&
                                                                             !emu_state_sat_o &&
                                                                             !emu_out_sat_o));
  // The count follows the sticky flags: a count without a flag is impossible.
  a_count_has_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (emu_sat_count_o != '0) |-> (emu_state_sat_o || emu_out_sat_o));
`endif

endmodule
