// Trip decision of kudu_interlock: per-sample hits of the four causes, run
// counters, the latched trip with cause and sample index, the quiet timer and clear.
module kudu_interlock_trip
  import kudu_interlock_pkg::*;
(
    input  logic                    clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // The ratio thresholds are applied upstream, in the ratio units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    eval_i,
    input  logic                    restart_i,
    input  logic                    spaced_i,
    input  logic   [    IndexW-1:0] index_i,
    input  logic   [           1:0] phase_i,
    input  logic   [      MagW-1:0] mag_v_sq_i,
    input  logic   [      MagW-1:0] mag_u_sq_i,
    input  logic   [      MagW-1:0] decay_thresh_i,
    input  logic   [      MagW-1:0] fall_thresh_i,
    input  logic                    clear_i,
    output logic                    trip_o,
    output cause_e                  cause_o,
    output logic   [    IndexW-1:0] index_o,
    output logic   [TripCountW-1:0] count_o,
    output logic                    gone_o
);

  localparam logic [CountW-1:0] RunMax = {CountW{1'b1}};
  localparam logic [QuietW-1:0] QuietMax = {QuietW{1'b1}};
  localparam logic [TripCountW-1:0] TripCountMax = {TripCountW{1'b1}};

  // Run state per cause, in cause order.
  typedef enum int unsigned {
    RunField = 0,
    RunDrive = 1,
    RunDecay = 2,
    RunFall  = 3
  } run_idx_e;
  localparam int unsigned NumCauses = 4;

  logic [CountW-1:0] run_q[NumCauses];
  logic [CountW-1:0] run_base[NumCauses];
  logic [CountW-1:0] run_need[NumCauses];
  logic [NumCauses-1:0] hit;
  logic [NumCauses-1:0] fire;
  logic prev_above_floor_q;  // |v_(k-1)|^2 at or above the ratio floor
  logic ratio_ok;
  logic fill_or_flat;

  logic trip_q;
  cause_e cause_q;
  logic [IndexW-1:0] index_q;
  logic [TripCountW-1:0] count_q;
  logic [QuietW-1:0] quiet_q;

  logic set;
  cause_e set_cause;
  logic gone;
  logic release_trip;
  logic latch_trip;
  logic latched_hit;
  logic [QuietW-1:0] quiet_need;

  // ---------------------------------------------------------------------------
  // Hits: the per-sample conditions, exact compares of squared magnitudes
  // ---------------------------------------------------------------------------
  assign ratio_ok = !restart_i && spaced_i && prev_above_floor_q;
  assign fill_or_flat = (phase_i == MonFill) || (phase_i == MonFlattop);

  always_comb begin
    hit[RunField] = cfg_i.field_en && (mag_v_sq_i >= cfg_i.field_lim_sq);
    hit[RunDrive] = cfg_i.drive_en && (mag_u_sq_i >= cfg_i.drive_lim_sq);
    // P_v(k) < ceil(R * P_v(k-1) / 2^18) is the cross-multiplied ratio check.
    hit[RunDecay] = cfg_i.decay_en && (phase_i == MonDecay) && ratio_ok &&
        (mag_v_sq_i < decay_thresh_i);
    hit[RunFall] = cfg_i.fall_en && fill_or_flat && ratio_ok &&
        (mag_u_sq_i >= cfg_i.fall_drive_sq) && (mag_v_sq_i < fall_thresh_i);
  end

  // A count of zero acts as one.
  always_comb begin
    run_need[RunField] = (cfg_i.field_count == '0) ? CountW'(1) : cfg_i.field_count;
    run_need[RunDrive] = (cfg_i.drive_count == '0) ? CountW'(1) : cfg_i.drive_count;
    run_need[RunDecay] = (cfg_i.decay_count == '0) ? CountW'(1) : cfg_i.decay_count;
    run_need[RunFall]  = (cfg_i.fall_count == '0) ? CountW'(1) : cfg_i.fall_count;
  end

  // The run so far, before this sample; a restart has none. Since run_base is
  // at most RunMax and run_need at least 1, base + 1 >= need is base >= need - 1.
  always_comb begin
    for (int cause = 0; cause < NumCauses; cause++) begin
      run_base[cause] = restart_i ? '0 : run_q[cause];
      fire[cause] = hit[cause] && (run_base[cause] >= run_need[cause] - CountW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int cause = 0; cause < NumCauses; cause++) begin
        run_q[cause] <= '0;
      end
      prev_above_floor_q <= 1'b0;
    end else if (eval_i) begin
      for (int cause = 0; cause < NumCauses; cause++) begin
        if (!hit[cause]) begin
          run_q[cause] <= '0;
        end else if (run_base[cause] != RunMax) begin
          run_q[cause] <= run_base[cause] + CountW'(1);
        end else begin
          run_q[cause] <= RunMax;
        end
      end
      prev_above_floor_q <= (mag_v_sq_i >= cfg_i.ratio_min_sq);
    end
  end

  // ---------------------------------------------------------------------------
  // Trip latch, quiet timer, clear
  // ---------------------------------------------------------------------------
  assign set = eval_i && (fire != '0);

  always_comb begin
    if (fire[RunField]) begin
      set_cause = CauseField;
    end else if (fire[RunDrive]) begin
      set_cause = CauseDrive;
    end else if (fire[RunDecay]) begin
      set_cause = CauseDecay;
    end else if (fire[RunFall]) begin
      set_cause = CauseFall;
    end else begin
      set_cause = CauseNone;
    end
  end

  // The latched cause's per-sample condition, which restarts the quiet time.
  always_comb begin
    case (cause_q)
      CauseField: latched_hit = hit[RunField];
      CauseDrive: latched_hit = hit[RunDrive];
      CauseDecay: latched_hit = hit[RunDecay];
      CauseFall:  latched_hit = hit[RunFall];
      default:    latched_hit = 1'b0;
    endcase
  end

  assign quiet_need = (cfg_i.clear_quiet == '0) ? QuietW'(1) : cfg_i.clear_quiet;
  assign gone = quiet_q >= quiet_need;
  assign release_trip = trip_q && clear_i && gone;
  assign latch_trip = set && (!trip_q || release_trip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q  <= 1'b0;
      cause_q <= CauseNone;
      index_q <= '0;
      count_q <= '0;
      quiet_q <= '0;
    end else begin
      if (latch_trip) begin
        trip_q  <= 1'b1;
        cause_q <= set_cause;
        index_q <= index_i;
        if (count_q != TripCountMax) begin
          count_q <= count_q + TripCountW'(1);
        end
      end else if (release_trip) begin
        trip_q  <= 1'b0;
        cause_q <= CauseNone;
        index_q <= '0;
      end
      if (latch_trip || (trip_q && !release_trip && eval_i && latched_hit)) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietMax) begin
        quiet_q <= quiet_q + QuietW'(1);
      end
    end
  end

  assign trip_o  = trip_q;
  assign cause_o = cause_q;
  assign index_o = index_q;
  assign count_o = count_q;
  assign gone_o  = trip_q && gone;

`ifndef SYNTHESIS
  // One edge out of reset: no check below waits across a reset, however short.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  // The record is valid exactly while tripped.
  a_cause_with_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_q == (cause_q != CauseNone));
  a_cause_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cause_q inside {CauseNone, CauseField, CauseDrive, CauseDecay, CauseFall});
  // A trip ends only by a clear with the condition gone.
  a_release_needs_clear_gone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_q |=> !past_valid_q || trip_q || ($past(
      clear_i
  ) && $past(
      gone
  )));
  // The record holds while tripped unless a clear re-trips it.
  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_q && !release_trip |=> !past_valid_q || (trip_q && $stable(
      cause_q
  ) && $stable(
      index_q
  )));
  a_set_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set |-> set_cause != CauseNone);
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eval_i |-> !$isunknown(
      {restart_i, spaced_i, index_i, phase_i, mag_v_sq_i, mag_u_sq_i}
  ));
`endif

endmodule
