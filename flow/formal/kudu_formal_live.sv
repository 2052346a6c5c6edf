// Formal harness for the pulse life cycle's bounded liveness: kudu_sequencer with every input
// free but its progress inputs, which keep the partner bounds of kudu_props_live (one tick every
// SAMPLE_DIV cycles, the DAC update within DAC_MAX, the fetch, drain and status partners within
// bounds that are free constants). Helper invariants below carry the k-induction.
module kudu_formal_live #(
    parameter int unsigned SAMPLE_DIV  = 128,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned DAC_MAX     = 18 + kudu_pkg::AdcDelayMax,
    // 1: the witness that a pulse of two or more samples takes exactly its bound, written as
    // the assertion that it never does, so that the bounded search's counterexample is it.
    parameter bit          WITNESS     = 1'b0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input kudu_pkg::cfg_t                 cfg_i,
    input logic                           trig_i,
    input logic                           interlock_i,
    input logic                           tick_i,
    input logic                           pre_tick_i,
    input logic                           upd_load_i,
    input logic                           dac_update_i,
    input logic                           sat_i,
    input logic                           fetch_done_i,
    input kudu_pkg::fetch_result_t        fetch_result_i,
    input kudu_pkg::desc_t                shadow_i,
    input logic                           pf_primed_i,
    input logic                           pf_entry_valid_i,
    input logic                           cap_overflow_i,
    input logic                           cap_wr_err_i,
    input logic                           cap_idle_i,
    input logic                           rd_err_i,
    input logic                           rd_idle_i,
    input logic                           wr_idle_i,
    input logic                           stat_done_i,
    input logic                           stat_err_i,
    input logic                    [31:0] peak_drive_sq_i,
    input logic                    [31:0] peak_field_sq_i,
    input logic                    [15:0] emu_sat_count_i,
    input logic                           emu_state_sat_i,
    input logic                           emu_out_sat_i,
    input logic                           mon_idle_i,
    input logic                           irq_ack_i
);

  import kudu_pkg::*;

  // The partner bounds: any values, fixed for the whole trace (registers that start free and
  // hold, as the formal flow's solvers leave an unreset register's first value open).
  logic [15:0] fetch_max;
  logic [15:0] drain_max;
  logic [15:0] stat_max;

  always_ff @(posedge clk_i) begin
    fetch_max <= fetch_max;
    drain_max <= drain_max;
    stat_max  <= stat_max;
  end

  cfg_t   cfg_sampled;
  logic   fetch_start;
  logic   stat_req;
  phase_e phase;
  logic   busy;
  logic   env_fault;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_sequencer #(
      .AXI_AW     (32),
      .MAX_SAMPLES(MAX_SAMPLES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .trig_i          (trig_i),
      .interlock_i     (interlock_i),
      .tick_i          (tick_i),
      .pre_tick_i      (pre_tick_i),
      .upd_load_i      (upd_load_i),
      .dac_update_i    (dac_update_i),
      .sat_i           (sat_i),
      .cfg_o           (cfg_sampled),
      .fetch_start_o   (fetch_start),
      .fetch_abort_o   (),
      .fetch_done_i    (fetch_done_i),
      .fetch_result_i  (fetch_result_i),
      .shadow_i        (shadow_i),
      .load_active_o   (),
      .pf_start_o      (),
      .pf_abort_o      (),
      .pf_primed_i     (pf_primed_i),
      .pf_entry_valid_i(pf_entry_valid_i),
      .pop_o           (),
      .cap_start_o     (),
      .cap_abort_o     (),
      .cap_overflow_i  (cap_overflow_i),
      .cap_wr_err_i    (cap_wr_err_i),
      .cap_idle_i      (cap_idle_i),
      .rd_err_i        (rd_err_i),
      .rd_idle_i       (rd_idle_i),
      .wr_idle_i       (wr_idle_i),
      .stat_req_o      (stat_req),
      .stat_addr_o     (),
      .stat_rec_o      (),
      .stat_done_i     (stat_done_i),
      .stat_err_i      (stat_err_i),
      .peak_drive_sq_i (peak_drive_sq_i),
      .peak_field_sq_i (peak_field_sq_i),
      .emu_sat_count_i (emu_sat_count_i),
      .emu_state_sat_i (emu_state_sat_i),
      .emu_out_sat_i   (emu_out_sat_i),
      .mon_idle_i      (mon_idle_i),
      .adc_delay_o     (),
      .role_o          (),
      .force_zero_o    (),
      .phase_o         (phase),
      .busy_o          (busy),
      .irq_o           (),
      .status_o        (),
      .irq_ack_i       (irq_ack_i)
  );

  kudu_props_live #(
      .SAMPLE_DIV (SAMPLE_DIV),
      .MAX_SAMPLES(MAX_SAMPLES),
      .DAC_MAX    (DAC_MAX)
  ) u_live (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .pre_tick_i    (pre_tick_i),
      .dac_update_i  (dac_update_i),
      .phase_i       (phase),
      .busy_i        (busy),
      .start_delay_i (cfg_sampled.start_delay),
      .fetch_start_i (fetch_start),
      .fetch_done_i  (fetch_done_i),
      .fetch_result_i(fetch_result_i),
      .fill_len_i    (shadow_i.fill_len),
      .flat_len_i    (shadow_i.flat_len),
      .decay_len_i   (shadow_i.decay_len),
      .rd_idle_i     (rd_idle_i),
      .wr_idle_i     (wr_idle_i),
      .cap_idle_i    (cap_idle_i),
      .mon_idle_i    (mon_idle_i),
      .cap_overflow_i(cap_overflow_i),
      .stat_req_i    (stat_req),
      .stat_done_i   (stat_done_i),
      .fetch_max_i   (fetch_max),
      .drain_max_i   (drain_max),
      .stat_max_i    (stat_max),
      .env_fault_o   (env_fault)
  );

  // The environment keeps its bounds; a fetch answers within the drain's bound too, and
  // every partner takes at least one cycle.
  always_comb begin
    if (rst_ni) begin
      assume (!env_fault);
    end
    assume (fetch_max != '0);
    assume (fetch_max <= drain_max);
    assume (stat_max != '0);
  end

  // ---------------------------------------------------------------------------
  // Helper invariants, proved with the properties. They tie the sequencer's counters (start
  // delay, samples left, settle, pending requests) to the observed ticks and ages, and bound
  // the age by the time still to run in each phase.
  // ---------------------------------------------------------------------------
  // Wide enough for the longest start delay and pulse, and three 16-bit partner bounds.
  localparam int unsigned AgeW = $clog2((65536 + MAX_SAMPLES) * SAMPLE_DIV + 3 * 65536) + 1;
  localparam int unsigned TickW = 18;

  logic [AgeW-1:0] div;
  logic [AgeW-1:0] age;
  logic [AgeW-1:0] delay_ticks;
  logic [AgeW-1:0] n_all;
  logic [AgeW-1:0] n_run;  // samples this pulse runs: n_all once fetched, else 1
  logic [AgeW-1:0] ticks;
  logic [AgeW-1:0] to_tick;  // cycles to the next tick, 0 in a tick cycle
  logic [AgeW-1:0] last_tick_age;  // the latest age the last sample's tick may come at
  logic [AgeW-1:0] drain_entry_bound;
  logic [AgeW-1:0] rem_total;
  logic [AgeW-1:0] phase_age;
  logic            pre_phase;
  logic            sample_phase;

  assign div = AgeW'(SAMPLE_DIV);
  assign age = u_live.age_q;
  assign delay_ticks = AgeW'(u_live.delay_ticks);
  assign n_all = AgeW'(u_live.n_all_q);
  assign n_run = (n_all == '0) ? AgeW'(1) : n_all;
  assign ticks = AgeW'(u_live.ticks_q);
  assign to_tick = tick_i ? '0 : div - AgeW'(u_live.since_tick_q);
  assign last_tick_age = (delay_ticks + n_run - AgeW'(1)) * div;
  assign drain_entry_bound = delay_ticks * div + u_live.run_bound;
  assign rem_total = AgeW'(u_dut.rem_fill_q) + AgeW'(u_dut.rem_flat_q) + AgeW'(u_dut.rem_decay_q);
  assign phase_age = AgeW'(u_live.phase_age);
  assign pre_phase = (phase == PhFetch) || (phase == PhWaitStart);
  assign sample_phase = (phase == PhFill) || (phase == PhFlattop) || (phase == PhDecay);

  if (WITNESS) begin : g_witness
    w_case_never_happens :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((phase == PhDone) && (n_all >= AgeW'(2)) && (age == u_live.pulse_bound)));
  end else begin : g_helpers
    h_env_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_live.env_ok);
    h_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy == (phase != PhIdle));
    h_since_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (AgeW'(u_live.since_tick_q) <= div) && (u_live.ticked_q || !u_live.dac_seen_q));
    // Start delay: the sequencer's count is the ticks still to come; the load comes at the
    // pre-tick, so a tick never finds the last count unloaded.
    h_delay_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pre_phase || (AgeW'(u_dut.delay_left_q) + ticks == delay_ticks));
    h_no_missed_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pre_phase && !u_dut.run_q && (u_dut.delay_left_q == 16'd1) && tick_i));
    h_loaded_at_tick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((phase == PhWaitStart) && u_dut.run_q) || (tick_i && (u_dut.delay_left_q == 16'd1)));
    h_fetch_unfetched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(phase == PhFetch) || (n_all == '0)) && (n_all <= AgeW'(MAX_SAMPLES)));
    // Samples: those not yet started and those started make n_all.
    h_wait_rem :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase == PhWaitStart) ||
      ((rem_total == n_all) && (n_all != '0) && (n_all <= AgeW'(MAX_SAMPLES))));
    h_run_rem :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sample_phase || ((rem_total + ticks + AgeW'(1) == delay_ticks + n_all) &&
        (u_dut.run_q == (rem_total != '0)) && (n_all != '0) && (n_all <= AgeW'(MAX_SAMPLES)) &&
        u_live.ticked_q));
    // Age against the time left to the last sample's tick, then to its DAC update.
    h_age_to_last_tick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pre_phase || (sample_phase && u_dut.run_q)) ||
      (age + (delay_ticks + n_run - AgeW'(2) - ticks) * div + to_tick <= last_tick_age));
    h_after_last_tick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sample_phase && !u_dut.run_q) ||
      ((AgeW'(u_live.since_tick_q) <= AgeW'(DAC_MAX)) && !tick_i && u_live.ticked_q &&
        (ticks + AgeW'(1) == delay_ticks + n_all)));
    h_age_after_last_tick :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sample_phase && !u_dut.run_q) || (age <= last_tick_age + AgeW'(u_live.since_tick_q)));
    // Drain and status: the age at entry and the requests outstanding.
    h_fetch_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.fetch_pending_q == (u_live.fetch_wait_q || fetch_start)) &&
      (!u_live.fetch_wait_q || (u_live.fetch_age_q <= 20'(fetch_max))));
    h_fetch_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_start || ((phase == PhFetch) && (age == AgeW'(1)) && !u_live.fetch_wait_q));
    h_fetch_wait_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pre_phase && u_live.fetch_wait_q) ||
      (AgeW'(u_live.fetch_age_q) + AgeW'(1) == age));
    h_fetch_wait_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((phase == PhDrain) && u_live.fetch_wait_q) ||
      (AgeW'(u_live.fetch_age_q) >= phase_age + AgeW'(1)));
    h_no_fetch_after_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase == PhFetch) || (phase == PhDrain) || (!u_live.fetch_wait_q && !u_dut.fetch_pending_q));
    h_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.quiet_q == u_live.idle_hist_q[0]) && (u_dut.settle_q <= 2'd2));
    // The settle count runs from the drain's entry or from the overflow that restarted it.
    h_settle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((phase == PhDrain) || (u_dut.settle_q == '0)) &&
      ((u_dut.settle_q == '0) || (phase_age + AgeW'(u_dut.settle_q) == AgeW'(2)) ||
        ((u_dut.settle_q == 2'd2) && u_live.overflow_hist_q[0] && !u_dut.flags_q[SfDone]) ||
        ((u_dut.settle_q == 2'd1) && u_live.overflow_hist_q[1] && !u_dut.flags_q[SfDone])));
    // Every unit idle from the drain bound on, so the drain's first chance to end is one cycle
    // later; only an overflow of the last push, then, restarts the settle cycles, once.
    h_drain_late :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((phase == PhDrain) && (phase_age > AgeW'(drain_max))) ||
      (u_live.idle_hist_q[0] && ((phase_age == AgeW'(drain_max) + AgeW'(1)) ||
        ((u_live.idle_hist_q == 2'b11) && !u_dut.flags_q[SfDone] &&
          (AgeW'(u_dut.settle_q) + phase_age <= AgeW'(drain_max) + AgeW'(4))))));
    h_drain_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase == PhDrain) || (age <= drain_entry_bound + phase_age));
    h_stat_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_dut.stat_pending_q == (u_live.stat_wait_q || stat_req)) &&
      (!u_live.stat_wait_q || ((phase == PhStatus) && (AgeW'(u_live.stat_age_q) == phase_age))) &&
      (!stat_req || ((phase == PhStatus) && (phase_age == '0))));
    h_status_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase == PhStatus) ||
      (age <= drain_entry_bound + AgeW'(drain_max) + AgeW'(5) + phase_age));
  end

endmodule
