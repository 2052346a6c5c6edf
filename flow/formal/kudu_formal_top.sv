// Formal harness for the top-level proofs of kudu_llrf: the whole control
// (sequencer, fetch, prefetch, capture, AXI master, timer, monitor) runs as is,
// the per-sample arithmetic stands in free (kudu_formal_top_*.sv), and a legal
// but arbitrary AXI4 slave answers. Properties: kudu_formal_top_sva.sv.
module kudu_formal_top #(
    parameter int unsigned SAMPLE_DIV  = 128,
    parameter int unsigned MAX_SAMPLES = 4096,
    parameter int unsigned BURST_LEN   = 8,
    parameter bit          CHECK_DRIVE = 1'b1,
    parameter bit          CHECK_SET   = 1'b1,
    parameter bit          CHECK_COUNT = 1'b1,
    // Witness search (0: none): one reachability check, written as the
    // assertion that the case never happens, so that a bounded check's
    // counterexample is the witness; 1 drive in fill, 2 drive when an abort
    // ages, 3 active-set load, 4 a completion raising the interrupt.
    parameter int unsigned WITNESS     = 0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    // Every pin of the block is free, the AXI responses within the rules below.
    input kudu_pkg::cfg_t            cfg_i,
    input logic                      trig_i,
    input logic                      interlock_i,
    input logic signed        [17:0] adc_data_i,
    input logic signed        [17:0] ext_drive_i_i,
    input logic signed        [17:0] ext_drive_q_i,
    input kudu_pkg::axi_rsp_t        axi_rsp_i,
    input logic                      irq_ack_i
);

  import kudu_pkg::*;

  localparam int unsigned DataW = 18;
  localparam int unsigned SlaveDepth = MaxOutstanding;  // bursts the slave takes at once
  localparam int unsigned SlotW = $clog2(SlaveDepth);
  localparam int unsigned OwedW = $clog2(SlaveDepth + 1);
  localparam logic [OwedW-1:0] OwedMax = OwedW'(SlaveDepth);

  axi_req_t                axi_req;
  logic                    irq;
  logic                    busy;
  phase_e                  phase;
  status_t                 status;
  logic                    dac_update;
  logic signed [DataW-1:0] dac_i;
  logic signed [DataW-1:0] dac_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_llrf #(
      .DATA_W     (DataW),
      .STATE_W    (32),
      .AXI_DW     (64),
      .MAX_SAMPLES(MAX_SAMPLES),
      .SAMPLE_DIV (SAMPLE_DIV),
      .AXI_AW     (32),
      .AXI_IW     (4),
      .BURST_LEN  (BURST_LEN),
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t)
  ) u_llrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .trig_i       (trig_i),
      .interlock_i  (interlock_i),
      .adc_strobe_o (),
      .adc_data_i   (adc_data_i),
      .dac_update_o (dac_update),
      .dac_i_o      (dac_i),
      .dac_q_o      (dac_q),
      .ext_drive_i_i(ext_drive_i_i),
      .ext_drive_q_i(ext_drive_q_i),
      .emu_if_o     (),
      .emu_v_valid_o(),
      .emu_v_i_o    (),
      .emu_v_q_o    (),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp_i),
      .irq_o        (irq),
      .irq_ack_i    (irq_ack_i),
      .busy_o       (busy),
      .phase_o      (phase),
      .status_o     (status),
      .mon_valid_o  (),
      .mon_u_i_o    (),
      .mon_u_q_o    (),
      .mon_v_i_o    (),
      .mon_v_q_o    (),
      .mon_index_o  (),
      .mon_phase_o  (),
      .mon_first_o  (),
      .mon_last_o   ()
  );

  // ---------------------------------------------------------------------------
  // AXI4 slave rules. The slave may stall every channel for any time, answer
  // with any RRESP or BRESP (errors included) and any data; it answers only what
  // it was given: R beats in order for accepted AR bursts, exactly len + 1 of
  // them with RLAST on the last, B only after both the AW and the last W beat of
  // a burst, ID 0 as issued (one ID per direction). It takes at most four bursts
  // per direction at a time, the master's own limit, so its queue cannot wrap.
  // RREADY and BREADY are always high (the master's rule), so every R or B beat
  // is a handshake and the AXI hold rules for R and B have nothing to hold.
  // ---------------------------------------------------------------------------
  logic [7:0] ar_len_q[SlaveDepth];
  logic [SlotW-1:0] ar_wr_slot_q;
  logic [SlotW-1:0] ar_rd_slot_q;
  logic [OwedW-1:0] ar_owed_q;  // AR bursts accepted, not yet ended by RLAST
  logic [7:0] r_beat_q;  // R beats of the head burst already returned
  logic [OwedW-1:0] aw_owed_q;  // AW bursts accepted, B not yet given
  logic [OwedW-1:0] wlast_owed_q;  // bursts whose last W beat was taken, B not yet given
  logic ar_hs;
  logic aw_hs;
  logic wlast_hs;
  logic r_hs;
  logic b_hs;

  assign ar_hs = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign aw_hs = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign wlast_hs = axi_req.w_valid && axi_rsp_i.w_ready && axi_req.w.last;
  assign r_hs = axi_rsp_i.r_valid && axi_req.r_ready;
  assign b_hs = axi_rsp_i.b_valid && axi_req.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SlaveDepth; slot++) begin
        ar_len_q[slot] <= '0;
      end
      ar_wr_slot_q <= '0;
      ar_rd_slot_q <= '0;
      ar_owed_q    <= '0;
      r_beat_q     <= '0;
      aw_owed_q    <= '0;
      wlast_owed_q <= '0;
    end else begin
      if (ar_hs) begin
        ar_len_q[ar_wr_slot_q] <= axi_req.ar.len;
        ar_wr_slot_q <= ar_wr_slot_q + SlotW'(1);
      end
      if (r_hs) begin
        if (axi_rsp_i.r.last) begin
          r_beat_q     <= '0;
          ar_rd_slot_q <= ar_rd_slot_q + SlotW'(1);
        end else begin
          r_beat_q <= r_beat_q + 8'd1;
        end
      end
      ar_owed_q    <= ar_owed_q + OwedW'(ar_hs) - OwedW'(r_hs && axi_rsp_i.r.last);
      aw_owed_q    <= aw_owed_q + OwedW'(aw_hs) - OwedW'(b_hs);
      wlast_owed_q <= wlast_owed_q + OwedW'(wlast_hs) - OwedW'(b_hs);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // R: only for an AR accepted in an earlier cycle, in order, RLAST exactly
      // on the burst's last beat, ID 0.
      if (axi_rsp_i.r_valid) begin
        assume (ar_owed_q != '0);
        assume (axi_rsp_i.r.last == (r_beat_q == ar_len_q[ar_rd_slot_q]));
        assume (axi_rsp_i.r.id == '0);
      end
      // B: only after the burst's AW and its last W beat, ID 0.
      if (axi_rsp_i.b_valid) begin
        assume (aw_owed_q != '0);
        assume (wlast_owed_q != '0);
        assume (axi_rsp_i.b.id == '0);
      end
      // At most four bursts per direction at the slave.
      if (axi_rsp_i.ar_ready) begin
        assume (ar_owed_q != OwedMax);
      end
      if (axi_rsp_i.aw_ready) begin
        assume (aw_owed_q != OwedMax);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The properties, on the top level's own nets.
  // ---------------------------------------------------------------------------
  kudu_formal_top_sva #(
      .DATA_W     (DataW),
      .CHECK_DRIVE(CHECK_DRIVE),
      .CHECK_SET  (CHECK_SET),
      .CHECK_COUNT(CHECK_COUNT)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .trig_i       (trig_i),
      .interlock_i  (interlock_i),
      .cfg_enable_i (cfg_i.enable),
      .cfg_irq_en_i (cfg_i.irq_en),
      .busy_i       (busy),
      .phase_i      (phase),
      .dac_update_i (dac_update),
      .dac_i_i      (dac_i),
      .dac_q_i      (dac_q),
      .irq_i        (irq),
      .irq_ack_i    (irq_ack_i),
      .status_i     (status),
      .capture_i    (u_llrf.capture),
      .pre_tick_i   (u_llrf.pre_tick),
      .upd_load_i   (u_llrf.upd_load),
      .abort_i      (u_llrf.pf_abort),
      .load_active_i(u_llrf.load_active),
      .adc_delay_i  (u_llrf.adc_delay),
      .shadow_i     (u_llrf.shadow),
      .active_i     (u_llrf.active),
      .mon_idle_i   (u_llrf.mon_idle),
      .emu_busy_i   (u_llrf.emu_busy)
  );

  // ---------------------------------------------------------------------------
  // Invariants for the inductive step, proved with the properties. They tie the
  // sample schedule of each unit to the timer's count (the capture comes
  // delay cycles after the tick, the DAC-load cycle 17 later, the update 18,
  // the emulator's result 59, the monitor's squares 19 to 25), and the
  // sequencer's abort and fetch bookkeeping to its phase.
  // ---------------------------------------------------------------------------
  localparam int unsigned CountW = $clog2(SAMPLE_DIV);
  localparam int unsigned LCtrl = 18;  // capture to DAC update (kudu_ctrl_path)
  localparam int unsigned EmuResult = LCtrl + 41;  // capture to emulator result
  localparam int unsigned MonStages = 7;  // monitor statistics stages after the update
  localparam logic [CountW-1:0] LastCount = CountW'(SAMPLE_DIV - 1);

  logic   [CountW-1:0] count;
  logic   [CountW-1:0] delay;
  logic                ticked;
  logic   [   LCtrl:1] sched;
  phase_e              seq_phase;
  logic                run_phase;
  logic                beat_write;

  assign count = u_llrf.u_timer.count_q;
  assign delay = CountW'(u_llrf.u_timer.delay_eff);
  assign ticked = u_llrf.u_timer.ticked_q;
  assign sched = u_llrf.u_ctrl.sched_q;
  assign seq_phase = u_llrf.u_sequencer.phase_q;
  assign run_phase = (seq_phase == PhFetch) || (seq_phase == PhWaitStart) ||
      (seq_phase == PhFill) || (seq_phase == PhFlattop) || (seq_phase == PhDecay);
  assign beat_write = u_llrf.u_desc_fetch.beat_write;

  if (CHECK_DRIVE || CHECK_SET) begin : g_timing
    h_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count <= LastCount);
    h_tick_at_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_llrf.u_timer.tick_q == (ticked && (count == '0)));
    h_pre_tick_at_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_llrf.u_timer.pre_tick_q == (count == LastCount));
    for (genvar stage = 1; stage <= LCtrl; stage++) begin : g_sched
      h_sched_at_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !sched[stage] || (ticked && (count == delay + CountW'(stage))));
    end
    h_update_last_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dac_update == sched[LCtrl]);
    h_in_flight_is_schedule :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_props.in_flight_q == (sched != '0));
  end

  if (CHECK_SET) begin : g_set_helpers
    h_emu_busy_at_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_emulator.busy_q ||
        (ticked && (count == delay + CountW'(LCtrl) + CountW'(u_llrf.u_emulator.count_q))));
    h_emu_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_emulator.busy_q ||
        ((u_llrf.u_emulator.count_q != '0) && (32'(u_llrf.u_emulator.count_q) <= EmuResult - LCtrl - 1)));
    h_emu_result_at_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_emulator.v_valid_q || (ticked && (count == delay + CountW'(EmuResult))));
    for (genvar stage = 0; stage < MonStages; stage++) begin : g_mon
      h_mon_stat_at_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_llrf.u_monitor.stat_q[stage] ||
          (ticked && (count == delay + CountW'(LCtrl + 1 + stage))));
    end
    h_mon_pending_with_emulator :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_monitor.emu_pending_q || u_llrf.u_emulator.busy_q ||
        u_llrf.u_emulator.v_valid_q);
    // No sample has started, nor a load happened, before the first sample's tick.
    h_not_started_before_samples :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((seq_phase == PhFetch) || (seq_phase == PhWaitStart)) || !u_props.started_q);
    h_not_loaded_in_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seq_phase != PhFetch) || !u_props.loaded_q);
    h_loaded_runs :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((seq_phase == PhWaitStart) && u_props.loaded_q) || u_llrf.u_sequencer.run_q);
    // The descriptor fetch runs only while the sequencer waits for it: in
    // fetch, or in drain after an abort, which the fetch sees.
    h_fetch_pending_is_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_llrf.u_sequencer.fetch_pending_q == ((u_llrf.u_desc_fetch.state_q != 3'd0) ||
        u_llrf.u_desc_fetch.done_q || u_llrf.u_sequencer.fetch_start_q));
    h_fetch_pending_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_sequencer.fetch_pending_q || (seq_phase == PhFetch) ||
        ((seq_phase == PhDrain) && u_llrf.u_sequencer.fetch_abort_q));
    h_beat_write_in_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !beat_write || (seq_phase == PhFetch));
  end

  if (CHECK_DRIVE || CHECK_SET) begin : g_abort_helpers
    // The abort levels are low in idle and in every run phase.
    h_abort_levels_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(run_phase || (seq_phase == PhIdle)) ||
        (!u_llrf.u_sequencer.pf_abort_q && !u_llrf.u_sequencer.fetch_abort_q));
  end

  if (CHECK_DRIVE) begin : g_drive_helpers
    // The abort level rises only in the cycle after an abort is seen (the
    // interlock forces the drive off in every phase, so the force cause is
    // seen without an abort too), and drive is forced off one cycle after that.
    h_abort_rise_is_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_props.abort_rise || u_llrf.u_sequencer.abort_d1_q);
    h_abort_forces_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_props.abort_age2_q || u_llrf.u_sequencer.force_zero_q);
    // The interlock model follows the block's synchronizer, and the level seen
    // forces the drive off two cycles later, in every phase.
    h_interlock_meta :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_props.ilk_meta_q == u_llrf.u_interlock_sync.meta_q);
    h_interlock_sync :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_props.ilk_sync_q == u_llrf.interlock_sync);
    h_interlock_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_props.ilk_seen_d1_q || u_llrf.u_sequencer.abort_d1_q);
    h_interlock_forces_zero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_props.ilk_seen_d2_q || u_llrf.u_sequencer.force_zero_q);
    // Samples run only in a pulse whose active set was loaded.
    h_samples_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((seq_phase == PhFill) || (seq_phase == PhFlattop) || (seq_phase == PhDecay) ||
        u_llrf.u_sequencer.run_q) || u_props.loaded_q);
    // The last sample's role, held after a normal end, sees no DAC-load cycle
    // before the next tick clears it.
    h_held_role_after_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_sequencer.f_last_role_held_q ||
        ((count == '0) || (count > delay + CountW'(LCtrl))));
    h_held_role_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_llrf.u_sequencer.f_last_role_held_q || (sched[LCtrl-1:1] == '0));
  end

  // ---------------------------------------------------------------------------
  // Witnesses: each property's interesting case happens at all within the
  // environment above, so no proof passes vacuously.
  // ---------------------------------------------------------------------------
  if (WITNESS != 0) begin : g_witness
    // A fixed, well-formed run: one pulse of one fill sample from a descriptor
    // with equal tags at 0x1000, tables and capture off, a slave that answers
    // every request at once with OKAY; the interlock stays free. The trigger
    // line rises once and stays high (the edge detector resets high, so a line
    // high from the reset release is no edge). These only narrow the traces,
    // so a case reached here is reached in the proofs' environment, and the
    // bounded search stays short.
    logic trig_seen_q;  // trig_i was high at an earlier edge out of reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trig_seen_q <= 1'b0;
      end else if (trig_i) begin
        trig_seen_q <= 1'b1;
      end
    end
    always_comb begin
      if (rst_ni) begin
        assume (cfg_i.enable && cfg_i.irq_en);
        assume (cfg_i.desc_addr == 32'h0000_1000);
        assume (cfg_i.start_delay == 16'd1);
        assume (cfg_i.adc_delay == '0);
        assume (!trig_seen_q || trig_i);
        assume (axi_rsp_i.ar_ready && axi_rsp_i.aw_ready && axi_rsp_i.w_ready);
        assume (axi_rsp_i.r_valid == (ar_owed_q != '0));
        assume (axi_rsp_i.b_valid == ((aw_owed_q != '0) && (wlast_owed_q != '0)));
        assume ((axi_rsp_i.r.resp == 2'b00) && (axi_rsp_i.b.resp == 2'b00));
        if ((r_beat_q == 8'd0) || (r_beat_q == 8'd15)) begin
          assume (axi_rsp_i.r.data == 64'd5);  // equal tags in the first and last word
        end else if (r_beat_q == 8'd1) begin
          assume (axi_rsp_i.r.data == 64'd1);  // fill_len 1, flat_len 0, decay_len 0
        end else begin
          assume (axi_rsp_i.r.data == '0);
        end
      end
    end

    logic dac_nonzero;
    logic witness_case;
    assign dac_nonzero = (dac_i != '0) || (dac_q != '0);
    always_comb begin
      unique case (WITNESS)
        1: witness_case = dac_nonzero && (phase == PhFill);
        2: witness_case = dac_nonzero && u_props.abort_age2_q;
        3: witness_case = u_llrf.load_active;
        default: witness_case = (phase == PhDone) && irq && !u_props.irq_past_q;
      endcase
    end
    w_case_never_happens :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !witness_case);
  end

endmodule
