// Bounded liveness of the pulse life cycle (specification 8.1), on kudu_sequencer's ports: each
// non-idle phase ends once its own progress inputs have come, and a pulse reaches done within a
// bound of its start delay and length when the partners answer within the given bounds.
// One expression each under FORMAL; concurrent SVA otherwise. env_fault_o flags a partner that
// broke a bound (assumed never in the formal flow; in simulation it exempts that pulse).
module kudu_props_live #(
    parameter int unsigned SAMPLE_DIV  = 500,
    parameter int unsigned MAX_SAMPLES = 4096,
    // Tick to DAC update: 18 cycles plus the largest ADC delay (specification 7).
    parameter int unsigned DAC_MAX     = 18 + kudu_pkg::AdcDelayMax
) (
    input  logic                           clk_i,
    // The assertions' disable iff samples the reset on the clock; the counters reset on it
    // asynchronously, as the design's registers do.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           tick_i,
    input  logic                           pre_tick_i,
    input  logic                           dac_update_i,
    input  kudu_pkg::phase_e               phase_i,
    input  logic                           busy_i,
    input  logic                    [15:0] start_delay_i,
    input  logic                           fetch_start_i,
    input  logic                           fetch_done_i,
    // Only the error bits are read: they decide whether the fetched lengths run.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kudu_pkg::fetch_result_t        fetch_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    [15:0] fill_len_i,
    input  logic                    [15:0] flat_len_i,
    input  logic                    [15:0] decay_len_i,
    input  logic                           rd_idle_i,
    input  logic                           wr_idle_i,
    input  logic                           cap_idle_i,
    input  logic                           mon_idle_i,
    input  logic                           cap_overflow_i,
    input  logic                           stat_req_i,
    input  logic                           stat_done_i,
    // Partner bounds in cycles: descriptor fetch start to done, drain entry to every unit
    // idle, status request to done. The drain bound covers the fetch's (fetch_max <= drain_max).
    input  logic                    [15:0] fetch_max_i,
    input  logic                    [15:0] drain_max_i,
    input  logic                    [15:0] stat_max_i,
    output logic                           env_fault_o
);

  import kudu_pkg::*;

  if (DAC_MAX < 1 || DAC_MAX + 2 > SAMPLE_DIV) begin : g_bad_dac_max
    $fatal(1, "kudu_props_live: DAC_MAX must be 1 to SAMPLE_DIV - 2");
  end

  localparam int unsigned SinceW = $clog2(SAMPLE_DIV + 1);
  // Wide enough for the longest start delay and pulse, and three 16-bit partner bounds.
  localparam int unsigned AgeW = $clog2((65536 + MAX_SAMPLES) * SAMPLE_DIV + 3 * 65536) + 1;
  localparam int unsigned TickW = 18;  // start delay plus pulse length in ticks
  localparam int unsigned WaitW = 20;  // phase and partner waits, 16-bit bounds plus slack
  localparam logic [SinceW-1:0] Div = SinceW'(SAMPLE_DIV);
  localparam logic [WaitW-1:0] WaitMax = '1;

  // ---------------------------------------------------------------------------
  // Observed state: the sample clock, the pulse's age and ticks, each phase's age, and the
  // partners' outstanding requests.
  // ---------------------------------------------------------------------------
  logic   [SinceW-1:0] since_tick_q;  // cycles since the last tick; SAMPLE_DIV in a tick cycle
  logic                ticked_q;  // a tick has come since reset
  logic                dac_seen_q;  // a DAC update came since the last tick
  logic   [  AgeW-1:0] age_q;  // cycles since the trigger, 1 in the first busy cycle
  logic   [ TickW-1:0] ticks_q;  // ticks since the trigger, the trigger's own cycle excluded
  logic   [ TickW-1:0] n_all_q;  // the accepted lengths' sum, 0 before or without acceptance
  phase_e              phase_prev_q;
  logic   [ WaitW-1:0] phase_count_q;
  logic                fetch_wait_q;  // a fetch started and its done not yet seen
  logic   [ WaitW-1:0] fetch_age_q;
  logic                stat_wait_q;  // a status write requested and its done not yet seen
  logic   [ WaitW-1:0] stat_age_q;
  logic   [       1:0] idle_hist_q;  // every unit idle, one and two cycles ago
  logic   [       2:0] overflow_hist_q;  // capture overflow, one to three cycles ago
  logic                tick_bad_q;  // the sample clock broke its period since reset
  logic                pulse_ok_q;  // the partners kept their bounds in this pulse

  logic                pre_phase;
  logic                sample_phase;
  logic   [ WaitW-1:0] phase_age;  // 0 in the first cycle of a phase
  logic   [ TickW-1:0] delay_ticks;  // start_delay, 0 acting as 1
  logic   [ TickW-1:0] fetched_len;
  logic                fetch_ok;
  logic                units_idle;
  logic                tick_fault;
  logic                pulse_fault;
  logic                env_ok;
  logic   [  AgeW-1:0] run_bound;
  logic   [  AgeW-1:0] pulse_bound;

  assign pre_phase = (phase_i == PhFetch) || (phase_i == PhWaitStart);
  assign sample_phase = (phase_i == PhFill) || (phase_i == PhFlattop) || (phase_i == PhDecay);
  assign phase_age = (phase_i != phase_prev_q) ? '0 : phase_count_q;
  assign delay_ticks = (start_delay_i == '0) ? TickW'(1) : TickW'(start_delay_i);
  assign fetched_len = TickW'(fill_len_i) + TickW'(flat_len_i) + TickW'(decay_len_i);
  assign fetch_ok = !fetch_result_i.bus_err && !fetch_result_i.torn && !fetch_result_i.len_err &&
      !fetch_result_i.align_err;
  // The sequencer's own drain condition: no fetch outstanding and every partner idle.
  assign units_idle = rd_idle_i && wr_idle_i && cap_idle_i && mon_idle_i && !fetch_wait_q &&
      !fetch_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q    <= '0;
      ticked_q        <= 1'b0;
      dac_seen_q      <= 1'b0;
      age_q           <= '0;
      ticks_q         <= '0;
      n_all_q         <= '0;
      phase_prev_q    <= PhIdle;
      phase_count_q   <= '0;
      fetch_wait_q    <= 1'b0;
      fetch_age_q     <= '0;
      stat_wait_q     <= 1'b0;
      stat_age_q      <= '0;
      idle_hist_q     <= '0;
      overflow_hist_q <= '0;
      tick_bad_q      <= 1'b0;
      pulse_ok_q      <= 1'b1;
    end else begin
      if (tick_i) begin
        since_tick_q <= SinceW'(1);
        ticked_q     <= 1'b1;
        dac_seen_q   <= 1'b0;
      end else begin
        if (since_tick_q != Div) begin
          since_tick_q <= since_tick_q + SinceW'(1);
        end
        if (dac_update_i) begin
          dac_seen_q <= 1'b1;
        end
      end
      if (phase_i == PhIdle) begin
        age_q   <= AgeW'(1);
        ticks_q <= '0;
        n_all_q <= '0;
      end else begin
        age_q   <= age_q + AgeW'(1);
        ticks_q <= ticks_q + TickW'(tick_i);
        // Only a descriptor that can be accepted runs samples.
        if (fetch_done_i && (phase_i == PhFetch) && fetch_ok) begin
          n_all_q <= fetched_len;
        end
      end
      phase_prev_q  <= phase_i;
      phase_count_q <= (phase_age == WaitMax) ? WaitMax : phase_age + WaitW'(1);
      fetch_wait_q  <= (fetch_start_i || fetch_wait_q) && !fetch_done_i;
      if (fetch_start_i) begin
        fetch_age_q <= WaitW'(1);
      end else if (fetch_age_q != WaitMax) begin
        fetch_age_q <= fetch_age_q + WaitW'(1);
      end
      stat_wait_q <= (stat_req_i || stat_wait_q) && !stat_done_i;
      if (stat_req_i) begin
        stat_age_q <= WaitW'(1);
      end else if (stat_age_q != WaitMax) begin
        stat_age_q <= stat_age_q + WaitW'(1);
      end
      idle_hist_q     <= {idle_hist_q[0], units_idle};
      overflow_hist_q <= {overflow_hist_q[1:0], cap_overflow_i};
      if (tick_fault) begin
        tick_bad_q <= 1'b1;
      end
      pulse_ok_q <= (phase_i == PhIdle) || (pulse_ok_q && !pulse_fault);
    end
  end

  // ---------------------------------------------------------------------------
  // Partner bounds. The sample clock ticks every SAMPLE_DIV cycles with the pre-tick just
  // before, and each sample's DAC update comes once, 1 to DAC_MAX cycles after its tick. The
  // fetch, the status write and the drain's partners answer within their bounds, and an
  // accepted descriptor has 1 to MAX_SAMPLES samples (specification 8.4).
  // ---------------------------------------------------------------------------
  always_comb begin
    tick_fault = (tick_i != (since_tick_q == Div)) ||
        (pre_tick_i != (since_tick_q == Div - SinceW'(1))) || (since_tick_q > Div);
    if (ticked_q && !tick_i) begin
      tick_fault = tick_fault || (dac_update_i && (dac_seen_q || (since_tick_q > SinceW'(DAC_MAX)))) ||
          (!dac_update_i && !dac_seen_q && (since_tick_q == SinceW'(DAC_MAX)));
    end
    if (!ticked_q || tick_i) begin
      tick_fault = tick_fault || dac_update_i;
    end
    pulse_fault = (fetch_done_i && !fetch_wait_q) ||
        (fetch_wait_q && !fetch_done_i && (fetch_age_q >= WaitW'(fetch_max_i))) ||
        (stat_done_i && !stat_wait_q) ||
        (stat_wait_q && !stat_done_i && (stat_age_q >= WaitW'(stat_max_i))) ||
        ((phase_i == PhDrain) && (phase_age >= WaitW'(drain_max_i)) &&
         !(rd_idle_i && wr_idle_i && cap_idle_i && mon_idle_i)) ||
        (fetch_done_i && (phase_i == PhFetch) && fetch_ok &&
         ((fetched_len == '0) || (fetched_len > TickW'(MAX_SAMPLES))));
  end
  assign env_fault_o = tick_fault || pulse_fault;
  assign env_ok = !tick_bad_q && pulse_ok_q;

  // The bound: the start delay's ticks, the samples' ticks and the last DAC update, the drain
  // (two settle cycles, the partners, one re-settle after an overflow of the last push), the
  // status write and the done cycle.
  assign run_bound = (n_all_q == '0) ? '0 :
      AgeW'(n_all_q - TickW'(1)) * AgeW'(SAMPLE_DIV) + AgeW'(DAC_MAX) + AgeW'(1);
  assign pulse_bound = AgeW'(delay_ticks) * AgeW'(SAMPLE_DIV) + run_bound + AgeW'(drain_max_i) +
      AgeW'(stat_max_i) + AgeW'(6);

`ifdef FORMAL
  // Fetch and wait-start end by the start_delay-th tick after the trigger.
  p_pre_within_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pre_phase || (ticks_q < delay_ticks));
  // Fill, flattop and decay take n_all ticks and end at the last sample's DAC update.
  p_run_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sample_phase || (ticks_q < delay_ticks + n_all_q));
  p_run_ends_at_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sample_phase && (ticks_q == delay_ticks + n_all_q - TickW'(1)) && dac_seen_q));
  // The drain ends once every unit has been idle two cycles, its settle cycles passed and no
  // overflow restarted them.
  p_drain_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_i == PhDrain) && (phase_age >= WaitW'(3)) && (idle_hist_q == 2'b11) &&
      (overflow_hist_q == '0)));
  // Status lasts only while its write is outstanding; done one cycle.
  p_status_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !((phase_i == PhStatus) && (phase_age != '0) && !stat_wait_q));
  p_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((phase_i == PhDone) && (phase_age != '0)));
  // With the partners in bounds: the drain and status phases' lengths, and the whole pulse.
  p_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(env_ok && (phase_i == PhDrain) && (phase_age > WaitW'(drain_max_i) + WaitW'(4))));
  p_status_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(env_ok && (phase_i == PhStatus) && (phase_age > WaitW'(stat_max_i))));
  p_pulse_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(env_ok && busy_i && (age_q > pulse_bound)));
`else
  a_pre_within_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pre_phase |-> ticks_q < delay_ticks);
  a_run_ticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_phase |-> ticks_q < delay_ticks + n_all_q);
  a_run_ends_at_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sample_phase && ticks_q == delay_ticks + n_all_q - TickW'(1) |-> !dac_seen_q);
  a_drain_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_i == PhDrain && phase_age >= WaitW'(3) && overflow_hist_q == '0 |-> idle_hist_q != 2'b11);
  a_status_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_i == PhStatus && phase_age != '0 |-> stat_wait_q);
  a_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_i == PhDone |-> phase_age == '0);
  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    env_ok && phase_i == PhDrain |-> phase_age <= WaitW'(drain_max_i) + WaitW'(4));
  a_status_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    env_ok && phase_i == PhStatus |-> phase_age <= WaitW'(stat_max_i));
  a_pulse_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_ok && busy_i |-> age_q <= pulse_bound);
`endif

endmodule
