// Pulse sequencer: trigger and start delay, phases, the sample role of each
// tick, abort handling with its sample index, the status record and the
// end-of-pulse interrupt (sections 4, 7 and 8 of the specification).
module kudu_sequencer #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input  logic                                              clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  kudu_pkg::cfg_t                                    cfg_i,
    input  logic                                              trig_i,
    input  logic                                              interlock_i,
    input  logic                                              tick_i,
    input  logic                                              pre_tick_i,
    input  logic                                              upd_load_i,
    input  logic                                              dac_update_i,
    input  logic                                              sat_i,
    output kudu_pkg::cfg_t                                    cfg_o,
    output logic                                              fetch_start_o,
    output logic                                              fetch_abort_o,
    input  logic                                              fetch_done_i,
    input  kudu_pkg::fetch_result_t                           fetch_result_i,
    // Only the lengths, capture flag, beam window, tag and status base are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kudu_pkg::desc_t                                   shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              load_active_o,
    output logic                                              pf_start_o,
    output logic                                              pf_abort_o,
    input  logic                                              pf_primed_i,
    input  logic                                              pf_entry_valid_i,
    output logic                                              pop_o,
    output logic                                              cap_start_o,
    output logic                                              cap_abort_o,
    input  logic                                              cap_overflow_i,
    input  logic                                              cap_wr_err_i,
    input  logic                                              cap_idle_i,
    input  logic                                              rd_err_i,
    input  logic                                              rd_idle_i,
    input  logic                                              wr_idle_i,
    output logic                                              stat_req_o,
    output logic                    [                   31:0] stat_addr_o,
    output kudu_pkg::status_rec_t                             stat_rec_o,
    input  logic                                              stat_done_i,
    input  logic                                              stat_err_i,
    // Pulse statistics from the monitor, frozen into the record at the drain's end
    input  logic                    [  kudu_pkg::PeakSqW-1:0] peak_drive_sq_i,
    input  logic                    [  kudu_pkg::PeakSqW-1:0] peak_field_sq_i,
    input  logic                    [                   15:0] emu_sat_count_i,
    input  logic                                              emu_state_sat_i,
    input  logic                                              emu_out_sat_i,
    input  logic                                              mon_idle_i,
    output logic                    [kudu_pkg::AdcDelayW-1:0] adc_delay_o,
    output kudu_pkg::sample_role_t                            role_o,
    output logic                                              force_zero_o,
    output kudu_pkg::phase_e                                  phase_o,
    output logic                                              busy_o,
    output logic                                              irq_o,
    output kudu_pkg::status_t                                 status_o,
    input  logic                                              irq_ack_i
);

  import kudu_pkg::*;

  if (AXI_AW < 13 || AXI_AW > 32) begin : g_bad_axi_aw
    $fatal(1, "kudu_sequencer: AXI_AW must be 13 to 32");
  end
  if (MAX_SAMPLES < 16 || MAX_SAMPLES > 65535) begin : g_bad_max_samples
    $fatal(1, "kudu_sequencer: MAX_SAMPLES must be 16 to 65535");
  end

  localparam int unsigned DescAlignBits = $clog2(DescBytes);
  localparam int unsigned SeqFlagW = SfSaturated + 1;  // flags the sequencer itself keeps
  localparam logic [AdcDelayW-1:0] AdcDelayClamp = AdcDelayW'(AdcDelayMax);
  localparam int unsigned CountW = 16;  // saturating status counters
  localparam logic [CountW-1:0] CountMax = '1;
  // Drain waits at least this many cycles, so that the units have seen the
  // flush or abort level before their idle outputs are believed.
  localparam int unsigned DrainSettle = 2;
  localparam int unsigned SettleW = $clog2(DrainSettle + 1);

  // Kind of the next sample to start.
  typedef enum logic [1:0] {
    KindFill  = 2'd0,
    KindFlat  = 2'd1,
    KindDecay = 2'd2,
    KindEnd   = 2'd3
  } sample_kind_e;

  function automatic sample_kind_e kind_of(input logic fill_left, input logic flat_left,
                                           input logic decay_left);
    if (fill_left) return KindFill;
    if (flat_left) return KindFlat;
    if (decay_left) return KindDecay;
    return KindEnd;
  endfunction

  function automatic logic [CountW-1:0] sat_inc(input logic [CountW-1:0] count);
    return (count == CountMax) ? count : count + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  phase_e                        phase_q;
  logic                          busy_q;
  logic                          trig_prev_q;
  cfg_t                          cfg_q;
  logic         [          31:0] pulse_count_q;
  logic         [          15:0] delay_left_q;  // ticks until the first sample, 1 = next
  logic                          fetch_pending_q;  // fetch started, done_o not yet seen
  logic                          fetch_start_q;
  logic                          fetch_abort_q;
  logic                          pf_start_q;
  logic                          pf_abort_q;
  logic                          cap_start_q;
  logic                          cap_abort_q;
  logic                          wait_settled_q;  // prefetch has seen pf_start
  logic         [      LenW-1:0] rem_fill_q;  // samples not yet started, per kind
  logic         [      LenW-1:0] rem_flat_q;
  logic         [      LenW-1:0] rem_decay_q;
  sample_kind_e                  next_kind_q;
  logic         [SampleIdxW-1:0] idx_next_q;
  logic         [SampleIdxW-1:0] ub_start_q;
  logic         [  SampleIdxW:0] ub_end_q;
  logic                          next_beam_q;
  logic                          cap_en_q;
  logic                          run_q;  // the next tick starts a sample
  logic                          pop_arm_q;  // the next tick starts a fill or flattop sample
  logic                          cur_loaded_q;  // current sample's DAC-load cycle has passed
  sample_role_t                  role_q;
  logic                          abort_d1_q;
  logic                          force_zero_q;
  logic         [  SeqFlagW-1:0] flags_q;
  logic         [SampleIdxW-1:0] abort_index_q;
  logic         [    CountW-1:0] sat_count_q;
  logic         [    CountW-1:0] ignored_q;
  logic         [          31:0] tag_q;
  logic         [          31:0] stat_addr_q;
  logic                          stat_ok_q;  // the record may be written
  logic         [   SettleW-1:0] settle_q;
  logic                          quiet_q;  // every unit was idle in the last cycle
  logic                          stat_req_q;
  logic                          stat_pending_q;
  status_rec_t                   rec_q;
  status_t                       status_q;
  logic                          irq_q;
  logic         [ AdcDelayW-1:0] adc_delay_q;

  // ---------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------
  logic                          trig_edge;
  logic                          pulse_trigger;
  logic                          desc_addr_bad;
  logic         [          15:0] delay_eff;
  logic                          run_phase;
  logic                          sample_phase;
  logic                          first_due;
  logic                          start_check;
  logic                          start_ok;
  logic                          late_start;
  logic                          sample_start;
  logic                          underrun;
  logic                          post_end_overflow;
  logic                          abort_now;
  logic                          normal_end;
  logic                          accept_now;
  logic                          reject_now;
  logic                          units_idle;
  logic                          drain_exit;
  logic                          status_exit;
  logic         [SampleIdxW-1:0] abort_idx_now;
  logic                          fill_after;
  logic                          flat_after;
  logic                          decay_after;
  sample_kind_e                  kind_after;
  logic         [  SeqFlagW-1:0] flags_d;
  logic         [    CountW-1:0] sat_count_d;
  logic         [    CountW-1:0] ignored_d;
  status_rec_t                   rec_d;

  assign trig_edge = trig_i && !trig_prev_q;
  assign pulse_trigger = trig_edge && (phase_q == PhIdle) && cfg_i.enable;
  assign delay_eff = (cfg_i.start_delay == '0) ? 16'd1 : cfg_i.start_delay;

  // Descriptor address: 128-byte aligned and below 2^AXI_AW.
  always_comb begin
    desc_addr_bad = (cfg_i.desc_addr[DescAlignBits-1:0] != '0);
    if (AXI_AW < 32) begin
      desc_addr_bad = desc_addr_bad || ((cfg_i.desc_addr >> AXI_AW) != '0);
    end
  end

  assign run_phase = (phase_q == PhFetch) || (phase_q == PhWaitStart) || (phase_q == PhFill) ||
                     (phase_q == PhFlattop) || (phase_q == PhDecay);
  assign sample_phase = (phase_q == PhFill) || (phase_q == PhFlattop) || (phase_q == PhDecay);

  // The pre-tick before the start_delay-th tick decides the start.
  assign first_due = ((phase_q == PhFetch) || (phase_q == PhWaitStart)) && !run_q &&
                     (delay_left_q == 16'd1);
  assign start_check = pre_tick_i && first_due;
  assign start_ok = (phase_q == PhWaitStart) && wait_settled_q && pf_primed_i;
  assign late_start = start_check && !start_ok;
  // An abort seen in the load cycle itself keeps the old active set, so an
  // aborted pulse never leaves its settings behind.
  assign load_active_o = start_check && start_ok && !abort_now;

  assign sample_start = tick_i && run_q;
  assign underrun = sample_start && pop_arm_q && !pf_entry_valid_i;
  // An empty FIFO is not popped: that tick is the underrun and the pulse aborts.
  assign pop_o = tick_i && pop_arm_q && pf_entry_valid_i;

  // After a normal end the drain still answers for the last sample: its
  // capture push reports an overflow one cycle after the DAC update, in the
  // drain, and that aborts the pulse like an overflow at any earlier push.
  assign post_end_overflow = (phase_q == PhDrain) && flags_q[SfDone] && cap_overflow_i;
  assign abort_now = (run_phase &&
      (interlock_i || rd_err_i || cap_wr_err_i || cap_overflow_i || underrun || late_start)) ||
      post_end_overflow;
  assign normal_end = sample_phase && !run_q && dac_update_i && !abort_now;

  assign accept_now = (phase_q == PhFetch) && fetch_done_i && !abort_now &&
      !fetch_result_i.bus_err && !fetch_result_i.torn && !fetch_result_i.len_err &&
      !fetch_result_i.align_err;
  assign reject_now = (phase_q == PhFetch) && fetch_done_i && !abort_now && !accept_now;

  // First sample suppressed: the one starting now; else the current one unless
  // its DAC-load cycle has come (then the next); 0 before sample 0.
  always_comb begin
    if (sample_start) begin
      abort_idx_now = idx_next_q;
    end else if (sample_phase) begin
      abort_idx_now = (cur_loaded_q || upd_load_i) ? idx_next_q : role_q.index;
    end else if (phase_q == PhDrain) begin
      // Only the overflow after a normal end aborts here: n_all.
      abort_idx_now = idx_next_q;
    end else begin
      abort_idx_now = '0;
    end
  end

  // Kind of the sample after the one starting now; compares with constants
  // only, so the decision is ready one tick ahead.
  always_comb begin
    fill_after  = (next_kind_q == KindFill) ? (rem_fill_q != 16'd1) : (rem_fill_q != '0);
    flat_after  = (next_kind_q == KindFlat) ? (rem_flat_q != 16'd1) : (rem_flat_q != '0);
    decay_after = (next_kind_q == KindDecay) ? (rem_decay_q != 16'd1) : (rem_decay_q != '0);
    kind_after  = kind_of(fill_after, flat_after, decay_after);
  end

  // The monitor is idle once no square or emulator result of a pulse sample
  // is on its way, so the statistics frozen at the drain's end are complete.
  assign units_idle  = rd_idle_i && wr_idle_i && cap_idle_i && mon_idle_i && !fetch_pending_q;
  assign drain_exit  = (phase_q == PhDrain) && (settle_q == '0) && units_idle && quiet_q;
  assign status_exit = (phase_q == PhStatus) && (!stat_pending_q || stat_done_i);

  // Sticky flags and counters of this pulse, with this cycle's additions.
  always_comb begin
    flags_d     = flags_q;
    sat_count_d = sat_count_q;
    ignored_d   = ignored_q;
    if (run_phase || phase_q == PhDrain) begin
      if (sat_i) begin
        sat_count_d = sat_inc(sat_count_q);
      end
    end
    // Every phase but idle belongs to a pulse: a trigger there is ignored and
    // counted. Those after the record is frozen (status, done) reach status_o.
    if (trig_edge && (phase_q != PhIdle)) begin
      ignored_d = sat_inc(ignored_q);
      flags_d[SfTrigIgnored] = 1'b1;
    end
    if (abort_now) begin
      flags_d[SfDone]        = 1'b0;
      flags_d[SfAborted]     = 1'b1;
      flags_d[SfLateStart]   = flags_q[SfLateStart] || late_start;
      flags_d[SfUnderrun]    = flags_q[SfUnderrun] || underrun;
      flags_d[SfCapOverflow] = flags_q[SfCapOverflow] || cap_overflow_i;
      flags_d[SfInterlock]   = flags_q[SfInterlock] || interlock_i;
    end
    // Responses that drain after an abort may still add these two.
    if (run_phase || phase_q == PhDrain) begin
      flags_d[SfRdErr] = flags_q[SfRdErr] || rd_err_i;
      flags_d[SfWrErr] = flags_q[SfWrErr] || cap_wr_err_i;
    end
    if (reject_now) begin
      flags_d[SfSkipped] = 1'b1;
      flags_d[SfDescBusErr] = fetch_result_i.bus_err;
      flags_d[SfTorn] = fetch_result_i.torn;
      flags_d[SfLenErr] = !fetch_result_i.bus_err && !fetch_result_i.torn && fetch_result_i.len_err;
      flags_d[SfAlignErr]   = !fetch_result_i.bus_err && !fetch_result_i.torn &&
                              fetch_result_i.align_err;
    end
    if (normal_end) begin
      flags_d[SfDone] = 1'b1;
    end
    flags_d[SfSaturated] = (sat_count_d != '0);
  end

  // The emulator flags and the statistics are the monitor's, sticky per pulse
  // and cleared when busy_o rises, so a pulse that never ran a sample has zero.
  always_comb begin
    rec_d                      = '0;
    rec_d.tag                  = tag_q;
    rec_d.pulse_count          = pulse_count_q;
    rec_d.flags[SeqFlagW-1:0]  = flags_d;
    rec_d.flags[SfEmuStateSat] = emu_state_sat_i;
    rec_d.flags[SfEmuOutSat]   = emu_out_sat_i;
    rec_d.abort_index          = flags_d[SfAborted] ? abort_index_q : '0;
    rec_d.sat_count            = sat_count_d;
    rec_d.ignored_trigs        = ignored_d;
    rec_d.emu_sat_count        = emu_sat_count_i;
    rec_d.peak_drive_sq        = peak_drive_sq_i;
    rec_d.peak_field_sq        = peak_field_sq_i;
  end

  // ---------------------------------------------------------------------------
  // Phase, pulse set-up and status
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= PhIdle;
      busy_q          <= 1'b0;
      // A trigger line already high at the reset release is no edge.
      trig_prev_q     <= 1'b1;
      cfg_q           <= '0;
      pulse_count_q   <= '0;
      delay_left_q    <= '0;
      fetch_pending_q <= 1'b0;
      fetch_start_q   <= 1'b0;
      fetch_abort_q   <= 1'b0;
      pf_start_q      <= 1'b0;
      pf_abort_q      <= 1'b0;
      cap_start_q     <= 1'b0;
      cap_abort_q     <= 1'b0;
      wait_settled_q  <= 1'b0;
      flags_q         <= '0;
      abort_index_q   <= '0;
      sat_count_q     <= '0;
      ignored_q       <= '0;
      tag_q           <= '0;
      stat_addr_q     <= '0;
      stat_ok_q       <= 1'b0;
      settle_q        <= '0;
      quiet_q         <= 1'b0;
      stat_req_q      <= 1'b0;
      stat_pending_q  <= 1'b0;
      rec_q           <= '0;
      status_q        <= '0;
      irq_q           <= 1'b0;
    end else begin
      trig_prev_q    <= trig_i;
      fetch_start_q  <= 1'b0;
      pf_start_q     <= 1'b0;
      cap_start_q    <= 1'b0;
      stat_req_q     <= 1'b0;
      wait_settled_q <= (phase_q == PhWaitStart);
      quiet_q        <= units_idle;
      flags_q        <= flags_d;
      sat_count_q    <= sat_count_d;
      ignored_q      <= ignored_d;
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (fetch_done_i) begin
        fetch_pending_q <= 1'b0;
      end
      // Ticks after the trigger's own cycle count towards the start delay.
      if (tick_i && !run_q &&
          (phase_q == PhFetch || phase_q == PhWaitStart) && delay_left_q > 16'd1) begin
        delay_left_q <= delay_left_q - 1'b1;
      end
      if (abort_now) begin
        abort_index_q <= abort_idx_now;
      end

      case (phase_q)
        PhIdle: begin
          if (pulse_trigger) begin
            cfg_q         <= cfg_i;
            pulse_count_q <= pulse_count_q + 1'b1;
            delay_left_q  <= delay_eff;
            flags_q       <= '0;
            abort_index_q <= '0;
            sat_count_q   <= '0;
            ignored_q     <= '0;
            tag_q         <= '0;
            stat_ok_q     <= 1'b0;
            if (desc_addr_bad) begin
              flags_q[SfSkipped] <= 1'b1;
              flags_q[SfAddrErr] <= 1'b1;
              phase_q            <= PhDrain;
              settle_q           <= SettleW'(DrainSettle);
            end else if (pre_tick_i && delay_eff == 16'd1) begin
              // The first sample would be the very next tick: too late to fetch.
              flags_q[SfAborted]   <= 1'b1;
              flags_q[SfLateStart] <= 1'b1;
              phase_q              <= PhDrain;
              settle_q             <= SettleW'(DrainSettle);
              fetch_abort_q        <= 1'b1;
              pf_abort_q           <= 1'b1;
              cap_abort_q          <= 1'b1;
            end else begin
              phase_q         <= PhFetch;
              fetch_start_q   <= 1'b1;
              fetch_pending_q <= 1'b1;
            end
          end
        end
        PhFetch, PhWaitStart, PhFill, PhFlattop, PhDecay: begin
          if (phase_q == PhFetch && fetch_done_i) begin
            tag_q       <= shadow_i.tag;
            stat_addr_q <= shadow_i.status_base;
          end
          if (abort_now) begin
            phase_q       <= PhDrain;
            settle_q      <= SettleW'(DrainSettle);
            fetch_abort_q <= 1'b1;
            pf_abort_q    <= 1'b1;
            cap_abort_q   <= 1'b1;
          end else if (accept_now) begin
            phase_q     <= PhWaitStart;
            stat_ok_q   <= fetch_result_i.status_ok;
            pf_start_q  <= 1'b1;
            cap_start_q <= 1'b1;
          end else if (reject_now) begin
            phase_q <= PhDrain;
            settle_q <= SettleW'(DrainSettle);
            stat_ok_q    <= !fetch_result_i.bus_err && !fetch_result_i.torn &&
                            fetch_result_i.status_ok;
          end else if (sample_start) begin
            case (next_kind_q)
              KindFill: phase_q <= PhFill;
              KindFlat: phase_q <= PhFlattop;
              default:  phase_q <= PhDecay;
            endcase
          end else if (normal_end) begin
            phase_q  <= PhDrain;
            settle_q <= SettleW'(DrainSettle);
          end
        end
        PhDrain: begin
          if (abort_now) begin
            settle_q      <= SettleW'(DrainSettle);
            fetch_abort_q <= 1'b1;
            pf_abort_q    <= 1'b1;
            cap_abort_q   <= 1'b1;
          end else if (drain_exit) begin
            phase_q        <= PhStatus;
            cap_abort_q    <= 1'b0;
            rec_q          <= rec_d;
            stat_req_q     <= stat_ok_q;
            stat_pending_q <= stat_ok_q;
          end
        end
        PhStatus: begin
          if (status_exit) begin
            phase_q                           <= PhDone;
            stat_pending_q                    <= 1'b0;
            status_q.rec                      <= rec_q;
            status_q.written                  <= stat_pending_q && !stat_err_i;
            status_q.wr_err                   <= stat_pending_q && stat_err_i;
            status_q.rec.ignored_trigs        <= ignored_d;
            status_q.rec.flags[SfTrigIgnored] <= flags_d[SfTrigIgnored];
          end
        end
        PhDone: begin
          status_q.rec.ignored_trigs        <= ignored_d;
          status_q.rec.flags[SfTrigIgnored] <= flags_d[SfTrigIgnored];
          phase_q                           <= PhIdle;
          fetch_abort_q                     <= 1'b0;
          pf_abort_q                        <= 1'b0;
        end
        default: begin
          phase_q <= PhIdle;
        end
      endcase

      // A new completion wins over an acknowledge in the same cycle.
      if (status_exit && cfg_q.irq_en) begin
        irq_q <= 1'b1;
      end else if (irq_ack_i) begin
        irq_q <= 1'b0;
      end
      // busy_o follows the phase register exactly.
      busy_q <= !((phase_q == PhDone) || (phase_q == PhIdle && !pulse_trigger));
    end
  end

  // ---------------------------------------------------------------------------
  // Sample sequencing and role
  // ---------------------------------------------------------------------------
  // Datapath registers, valid from two cycles after acceptance and qualified
  // by wait_settled_q before the first sample.
  always_ff @(posedge clk_i) begin
    next_beam_q <= (idx_next_q >= ub_start_q) && ({1'b0, idx_next_q} < ub_end_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_fill_q   <= '0;
      rem_flat_q   <= '0;
      rem_decay_q  <= '0;
      next_kind_q  <= KindEnd;
      idx_next_q   <= '0;
      ub_start_q   <= '0;
      ub_end_q     <= '0;
      cap_en_q     <= 1'b0;
      run_q        <= 1'b0;
      pop_arm_q    <= 1'b0;
      cur_loaded_q <= 1'b0;
      role_q       <= '0;
      abort_d1_q   <= 1'b0;
      force_zero_q <= 1'b1;  // drive held off until the first pulse starts
      adc_delay_q  <= '0;
    end else begin
      // The interlock forces the drive off in every phase, also after a normal
      // end, while the last fill or flattop value would still hold on the DAC.
      abort_d1_q <= abort_now || interlock_i || (pulse_trigger && !desc_addr_bad && pre_tick_i &&
                                                 delay_eff == 16'd1);
      if (accept_now) begin
        rem_fill_q <= shadow_i.fill_len;
        rem_flat_q <= shadow_i.flat_len;
        rem_decay_q <= shadow_i.decay_len;
        next_kind_q <= kind_of(
            shadow_i.fill_len != '0, shadow_i.flat_len != '0, shadow_i.decay_len != '0
        );
        idx_next_q <= '0;
        ub_start_q <= shadow_i.ub_start;
        ub_end_q <= {1'b0, shadow_i.ub_start} + {1'b0, shadow_i.ub_len};
        cap_en_q <= shadow_i.cap_en;
      end
      if (load_active_o && !abort_now) begin
        run_q     <= 1'b1;
        pop_arm_q <= (next_kind_q == KindFill) || (next_kind_q == KindFlat);
      end
      // The capture delay moves with the active set: no capture strobe is in
      // flight at the pre-tick, so no sample is taken twice or lost.
      if (load_active_o) begin
        adc_delay_q <= (cfg_q.adc_delay > AdcDelayClamp) ? AdcDelayClamp : cfg_q.adc_delay;
      end
      if (upd_load_i && sample_phase) begin
        cur_loaded_q <= 1'b1;
      end

      if (sample_start) begin
        // The sample starting at this tick.
        role_q.active <= !abort_now;
        // A suppressed sample neither starts nor steps the detuning.
        role_q.first <= !abort_now && (idx_next_q == '0);
        role_q.slope    <= abort_now ? SlopeNone :
                           (next_kind_q == KindFill) ? SlopeFill :
                           (next_kind_q == KindFlat) ? SlopeFlat : SlopeNone;
        // Look-ahead for the pole unit: the slope the next sample will have,
        // none for a decay sample or past the end.
        role_q.last <= !abort_now && (kind_after == KindEnd);
        role_q.next_slope <= abort_now ? SlopeNone :
                             (kind_after == KindFill) ? SlopeFill :
                             (kind_after == KindFlat) ? SlopeFlat : SlopeNone;
        role_q.drive_en <= !abort_now && ((next_kind_q == KindFill) || (next_kind_q == KindFlat));
        role_q.capture <= !abort_now && cap_en_q;
        role_q.beam <= !abort_now && next_beam_q;
        role_q.index <= idx_next_q;
        cur_loaded_q <= 1'b0;
        idx_next_q <= idx_next_q + 1'b1;
        case (next_kind_q)
          KindFill:  rem_fill_q <= rem_fill_q - 1'b1;
          KindFlat:  rem_flat_q <= rem_flat_q - 1'b1;
          KindDecay: rem_decay_q <= rem_decay_q - 1'b1;
          default:   ;
        endcase
        next_kind_q <= kind_after;
        run_q       <= (kind_after != KindEnd);
        pop_arm_q   <= (kind_after == KindFill) || (kind_after == KindFlat);
      end else if (tick_i) begin
        // No sample of a pulse starts: the idle role.
        role_q <= '0;
      end else if (abort_now) begin
        // Aborted: nothing more drives, captures or sees beam. After a normal
        // end the last sample's role holds until the next tick, like any other.
        role_q.active     <= 1'b0;
        role_q.first      <= 1'b0;
        role_q.last       <= 1'b0;
        role_q.slope      <= SlopeNone;
        role_q.next_slope <= SlopeNone;
        role_q.drive_en   <= 1'b0;
        role_q.capture    <= 1'b0;
        role_q.beam       <= 1'b0;
      end
      if (abort_now) begin
        run_q     <= 1'b0;
        pop_arm_q <= 1'b0;
      end

      // Drive forced to zero the cycle after the role clears; released when
      // the next pulse loads its active set.
      if (abort_d1_q) begin
        force_zero_q <= 1'b1;
      end else if (load_active_o) begin
        force_zero_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cfg_o         = cfg_q;
  assign fetch_start_o = fetch_start_q;
  assign fetch_abort_o = fetch_abort_q;
  assign pf_start_o    = pf_start_q;
  assign pf_abort_o    = pf_abort_q;
  assign cap_start_o   = cap_start_q;
  assign cap_abort_o   = cap_abort_q;
  assign stat_req_o    = stat_req_q;
  assign stat_addr_o   = stat_addr_q;
  assign stat_rec_o    = rec_q;
  assign adc_delay_o   = adc_delay_q;
  assign role_o        = role_q;
  assign force_zero_o  = force_zero_q;
  assign phase_o       = phase_q;
  assign busy_o        = busy_q;
  assign irq_o         = irq_q;
  assign status_o      = status_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  // Every phase entered.
  phase_e phase_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_prev_q <= PhIdle;
    end else begin
      phase_prev_q <= phase_q;
    end
  end
  c_phase_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhIdle && phase_prev_q == PhDone);
  c_phase_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhFetch && phase_prev_q != PhFetch);
  c_phase_wait_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhWaitStart && phase_prev_q != PhWaitStart);
  c_phase_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhFill && phase_prev_q != PhFill);
  c_phase_flattop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhFlattop && phase_prev_q != PhFlattop);
  c_phase_decay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhDecay && phase_prev_q != PhDecay);
  c_phase_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhDrain && phase_prev_q != PhDrain);
  c_phase_status :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhStatus && phase_prev_q != PhStatus);
  c_phase_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PhDone);
  // A zero-length fill is passed over: the pulse starts in flattop or decay.
  c_start_without_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sample_start && !abort_now && idx_next_q == '0 && next_kind_q != KindFill);
  c_normal_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) normal_end);
  // Each abort cause.
  c_abort_underrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && underrun);
  c_abort_rd_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && rd_err_i);
  c_abort_wr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && cap_wr_err_i);
  c_abort_cap_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && cap_overflow_i);
  c_abort_interlock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && interlock_i);
  c_abort_late_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && late_start);
  // The first sample would be the very tick after the trigger.
  c_late_start_at_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pulse_trigger && !desc_addr_bad && pre_tick_i && delay_eff == 16'd1);
  c_abort_in_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase_q == PhFetch);
  // The customer's corner case: an underrun on the last flattop sample.
  c_underrun_last_flattop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) underrun && next_kind_q == KindFlat && rem_flat_q == 16'd1);
  // An abort on each side of a sample's DAC-load cycle, and after the last one.
  c_abort_before_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && sample_phase && !sample_start && !cur_loaded_q && !upd_load_i);
  c_abort_in_load_cycle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && sample_phase && upd_load_i);
  c_abort_after_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && sample_phase && !sample_start && cur_loaded_q && run_q);
  c_abort_after_last_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && sample_phase && cur_loaded_q && !run_q);
  // Each skip cause.
  c_skip_addr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pulse_trigger && desc_addr_bad);
  c_skip_desc_bus_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reject_now && fetch_result_i.bus_err);
  c_skip_torn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reject_now && fetch_result_i.torn);
  c_skip_len_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reject_now && flags_d[SfLenErr]);
  c_skip_align_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reject_now && flags_d[SfAlignErr]);
  c_skip_len_and_align_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reject_now && flags_d[SfLenErr] && flags_d[SfAlignErr]);
  // A skip whose status address is bad too: status_o only, no write.
  c_skip_no_status_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_exit && flags_q[SfSkipped] && !stat_ok_q);
  c_skip_status_written :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_exit && flags_q[SfSkipped] && stat_ok_q);
  // Trigger ignored, saturation counted, status write error, interrupt acknowledge.
  c_trigger_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trig_edge && (run_phase || phase_q == PhDrain));
  c_trigger_ignored_after_freeze :
  cover property (@(posedge clk_i) disable iff (!rst_ni) trig_edge && (phase_q == PhStatus || phase_q == PhDone));
  c_overflow_after_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) post_end_overflow);
  c_sat_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sat_i && (run_phase || phase_q == PhDrain));
  c_status_wr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_exit && stat_pending_q && stat_err_i);
  c_irq_acked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o && irq_ack_i && !(status_exit && cfg_q.irq_en));
  c_irq_ack_loses_to_completion :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_ack_i && status_exit && cfg_q.irq_en);
  c_trigger_while_irq_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pulse_trigger && irq_o);

  // One and two edges out of reset: no $past, $stable, $rose, |=> or ##2 below
  // reaches the cycle before a reset, however short (the reset clears the
  // phase, the role and the delay, which the checks across it could not
  // explain). The shadow descriptor is unreset, so the first edge has no
  // earlier shadow to compare with.
  logic past_valid_q;
  logic past_valid2_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q  <= 1'b0;
      past_valid2_q <= 1'b0;
    end else begin
      past_valid_q  <= 1'b1;
      past_valid2_q <= past_valid_q;
    end
  end

  // Legal phase, and busy exactly when not idle.
  a_phase_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q inside {
    PhIdle, PhFetch, PhWaitStart, PhFill, PhFlattop, PhDecay, PhDrain, PhStatus, PhDone});
  a_busy_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o == (phase_q != PhIdle));
  // Outside fill, flattop and decay a role is active only for the last
  // sample of a pulse that ended normally, until the next tick.
  logic last_role_held_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_role_held_q <= 1'b0;
    end else if (tick_i) begin
      last_role_held_q <= 1'b0;
    end else if (normal_end) begin
      last_role_held_q <= 1'b1;
    end
  end
  a_role_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_q.active |-> sample_phase || last_role_held_q);
  a_role_not_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) role_q.active |-> !pf_abort_o);
  a_drive_only_fill_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_q.drive_en |-> role_q.active && role_q.slope != SlopeNone);
  a_capture_beam_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (role_q.capture || role_q.beam) |-> role_q.active);
  // Pops only at the tick of a fill or flattop sample.
  a_pop_fill_flat_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_o |-> tick_i && run_q && next_kind_q inside {KindFill, KindFlat} &&
              phase_q inside {PhWaitStart, PhFill, PhFlattop});
  // A fetch starts only from idle, never while one is outstanding.
  a_fetch_start_from_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_start_o |-> past_valid_q && phase_q == PhFetch && $past(
      phase_q
  ) == PhIdle && $past(
      !fetch_pending_q
  ));
  a_fetch_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_done_i |-> fetch_pending_q);
  // The interrupt rises only in done; the status request only in the status phase.
  a_irq_rises_in_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $rose(
      irq_o
  ) |-> phase_q == PhDone);
  a_stat_req_in_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stat_req_o |-> phase_q == PhStatus && stat_pending_q);
  a_stat_req_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_req_o |=> !past_valid_q || !stat_req_o);
  // The accepted descriptor stays put while the pulse runs: it moves only with
  // the beats of a fetch, which land in the fetch phase.
  a_shadow_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      shadow_i
  ) |-> $past(
      phase_q
  ) == PhFetch);
  // The active set loads only at the pre-tick before sample 0.
  a_load_at_pre_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_active_o |-> pre_tick_i && phase_q == PhWaitStart && !run_q);
  // Abort: role cleared in the next cycle, drive forced in the one after.
  a_abort_clears_role :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_now |=> !past_valid_q || (!role_q.active && !role_q.first && !role_q.last &&
      role_q.slope == SlopeNone && role_q.next_slope == SlopeNone && !role_q.drive_en &&
      !role_q.capture && !role_q.beam));
  // The look-ahead fields come only with an active role, and the last sample
  // has no next slope.
  a_look_ahead_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (role_q.last || role_q.next_slope != SlopeNone) |-> role_q.active);
  a_last_no_next_slope :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_q.last |-> role_q.next_slope == SlopeNone);
  // The slope of a sample is the next_slope its predecessor announced.
  a_next_slope_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $past(
      sample_start
  ) && role_q.active && !role_q.first && $past(
      role_q.active
  ) |-> role_q.slope == $past(
      role_q.next_slope
  ));
  // The capture delay changes only at the active-set load and stays in range.
  a_adc_delay_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      adc_delay_o
  ) |-> $past(
      load_active_o
  ));
  a_adc_delay_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_delay_o <= AdcDelayClamp);
  a_abort_forces_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_now |-> ##2 (force_zero_o || !past_valid2_q));
  // Interlock in a run phase: drive disabled at once, forced to zero next.
  a_interlock_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_phase && interlock_i |=> (!past_valid_q || (phase_q == PhDrain && !role_q.drive_en)) ##1
      (!past_valid2_q || force_zero_o));
  // The interlock forces the drive off in every phase, two cycles after it is
  // seen, as an abort does.
  a_interlock_forces_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    interlock_i |-> ##2 (force_zero_o || !past_valid2_q));
  // No new requests while an abort drains.
  a_abort_levels_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_abort_o |-> phase_q == PhDrain && pf_abort_o && fetch_abort_o);
  a_no_start_while_aborting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pf_abort_o |-> !pf_start_o && !cap_start_o && !fetch_start_o);
  // The start delay never runs out without a decision at the pre-tick.
  a_no_missed_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tick_i && first_due));
  // Each sample's index follows the previous one.
  a_index_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_start && idx_next_q != '0 |-> idx_next_q == role_q.index + 1'b1);

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal. Phase legality,
  // role in run, pop at a fill/flattop tick, irq in done and stat_req in status
  // are the assertions above; these add drive forcing and the invariants the
  // proof rests on.
  logic loaded_since_reset_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_since_reset_q <= 1'b0;
    end else if (load_active_o) begin
      loaded_since_reset_q <= 1'b1;
    end
  end
  // Drive is forced off from reset to the first active-set load, and from the
  // second cycle of an abort until the next pulse loads its active set.
  a_zero_until_first_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !loaded_since_reset_q |-> force_zero_o);
  a_zero_while_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && flags_q[SfAborted] && $past(
      flags_q[SfAborted]
  ) |-> force_zero_o);
  a_drive_in_fill_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    role_q.drive_en |-> (phase_q inside {PhFill, PhFlattop}) || last_role_held_q);
  a_kind_matches_remaining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_kind_q == kind_of(
      rem_fill_q != '0, rem_flat_q != '0, rem_decay_q != '0
  ));
  a_kind_follows_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_q == PhFlattop) && (next_kind_q == KindFill)) &&
    !((phase_q == PhDecay) && (next_kind_q inside {KindFill, KindFlat})));
  a_run_in_sample_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_q |-> phase_q inside {PhWaitStart, PhFill, PhFlattop, PhDecay});
  a_pop_arm_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_arm_q |-> run_q && (next_kind_q inside {KindFill, KindFlat}));
  a_abort_flag_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flags_q[SfAborted] |-> phase_q inside {PhDrain, PhStatus, PhDone, PhIdle});
  a_abort_flag_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flags_q[SfAborted] |-> force_zero_o || abort_d1_q);
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them. Registered shadows
  // stand in for $past and $rose; the f_kind_*, f_run_*, f_pop_arm_* and
  // f_abort_flag_* invariants carry the k-induction over the 16-bit counters.
  logic f_last_role_held_q;  // the last sample's role after a normal end, until the next tick
  logic f_aborted_d1_q;  // the aborted flag was already set in the last cycle
  logic f_never_loaded_q;  // no active-set load since reset
  logic f_irq_d1_q;
  logic f_interlock_d1_q;  // the interlock was seen one and two cycles ago
  logic f_interlock_d2_q;
  logic f_run_phase_now;
  logic f_sample_phase_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_last_role_held_q <= 1'b0;
      f_aborted_d1_q     <= 1'b0;
      f_never_loaded_q   <= 1'b1;
      f_irq_d1_q         <= 1'b0;
      f_interlock_d1_q   <= 1'b0;
      f_interlock_d2_q   <= 1'b0;
    end else begin
      if (tick_i) begin
        f_last_role_held_q <= 1'b0;
      end else if (normal_end) begin
        f_last_role_held_q <= 1'b1;
      end
      f_aborted_d1_q <= flags_q[SfAborted];
      if (load_active_o) begin
        f_never_loaded_q <= 1'b0;
      end
      f_irq_d1_q       <= irq_o;
      f_interlock_d1_q <= interlock_i;
      f_interlock_d2_q <= f_interlock_d1_q;
    end
  end

  assign f_run_phase_now = (phase_q == PhWaitStart) || (phase_q == PhFill) ||
      (phase_q == PhFlattop) || (phase_q == PhDecay);
  assign f_sample_phase_now = (phase_q == PhFill) || (phase_q == PhFlattop) || (phase_q == PhDecay);

  f_phase_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (phase_q == PhIdle) || (phase_q == PhFetch) || (phase_q == PhWaitStart) ||
    (phase_q == PhFill) || (phase_q == PhFlattop) || (phase_q == PhDecay) ||
    (phase_q == PhDrain) || (phase_q == PhStatus) || (phase_q == PhDone));
  // Drive forced off from reset to the first load, and whenever the pulse is
  // aborted (from the second cycle of the flag) until the next pulse re-arms.
  f_zero_until_first_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !f_never_loaded_q || force_zero_o);
  f_zero_while_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(flags_q[SfAborted] && f_aborted_d1_q) || force_zero_o);
  // The interlock forces the drive off in every phase, two cycles after it is seen.
  f_interlock_forces_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !f_interlock_d2_q || force_zero_o);
  // A role is active only in fill, flattop or decay, or as the held last role.
  f_role_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !role_q.active || f_sample_phase_now || f_last_role_held_q);
  f_drive_in_fill_flat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !role_q.drive_en || (role_q.active && (role_q.slope != SlopeNone) &&
      ((phase_q == PhFill) || (phase_q == PhFlattop) || f_last_role_held_q)));
  f_capture_beam_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(role_q.capture || role_q.beam) || role_q.active);
  // Pops only in the tick cycle of a fill or flattop sample.
  f_pop_fill_flat_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pop_o || (tick_i && run_q && ((next_kind_q == KindFill) || (next_kind_q == KindFlat)) &&
      ((phase_q == PhWaitStart) || (phase_q == PhFill) || (phase_q == PhFlattop))));
  // The interrupt rises only in done; the status request only in status.
  f_irq_rises_in_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(irq_o && !f_irq_d1_q) || (phase_q == PhDone));
  f_stat_req_in_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stat_req_o || ((phase_q == PhStatus) && stat_pending_q));
  // Invariants for the inductive step, proved with the rest.
  f_kind_matches_remaining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_kind_q == kind_of(
      rem_fill_q != '0, rem_flat_q != '0, rem_decay_q != '0
  ));
  f_kind_follows_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_q == PhFlattop) && (next_kind_q == KindFill)) &&
    !((phase_q == PhDecay) && ((next_kind_q == KindFill) || (next_kind_q == KindFlat))));
  f_run_in_sample_phases :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q || f_run_phase_now);
  f_pop_arm_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pop_arm_q || (run_q && ((next_kind_q == KindFill) || (next_kind_q == KindFlat))));
  f_abort_flag_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flags_q[SfAborted] || (phase_q == PhDrain) || (phase_q == PhStatus) ||
      (phase_q == PhDone) || (phase_q == PhIdle));
  f_abort_flag_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flags_q[SfAborted] || force_zero_o || abort_d1_q);
`endif

endmodule
