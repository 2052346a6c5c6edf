// The pulse life cycle's liveness properties of flow/formal/live.sby, run in simulation: bound
// into kudu_llrf on the sequencer's nets. The partner bounds are generous (16,384 cycles for the
// drain), so a pulse whose partners stalled past them is exempt from the cycle bounds only.
bind kudu_llrf kudu_props_live #(
    .SAMPLE_DIV (SAMPLE_DIV),
    .MAX_SAMPLES(MAX_SAMPLES)
) u_live_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tick_i        (tick),
    .pre_tick_i    (pre_tick),
    .dac_update_i  (dac_update),
    .phase_i       (phase_o),
    .busy_i        (busy),
    .start_delay_i (cfg_sampled.start_delay),
    .fetch_start_i (fetch_start),
    .fetch_done_i  (fetch_done),
    .fetch_result_i(fetch_result),
    .fill_len_i    (shadow.fill_len),
    .flat_len_i    (shadow.flat_len),
    .decay_len_i   (shadow.decay_len),
    .rd_idle_i     (rd_idle),
    .wr_idle_i     (wr_idle),
    .cap_idle_i    (cap_idle),
    .mon_idle_i    (mon_idle),
    .cap_overflow_i(cap_overflow),
    .stat_req_i    (stat_req),
    .stat_done_i   (stat_done),
    .fetch_max_i   (16'd4096),
    .drain_max_i   (16'd16384),
    .stat_max_i    (16'd4096),
    .env_fault_o   ()
);
