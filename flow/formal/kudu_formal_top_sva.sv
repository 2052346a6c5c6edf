// Top-level properties of kudu_llrf: drive only from fill and flattop samples of
// an accepted, unaborted pulse, and none from the third cycle after the
// interlock is seen, in any phase; the active descriptor set changes only in the
// load cycle before sample 0; every accepted trigger ends in one completion and
// one interrupt. One expression each under FORMAL; concurrent SVA otherwise.
module kudu_formal_top_sva #(
    parameter int unsigned DATA_W      = 18,
    // Property groups, so that each proof task carries one of them.
    parameter bit          CHECK_DRIVE = 1'b1,
    parameter bit          CHECK_SET   = 1'b1,
    parameter bit          CHECK_COUNT = 1'b1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // Pins
    input logic                                        trig_i,
    input logic                                        interlock_i,
    input logic                                        cfg_enable_i,
    input logic                                        cfg_irq_en_i,
    input logic                                        busy_i,
    input kudu_pkg::phase_e                            phase_i,
    input logic                                        dac_update_i,
    input logic signed       [             DATA_W-1:0] dac_i_i,
    input logic signed       [             DATA_W-1:0] dac_q_i,
    input logic                                        irq_i,
    input logic                                        irq_ack_i,
    input kudu_pkg::status_t                           status_i,
    // Top-level nets between the units
    input logic                                        capture_i,
    input logic                                        pre_tick_i,
    input logic                                        upd_load_i,
    input logic                                        abort_i,
    input logic                                        load_active_i,
    input logic              [kudu_pkg::AdcDelayW-1:0] adc_delay_i,
    input kudu_pkg::desc_t                             shadow_i,
    input kudu_pkg::desc_t                             active_i,
    input logic                                        mon_idle_i,
    input logic                                        emu_busy_i
);

  import kudu_pkg::*;

  // ---------------------------------------------------------------------------
  // Observers. Registered shadows stand in for $past in the formal forms.
  // ---------------------------------------------------------------------------
  // Out of reset for a cycle: the shadows below hold a real earlier value (the
  // shadow descriptor is unreset, so it has none before that). The concurrent
  // forms' $past, $rose and $fell see the cycle before a reset, and a |=> or
  // ##2 can span one: these two say that one and two edges have passed since
  // the reset, so no history reaches across it.
  logic                    past_valid_q;
  logic                    past_valid2_q;
  // The trigger as the specification defines it: the rising edge of trig_i
  // after a two-flop synchronizer, accepted in idle with enable set.
  logic                    trig_meta_q;
  logic                    trig_sync_q;
  logic                    trig_prev_q;
  logic                    trig_edge;
  logic                    accepted;
  // A completion: the done phase, one cycle per pulse, when status_o is updated.
  logic                    completed;
  // A trigger edge came in the done cycle: status_o counts it one cycle later.
  logic                    done_trig_q;
  logic                    late_trig_counted;
  // Accepted triggers minus completions, saturating at 3 so that an excess shows.
  logic    [          1:0] open_q;
  // irq_en of the configuration sampled with the accepted trigger.
  logic                    irq_en_q;
  logic                    irq_past_q;
  logic                    ack_past_q;
  status_t                 status_past_q;
  // Drive: the abort level rose (an abort was seen in the cycle before), two
  // cycles after that, and whether the DAC value now shown may be non-zero.
  logic                    abort_past_q;
  logic                    abort_rise;
  logic                    abort_age2_q;
  // The interlock after its two-flop synchronizer (reset low, as the block's),
  // then one and two cycles after the synchronized level is seen.
  logic                    ilk_meta_q;
  logic                    ilk_sync_q;
  logic                    ilk_seen_d1_q;
  logic                    ilk_seen_d2_q;
  logic                    loaded_q;  // the active set of this pulse is loaded
  logic                    drive_ok_q;
  // Descriptor sets.
  logic                    load_past_q;
  desc_t                   active_past_q;
  desc_t                   shadow_past_q;
  phase_e                  phase_past_q;
  logic    [AdcDelayW-1:0] delay_past_q;
  logic                    started_q;  // a sample of this pulse has started
  logic                    in_flight_q;  // a sample is between capture and DAC update

  assign trig_edge  = trig_sync_q && !trig_prev_q;
  assign accepted   = trig_edge && (phase_i == PhIdle) && cfg_enable_i;
  assign completed  = (phase_i == PhDone);
  assign abort_rise = abort_i && !abort_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q  <= 1'b0;
      past_valid2_q <= 1'b0;
      trig_meta_q   <= 1'b1;
      trig_sync_q   <= 1'b1;
      trig_prev_q   <= 1'b1;
      open_q        <= '0;
      irq_en_q      <= 1'b0;
      irq_past_q    <= 1'b0;
      ack_past_q    <= 1'b0;
      status_past_q <= '0;
      done_trig_q   <= 1'b0;
      abort_past_q  <= 1'b0;
      abort_age2_q  <= 1'b0;
      ilk_meta_q    <= 1'b0;
      ilk_sync_q    <= 1'b0;
      ilk_seen_d1_q <= 1'b0;
      ilk_seen_d2_q <= 1'b0;
      loaded_q      <= 1'b0;
      drive_ok_q    <= 1'b0;
      load_past_q   <= 1'b0;
      active_past_q <= '0;
      shadow_past_q <= '0;
      phase_past_q  <= PhIdle;
      delay_past_q  <= '0;
      started_q     <= 1'b0;
      in_flight_q   <= 1'b0;
    end else begin
      past_valid_q  <= 1'b1;
      past_valid2_q <= past_valid_q;
      trig_meta_q   <= trig_i;
      trig_sync_q   <= trig_meta_q;
      trig_prev_q   <= trig_sync_q;
      if (accepted && open_q != 2'd3) begin
        open_q <= open_q + 2'd1;
      end else if (completed && open_q != 2'd0) begin
        open_q <= open_q - 2'd1;
      end
      if (accepted) begin
        irq_en_q <= cfg_irq_en_i;
      end
      irq_past_q    <= irq_i;
      ack_past_q    <= irq_ack_i;
      status_past_q <= status_i;
      done_trig_q   <= completed && trig_edge;
      abort_past_q  <= abort_i;
      abort_age2_q  <= abort_rise;
      ilk_meta_q    <= interlock_i;
      ilk_sync_q    <= ilk_meta_q;
      ilk_seen_d1_q <= ilk_sync_q;
      ilk_seen_d2_q <= ilk_seen_d1_q;
      if (load_active_i) begin
        loaded_q <= 1'b1;
      end else if (phase_i == PhIdle) begin
        loaded_q <= 1'b0;
      end
      // The fate of each sample is decided in its DAC-load cycle; an abort, or
      // the interlock in any phase, clears the drive from the third cycle
      // after it is seen.
      if (abort_age2_q || ilk_seen_d2_q) begin
        drive_ok_q <= 1'b0;
      end else if (upd_load_i) begin
        drive_ok_q <= ((phase_i == PhFill) || (phase_i == PhFlattop)) && loaded_q;
      end
      load_past_q   <= load_active_i;
      active_past_q <= active_i;
      shadow_past_q <= shadow_i;
      phase_past_q  <= phase_i;
      delay_past_q  <= adc_delay_i;
      if ((phase_i == PhFill) || (phase_i == PhFlattop) || (phase_i == PhDecay)) begin
        started_q <= 1'b1;
      end else if (phase_i == PhIdle) begin
        started_q <= 1'b0;
      end
      if (capture_i) begin
        in_flight_q <= 1'b1;
      end else if (dac_update_i) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // Triggers in status and done are ignored and counted: status_o is loaded
  // at the completion with those seen up to then, and a trigger in the done
  // cycle adds one to its count (and sets its flag) in the cycle after. Nothing
  // else of status_o changes then.
  function automatic status_t without_trig_count(input status_t status);
    status_t masked;
    masked                          = status;
    masked.rec.ignored_trigs        = '0;
    masked.rec.flags[SfTrigIgnored] = 1'b0;
    return masked;
  endfunction
  assign late_trig_counted = done_trig_q && status_i.rec.flags[SfTrigIgnored] &&
      (status_i.rec.ignored_trigs == status_past_q.rec.ignored_trigs + 16'd1) &&
      (without_trig_count(
      status_i
  ) == without_trig_count(
      status_past_q
  ));

  logic dac_zero;
  logic load_cycle_ok;
  assign dac_zero = (dac_i_i == '0) && (dac_q_i == '0);
  // The load comes at the pre-tick of wait-start, once per pulse, before its
  // first sample, with no sample in the controller, the emulator or the monitor.
  assign load_cycle_ok = pre_tick_i && (phase_i == PhWaitStart) && !started_q && !loaded_q &&
      !in_flight_q && !capture_i && !dac_update_i && mon_idle_i && !emu_busy_i;

`ifdef FORMAL
  if (CHECK_DRIVE) begin : g_drive
    // A non-zero DAC value belongs to a fill or flattop sample of a pulse whose
    // active set was loaded, decided in its DAC-load cycle, and is zero from the
    // third cycle after an abort or the synchronized interlock is seen.
    p_drive_zero_outside_fill_flat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dac_zero || drive_ok_q);
  end
  if (CHECK_SET) begin : g_set
    p_set_active_only_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_past_q || (active_i == active_past_q));
    p_set_load_in_load_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !load_active_i || load_cycle_ok);
    p_set_takes_shadow_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_past_q || (active_i == shadow_past_q));
    p_set_shadow_only_in_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !past_valid_q || (shadow_i == shadow_past_q) || (phase_past_q == PhFetch));
    p_set_delay_only_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_past_q || (adc_delay_i == delay_past_q));
  end
  if (CHECK_COUNT) begin : g_count
    // Accepted triggers minus completions is 0 or 1, and 1 exactly while busy.
    p_count_open_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd1);
    p_count_open_is_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q == 2'd1) == busy_i);
    p_count_completion_has_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !completed || (open_q == 2'd1));
    // status_o changes only at a completion, or in the cycle after it to count
    // a trigger seen in the done cycle.
    p_count_status_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !past_valid_q || (status_i == status_past_q) || completed || late_trig_counted);
    // irq_o rises only at a completion of a pulse with irq_en, is high at every
    // such completion, and falls only after an acknowledge.
    p_count_irq_rises_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(irq_i && !irq_past_q) || (completed && irq_en_q));
    p_count_irq_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(completed && irq_en_q) || irq_i);
    p_count_irq_falls_on_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(irq_past_q && !irq_i) || ack_past_q);
  end
`else
  // The same properties for simulation. Each one whose history or delay could
  // reach a cycle before a reset waits for past_valid_q (or past_valid2_q), so
  // no legal reset, however short, makes it fire.
  if (CHECK_DRIVE) begin : g_drive
    a_drive_zero_outside_fill_flat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !dac_zero |-> drive_ok_q);
    a_drive_zero_after_abort :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $rose(
        abort_i
    ) |-> ##2 (dac_zero || !past_valid2_q));
  end
  if (CHECK_SET) begin : g_set
    a_set_active_only_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
        active_i
    ) |-> $past(
        load_active_i
    ));
    a_set_load_in_load_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_active_i |-> load_cycle_ok);
    a_set_takes_shadow_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_active_i |=> !past_valid_q || (active_i == $past(
        shadow_i
    )));
    a_set_shadow_only_in_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
        shadow_i
    ) |-> $past(
        phase_i
    ) == PhFetch);
    a_set_delay_only_at_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
        adc_delay_i
    ) |-> $past(
        load_active_i
    ));
  end
  if (CHECK_COUNT) begin : g_count
    a_count_open_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd1);
    a_count_open_is_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q == 2'd1) == busy_i);
    a_count_completion_has_trigger :
    assert property (@(posedge clk_i) disable iff (!rst_ni) completed |-> open_q == 2'd1);
    a_count_status_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
        status_i
    ) |-> completed || late_trig_counted);
    a_count_irq_rises_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $rose(
        irq_i
    ) |-> completed && irq_en_q);
    a_count_irq_at_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni) completed && irq_en_q |-> irq_i);
    a_count_irq_falls_on_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $fell(
        irq_i
    ) |-> $past(
        irq_ack_i
    ));
  end
`endif

endmodule
