// Descriptor fetch: one 16-beat INCR read of the pulse descriptor into the beat
// buffer, tag check with re-fetch, field validation, and the active register
// set. The shadow set is the decode of the beat buffer, so the descriptor is
// held twice: raw in the buffer and decoded in the active set. After abort_i
// the outstanding burst is still taken whole, without writing the buffer, and
// done_o strobes once the unit is idle again, with an all-clear result.
module kudu_desc_fetch #(
    parameter int unsigned AXI_AW      = 32,
    parameter int unsigned MAX_SAMPLES = 4096
) (
    input  logic                                 clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 start_i,
    input  logic                    [      31:0] addr_i,
    input  logic                                 abort_i,
    output logic                                 rd_req_valid_o,
    output logic                    [AXI_AW-1:0] rd_req_addr_o,
    output logic                    [       7:0] rd_req_len_o,
    input  logic                                 rd_req_ready_i,
    input  logic                                 rd_beat_valid_i,
    input  logic                    [      63:0] rd_beat_data_i,
    input  logic                                 rd_beat_last_i,
    input  logic                                 rd_beat_err_i,
    output logic                                 done_o,
    output kudu_pkg::fetch_result_t              result_o,
    input  logic                                 load_active_i,
    output kudu_pkg::desc_t                      shadow_o,
    output kudu_pkg::desc_t                      active_o
);

  import kudu_pkg::*;

  if (AXI_AW < 13 || AXI_AW > 32) begin : g_bad_axi_aw
    $fatal(1, "kudu_desc_fetch: AXI_AW must be 13 to 32");
  end
  if (MAX_SAMPLES < 16 || MAX_SAMPLES > 65535) begin : g_bad_max_samples
    $fatal(1, "kudu_desc_fetch: MAX_SAMPLES must be 16 to 65535");
  end

  localparam int unsigned BeatIdxW = $clog2(DescWords);
  localparam logic [BeatIdxW-1:0] LastBeat = BeatIdxW'(DescWords - 1);
  localparam logic [7:0] DescLen = 8'(DescWords - 1);  // AXI length: beats - 1
  localparam int unsigned RefetchW = $clog2(DescRefetches + 1);
  localparam logic [RefetchW-1:0] RefetchMax = RefetchW'(DescRefetches);
  // Validation pipeline depth: sums, end addresses and compares, one add per stage.
  localparam int unsigned ValCycles = 4;
  localparam int unsigned ValCntW = $clog2(ValCycles);
  localparam logic [ValCntW-1:0] ValLast = ValCntW'(ValCycles - 1);
  // End addresses are exclusive and 33 bits wide, so 2^32 itself is representable.
  localparam int unsigned EndW = 33;
  localparam logic [EndW-1:0] AddrLimit = EndW'(1) << AXI_AW;
  localparam int unsigned NTabW = LenW + 1;  // fill + flattop
  localparam int unsigned NAllW = LenW + 2;  // fill + flattop + decay
  localparam int unsigned WordShift = $clog2(WordBytes);

  typedef enum logic [2:0] {
    FsIdle     = 3'd0,
    FsRequest  = 3'd1,
    FsBeats    = 3'd2,
    FsTagCheck = 3'd3,
    FsValidate = 3'd4
  } fetch_state_e;

  fetch_state_e                 state_q;
  logic          [  AXI_AW-1:0] addr_q;
  logic                         req_valid_q;
  logic          [BeatIdxW-1:0] beat_idx_q;
  logic          [RefetchW-1:0] refetch_cnt_q;
  logic                         bus_err_q;
  logic                         aborted_q;
  logic          [ ValCntW-1:0] val_cnt_q;
  logic                         done_q;
  fetch_result_t                result_q;
  desc_t                        active_q;

  // ---------------------------------------------------------------------------
  // Beat buffer: the raw words of the last burst. A register set, not a RAM:
  // the decoder and the tag check read every word at once. Its decode is the
  // shadow set: it changes only while beats land, and holds from done_o until
  // the next start_i. Only the beats of a live fetch are written: those of an
  // aborted fetch are dropped, so the buffer moves only in the fetch phase.
  // ---------------------------------------------------------------------------
  logic          [        63:0] beat_buf_q    [DescWords];
  desc_raw_t                    raw_words;
  desc_t                        staged;
  logic                         abort_seen;
  logic                         beat_write;

  assign abort_seen = aborted_q || abort_i;
  assign beat_write = rd_beat_valid_i && (state_q == FsBeats) && !abort_seen;

  // Datapath register, qualified by the state machine: read only once the
  // burst is complete.
  always_ff @(posedge clk_i) begin
    if (beat_write) begin
      beat_buf_q[beat_idx_q] <= rd_beat_data_i;
    end
  end

  always_comb begin
    for (int word = 0; word < DescWords; word++) begin
      raw_words[64*word+:64] = beat_buf_q[word];
    end
  end

  assign staged = desc_decode(raw_words);

  logic tags_equal;
  assign tags_equal = (beat_buf_q[DwTagFlags][31:0] == beat_buf_q[DwTagLast][31:0]);

  // ---------------------------------------------------------------------------
  // Validation pipeline (section 8.4). Free running on the stable buffer; the
  // state machine waits ValCycles in FsValidate before it takes the result.
  // ---------------------------------------------------------------------------
  logic [NTabW-1:0] n_tab_q;
  logic [NAllW-1:0] n_all_q;
  logic [ EndW-1:0] status_end_q;
  logic [ EndW-1:0] sp_end_q;
  logic [ EndW-1:0] gain_end_q;
  logic [ EndW-1:0] ff_end_q;
  logic [ EndW-1:0] ucap_end_q;
  logic [ EndW-1:0] vcap_end_q;
  logic             status_beyond_q;
  logic             sp_beyond_q;
  logic             gain_beyond_q;
  logic             ff_beyond_q;
  logic             ucap_beyond_q;
  logic             vcap_beyond_q;
  logic             len_err_q;

  // Datapath registers, qualified by val_cnt_q in FsValidate.
  always_ff @(posedge clk_i) begin
    // Stage 1: table length, status record end.
    n_tab_q         <= NTabW'(staged.fill_len) + NTabW'(staged.flat_len);
    status_end_q    <= EndW'(staged.status_base) + EndW'(StatusBytes);
    // Stage 2: whole-pulse length, table end addresses.
    n_all_q         <= NAllW'(n_tab_q) + NAllW'(staged.decay_len);
    sp_end_q        <= EndW'(staged.sp_base) + (EndW'(n_tab_q) << WordShift);
    gain_end_q      <= EndW'(staged.gain_base) + (EndW'(n_tab_q) << WordShift);
    ff_end_q        <= EndW'(staged.ff_base) + (EndW'(n_tab_q) << WordShift);
    status_beyond_q <= status_end_q > AddrLimit;
    // Stage 3: capture end addresses, length check, table compares.
    ucap_end_q      <= EndW'(staged.ucap_base) + (EndW'(n_all_q) << WordShift);
    vcap_end_q      <= EndW'(staged.vcap_base) + (EndW'(n_all_q) << WordShift);
    len_err_q       <= (n_all_q == '0) || (n_all_q > NAllW'(MAX_SAMPLES));
    sp_beyond_q     <= sp_end_q > AddrLimit;
    gain_beyond_q   <= gain_end_q > AddrLimit;
    ff_beyond_q     <= ff_end_q > AddrLimit;
    // Stage 4: capture compares.
    ucap_beyond_q   <= ucap_end_q > AddrLimit;
    vcap_beyond_q   <= vcap_end_q > AddrLimit;
  end

  logic status_ok;
  logic tables_bad;
  logic capture_bad;
  fetch_result_t checked_result;

  always_comb begin
    status_ok = (staged.status_base[$clog2(StatusBytes)-1:0] == '0) && !status_beyond_q;
    tables_bad = (staged.fb_en && ((staged.sp_base[WordShift-1:0] != '0) || sp_beyond_q ||
                                   (staged.gain_base[WordShift-1:0] != '0) || gain_beyond_q)) ||
                 (staged.ff_en && ((staged.ff_base[WordShift-1:0] != '0) || ff_beyond_q));
    capture_bad = staged.cap_en && ((staged.ucap_base[WordShift-1:0] != '0) || ucap_beyond_q ||
                                    (staged.vcap_base[WordShift-1:0] != '0) || vcap_beyond_q);
    checked_result = '0;
    checked_result.len_err = len_err_q;
    checked_result.align_err = tables_bad || capture_bad || !status_ok;
    checked_result.status_ok = status_ok;
  end

  // ---------------------------------------------------------------------------
  // Fetch state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FsIdle;
      addr_q        <= '0;
      req_valid_q   <= 1'b0;
      beat_idx_q    <= '0;
      refetch_cnt_q <= '0;
      bus_err_q     <= 1'b0;
      aborted_q     <= 1'b0;
      val_cnt_q     <= '0;
      done_q        <= 1'b0;
      result_q      <= '0;
    end else begin
      done_q <= 1'b0;
      if (state_q != FsIdle && abort_i) begin
        aborted_q <= 1'b1;
      end
      if (rd_beat_valid_i) begin
        beat_idx_q <= beat_idx_q + 1'b1;
        bus_err_q  <= bus_err_q || rd_beat_err_i;
      end
      case (state_q)
        FsIdle: begin
          if (start_i) begin
            state_q       <= FsRequest;
            addr_q        <= addr_i[AXI_AW-1:0];
            req_valid_q   <= 1'b1;
            beat_idx_q    <= '0;
            refetch_cnt_q <= '0;
            bus_err_q     <= 1'b0;
            aborted_q     <= 1'b0;
          end
        end
        // The request holds until accepted, even after an abort, as the
        // master's ready depends on it being stable.
        FsRequest: begin
          if (rd_req_ready_i) begin
            state_q     <= FsBeats;
            req_valid_q <= 1'b0;
          end
        end
        FsBeats: begin
          if (rd_beat_valid_i && rd_beat_last_i) begin
            state_q <= FsTagCheck;
          end
        end
        // The buffer is complete here; word 15 landed in the previous cycle.
        FsTagCheck: begin
          if (abort_seen) begin
            state_q  <= FsIdle;
            done_q   <= 1'b1;
            result_q <= '0;
          end else if (bus_err_q) begin
            state_q          <= FsIdle;
            done_q           <= 1'b1;
            result_q         <= '0;
            result_q.bus_err <= 1'b1;
          end else if (!tags_equal && refetch_cnt_q != RefetchMax) begin
            // A host rewrite overlapped the read: read again at once.
            state_q       <= FsRequest;
            req_valid_q   <= 1'b1;
            beat_idx_q    <= '0;
            refetch_cnt_q <= refetch_cnt_q + 1'b1;
          end else if (!tags_equal) begin
            state_q       <= FsIdle;
            done_q        <= 1'b1;
            result_q      <= '0;
            result_q.torn <= 1'b1;
          end else begin
            state_q   <= FsValidate;
            val_cnt_q <= '0;
          end
        end
        FsValidate: begin
          if (abort_seen) begin
            state_q  <= FsIdle;
            done_q   <= 1'b1;
            result_q <= '0;
          end else if (val_cnt_q == ValLast) begin
            state_q  <= FsIdle;
            done_q   <= 1'b1;
            result_q <= checked_result;
          end else begin
            val_cnt_q <= val_cnt_q + 1'b1;
          end
        end
        default: begin
          state_q <= FsIdle;
        end
      endcase
    end
  end

  // Active set: copied whole from the shadow in one cycle, before sample 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (load_active_i) begin
      active_q <= staged;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_addr_o  = addr_q;
  assign rd_req_len_o   = DescLen;
  assign done_o         = done_q;
  assign result_o       = result_q;
  assign shadow_o       = staged;
  assign active_o       = active_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  // Tags unequal at first, equal on a re-fetch: the descriptor is taken.
  c_refetch_then_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == FsTagCheck && !abort_seen && !bus_err_q && tags_equal && refetch_cnt_q != '0);
  c_refetch_last_then_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == FsTagCheck && !abort_seen && !bus_err_q && tags_equal && refetch_cnt_q == RefetchMax);
  // An abort during the fetch: the burst finishes, the result is dropped.
  c_fetch_abort_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == FsTagCheck || state_q == FsValidate) && abort_seen);

  // One edge out of reset: no $past, $stable or |=> below reaches the cycle
  // before a reset, however short. The reset clears the active set and the
  // request, which the checks across it could not explain; the beat buffer
  // (the shadow) is unreset, so the first edge has no earlier shadow to
  // compare with.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // The sequencer starts a fetch only when the unit is idle.
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FsIdle);
  // The request holds, unchanged, until accepted.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> !past_valid_q || (rd_req_valid_o && $stable(
      rd_req_addr_o
  )));
  a_req_in_request_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o == (state_q == FsRequest));
  // Beats come only for the accepted burst, and RLAST marks exactly beat 15.
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_valid_i |-> state_q == FsBeats);
  a_beat_last_at_16 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_beat_valid_i |-> rd_beat_last_i == (beat_idx_q == LastBeat));
  // A torn result only after the last allowed re-read.
  a_torn_after_refetches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && result_o.torn |-> refetch_cnt_q == RefetchMax);
  // The shadow moves only while the beats of a live fetch land: it is stable
  // from done_o until the next start, and the active set changes only on
  // load_active_i.
  a_shadow_only_in_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      shadow_o
  ) |-> $past(
      state_q == FsBeats && !abort_seen
  ));
  logic fetch_open_q;  // from start_i to done_o
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q <= 1'b0;
    end else if (start_i) begin
      fetch_open_q <= 1'b1;
    end else if (done_o) begin
      fetch_open_q <= 1'b0;
    end
  end
  a_shadow_stable_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !fetch_open_q |-> $stable(
      shadow_o
  ));
  a_active_only_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      active_q
  ) |-> $past(
      load_active_i
  ));
  // done_o is one cycle and the unit is idle with it.
  a_done_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !past_valid_q || !done_o);
  a_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> state_q == FsIdle);
  // Bus error and tear exclude each other and the validation flags.
  a_result_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && (result_o.bus_err || result_o.torn) |->
      !(result_o.bus_err && result_o.torn) && !result_o.len_err && !result_o.align_err &&
      !result_o.status_ok);
  // A status address that is not usable is always an alignment error.
  a_status_bad_is_align :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && !result_o.bus_err && !result_o.torn && !aborted_q && !result_o.status_ok
      |-> result_o.align_err);

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal. The active and
  // shadow sets' stability and the torn rule are the assertions above; these
  // bound the reads of one fetch: the first and at most three re-fetches.
  localparam int unsigned ReadsMax = DescRefetches + 1;
  logic [2:0] reads_this_fetch_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_this_fetch_q <= '0;
    end else if (start_i && state_q == FsIdle) begin
      reads_this_fetch_q <= '0;
    end else if (rd_req_valid_o && rd_req_ready_i && reads_this_fetch_q != '1) begin
      reads_this_fetch_q <= reads_this_fetch_q + 1'b1;
    end
  end
  a_reads_per_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_this_fetch_q) <= ReadsMax);
  a_reads_match_refetches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != FsIdle |->
      32'(reads_this_fetch_q) == 32'(refetch_cnt_q) + ((state_q == FsRequest) ? 0 : 1));
  a_torn_after_all_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_o && result_o.torn |-> 32'(reads_this_fetch_q) == ReadsMax);
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them. Registered shadows
  // stand in for $past: reads issued since the fetch began, and the last
  // cycle's active set, shadow set, load strobe and buffer write.
  localparam int unsigned FReadsMax = DescRefetches + 1;
  logic  [2:0] f_reads_q;
  logic        f_load_d1_q;
  logic        f_write_d1_q;
  desc_t       f_active_d1_q;
  desc_t       f_shadow_d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_reads_q     <= '0;
      f_load_d1_q   <= 1'b0;
      // The beat buffer is unreset: the first cycle out of reset has no
      // earlier shadow to compare with, so it counts as a write.
      f_write_d1_q  <= 1'b1;
      f_active_d1_q <= '0;
      f_shadow_d1_q <= '0;
    end else begin
      if (start_i && state_q == FsIdle) begin
        f_reads_q <= '0;
      end else if (rd_req_valid_o && rd_req_ready_i && f_reads_q != '1) begin
        f_reads_q <= f_reads_q + 1'b1;
      end
      f_load_d1_q   <= load_active_i;
      f_write_d1_q  <= beat_write;
      f_active_d1_q <= active_q;
      f_shadow_d1_q <= staged;
    end
  end

  // At most three re-fetches: four reads per fetch, and torn only after all four.
  f_reads_per_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(f_reads_q) <= FReadsMax);
  f_torn_after_all_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(done_o && result_o.torn) || (32'(f_reads_q) == FReadsMax));
  // The active set changes only on load_active_i, the shadow only by a beat
  // of a live fetch.
  f_active_only_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_load_d1_q || (active_q == f_active_d1_q));
  f_shadow_only_in_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_write_d1_q || (staged == f_shadow_d1_q));
  f_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_o || (state_q == FsIdle));
  // Invariants for the inductive step, proved with the rest.
  f_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FsIdle) || (state_q == FsRequest) || (state_q == FsBeats) ||
    (state_q == FsTagCheck) || (state_q == FsValidate));
  f_reads_match_refetches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == FsIdle) ||
      (32'(f_reads_q) == 32'(refetch_cnt_q) + ((state_q == FsRequest) ? 0 : 1)));
  f_req_in_request_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o == (state_q == FsRequest));
`endif

endmodule
