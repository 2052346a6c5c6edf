// Table prefetch: address generation and credit-based burst issue for the SP,
// GAIN and FF tables, R-beat steering into three lockstep 16-entry sub-FIFOs
// that together form the prefetch FIFO (one entry = one sample's SP, GAIN, FF),
// and the staging register in front of the controller that holds the next entry.
module kudu_prefetch #(
    parameter int unsigned AXI_AW = 32,
    parameter int unsigned DATA_W = 18,
    parameter int unsigned BURST_LEN = 8
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Pulse set-up, taken at start_i
    input  logic                     start_i,
    input  logic        [      31:0] sp_base_i,
    input  logic        [      31:0] gain_base_i,
    input  logic        [      31:0] ff_base_i,
    input  logic        [      15:0] n_entries_i,
    input  logic                     fb_en_i,
    input  logic                     ff_en_i,
    input  logic                     abort_i,
    // Read port
    output logic                     rd_req_valid_o,
    output logic        [AXI_AW-1:0] rd_req_addr_o,
    output logic        [       7:0] rd_req_len_o,
    output logic        [       1:0] rd_req_tag_o,
    input  logic                     rd_req_ready_i,
    input  logic                     rd_beat_valid_i,
    // Only the low DATA_W bits of each 32-bit lane carry table data.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [      63:0] rd_beat_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Beats are counted per stream, so the burst's last beat needs no decoding
    // here; the master checks RLAST against the burst length.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rd_beat_last_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     rd_beat_err_i,
    input  logic        [       1:0] rd_beat_tag_i,
    // Staging register
    input  logic                     pop_i,
    output logic                     entry_valid_o,
    output logic                     primed_o,
    output logic                     rd_err_o,
    output logic signed [DATA_W-1:0] sp_re_o,
    output logic signed [DATA_W-1:0] sp_im_o,
    output logic signed [DATA_W-1:0] gain_re_o,
    output logic signed [DATA_W-1:0] gain_im_o,
    output logic signed [DATA_W-1:0] ff_re_o,
    output logic signed [DATA_W-1:0] ff_im_o
);

  localparam int unsigned NumStreams = 3;
  localparam int unsigned StreamW = 2;
  localparam logic [StreamW-1:0] StreamSp = 2'd0;
  localparam logic [StreamW-1:0] StreamGain = 2'd1;
  localparam logic [StreamW-1:0] StreamFf = 2'd2;
  localparam int unsigned Depth = kudu_pkg::FifoDepth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SlotW = $clog2(Depth + 1);
  localparam logic [SlotW-1:0] SlotsAll = SlotW'(Depth);
  localparam int unsigned LaneW = kudu_pkg::LaneW;
  localparam int unsigned EntryW = 2 * DATA_W;
  localparam int unsigned WordShift = $clog2(kudu_pkg::WordBytes);
  localparam int unsigned PageBeatW = kudu_pkg::PageBeatsW;  // beats to a page end, 1..512
  localparam logic [SlotW-1:0] MaxBurst = SlotW'(BURST_LEN);
  localparam int unsigned CountW = kudu_pkg::LenW;

  // ---------------------------------------------------------------------------
  // Per-stream state
  // ---------------------------------------------------------------------------
  // reserved: FIFO slots taken by beats requested and not yet moved into the
  // staging register (in flight or landed); landed: beats written and not yet
  // moved. A burst may be issued only into free slots, so a returning beat
  // always has room.
  logic               enabled_q                                                       [NumStreams];
  logic [ AXI_AW-1:0] next_addr_q                                                     [NumStreams];
  logic [ CountW-1:0] to_request_q                                                    [NumStreams];
  logic [  SlotW-1:0] reserved_q                                                      [NumStreams];
  logic [  SlotW-1:0] landed_q                                                        [NumStreams];
  logic [   PtrW-1:0] wr_ptr_q                                                        [NumStreams];
  logic [ EntryW-1:0] stream_rdata                                                    [NumStreams];
  logic               eligible                                                        [NumStreams];
  logic [  SlotW-1:0] burst_beats                                                     [NumStreams];
  logic               beat_lands                                                      [NumStreams];
  logic [ EntryW-1:0] beat_entry;

  // Staging register: the entry the next fill or flattop tick takes. Datapath
  // registers, qualified by stage_valid_q; a disabled stream stages zero.
  logic [ EntryW-1:0] stage_q                                                         [NumStreams];
  logic               stage_valid_q;

  logic [   PtrW-1:0] rd_ptr_q;
  logic [ CountW-1:0] fifo_left_q;  // entries not yet moved into the staging register
  logic               started_q;
  logic               aborted_q;
  logic               blocked;
  logic               pop_accept;
  logic               head_valid;
  logic               stage_load;
  logic               primed;
  logic [  SlotW-1:0] prime_need;

  // Issue pipeline: select a stream and its burst length, then load the request.
  logic               sel_valid_q;
  logic [StreamW-1:0] sel_stream_q;
  logic [  SlotW-1:0] sel_beats_q;
  logic [StreamW-1:0] last_stream_q;
  logic               pick_found;
  logic [StreamW-1:0] pick_stream;
  logic               issue_load;
  logic               req_valid_q;
  logic [ AXI_AW-1:0] req_addr_q;
  logic [        7:0] req_len_q;
  logic [StreamW-1:0] req_tag_q;
  logic               req_accept;
  logic               req_retract;
  logic               rd_err_q;

  // Beats to the 4 KB page end by the package's one page-end function; an
  // address narrower than 32 bits is zero-extended for it.
  function automatic logic [PageBeatW-1:0] beats_to_page_end(input logic [AXI_AW-1:0] addr);
    logic [31:0] addr_word;
    addr_word = '0;
    addr_word[AXI_AW-1:0] = addr;
    return kudu_pkg::page_beats_left(addr_word);
  endfunction

  // Once aborted, no new burst until the next start; beats in flight still land.
  assign blocked = abort_i || aborted_q;
  assign req_accept = req_valid_q && rd_req_ready_i;
  assign req_retract = req_valid_q && !rd_req_ready_i && blocked;
  assign issue_load = sel_valid_q && !blocked && !start_i;

  // The FIFO head is valid when every enabled stream has landed it; with no
  // stream enabled every remaining entry is valid at once. Primed: the staging
  // register full and 16 entries behind it, or every entry of the pulse.
  always_comb begin
    head_valid = (fifo_left_q != '0);
    primed     = started_q && (stage_valid_q || (fifo_left_q == '0));
    prime_need = (fifo_left_q >= CountW'(Depth)) ? SlotsAll : SlotW'(fifo_left_q);
    for (int s = 0; s < NumStreams; s++) begin
      if (enabled_q[s]) begin
        head_valid = head_valid && (landed_q[s] != '0);
        primed     = primed && (landed_q[s] >= prime_need);
      end
    end
  end

  // At a pop the controller takes the staging register and the FIFO head moves
  // in at once; an empty register refills as soon as the head lands.
  assign pop_accept = pop_i && stage_valid_q;
  assign stage_load = head_valid && (!stage_valid_q || pop_accept) && !start_i;
  assign entry_valid_o = stage_valid_q;
  assign primed_o = primed;

  // Burst length per stream: as long as BURST_LEN, the free slots, the entries
  // still to request and the beats left to the 4 KB page end all allow.
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      logic [SlotW-1:0] free_slots;
      logic [PageBeatW-1:0] page_left;
      logic [SlotW-1:0] beats;
      free_slots = SlotsAll - reserved_q[s];
      page_left = beats_to_page_end(next_addr_q[s]);
      beats = MaxBurst;
      if (free_slots < beats) begin
        beats = free_slots;
      end
      if (to_request_q[s] < CountW'(beats)) begin
        beats = SlotW'(to_request_q[s]);
      end
      if (page_left < PageBeatW'(beats)) begin
        beats = SlotW'(page_left);
      end
      burst_beats[s] = beats;
      eligible[s] = enabled_q[s] && (to_request_q[s] != '0) && (reserved_q[s] != SlotsAll) &&
          !blocked && !start_i;
    end
  end

  // Round-robin among eligible streams, starting after the last one served.
  always_comb begin
    pick_found  = 1'b0;
    pick_stream = last_stream_q;
    for (int offset = 1; offset <= NumStreams; offset++) begin
      logic [StreamW-1:0] candidate;
      candidate = StreamW'((32'(last_stream_q) + offset) % NumStreams);
      if (!pick_found && eligible[candidate]) begin
        pick_found  = 1'b1;
        pick_stream = candidate;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue pipeline and request register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q   <= 1'b0;
      sel_stream_q  <= StreamSp;
      sel_beats_q   <= '0;
      last_stream_q <= StreamFf;
      req_valid_q   <= 1'b0;
      req_addr_q    <= '0;
      req_len_q     <= '0;
      req_tag_q     <= StreamSp;
    end else if (start_i) begin
      sel_valid_q   <= 1'b0;
      req_valid_q   <= 1'b0;
      last_stream_q <= StreamFf;
    end else begin
      if (issue_load) begin
        sel_valid_q <= 1'b0;
        req_valid_q <= 1'b1;
        req_addr_q  <= next_addr_q[sel_stream_q];
        req_len_q   <= 8'(sel_beats_q - SlotW'(1));
        req_tag_q   <= sel_stream_q;
      end else if (sel_valid_q) begin
        sel_valid_q <= 1'b0;  // abort between selection and load: drop it
      end else if (!req_valid_q && pick_found) begin
        sel_valid_q   <= 1'b1;
        sel_stream_q  <= pick_stream;
        sel_beats_q   <= burst_beats[pick_stream];
        last_stream_q <= pick_stream;
      end
      if (req_accept || req_retract) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_addr_o  = req_addr_q;
  assign rd_req_len_o   = req_len_q;
  assign rd_req_tag_o   = req_tag_q;

  // ---------------------------------------------------------------------------
  // Stream counters and pointers
  // ---------------------------------------------------------------------------
  // Per-stream events of this cycle: a burst loaded, a request withdrawn, the
  // head moved into the staging register.
  logic [NumStreams-1:0] loads;
  logic [NumStreams-1:0] unloads;
  logic [NumStreams-1:0] moves;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      beat_lands[s] = rd_beat_valid_i && (rd_beat_tag_i == StreamW'(s));
      loads[s] = issue_load && (sel_stream_q == StreamW'(s));
      unloads[s] = req_retract && (req_tag_q == StreamW'(s));
      moves[s] = stage_load && enabled_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        enabled_q[s]    <= 1'b0;
        next_addr_q[s]  <= '0;
        to_request_q[s] <= '0;
        reserved_q[s]   <= '0;
        landed_q[s]     <= '0;
        wr_ptr_q[s]     <= '0;
      end
      rd_ptr_q      <= '0;
      fifo_left_q   <= '0;
      stage_valid_q <= 1'b0;
      started_q     <= 1'b0;
      aborted_q     <= 1'b0;
    end else if (start_i) begin
      enabled_q[StreamSp]      <= fb_en_i;
      enabled_q[StreamGain]    <= fb_en_i;
      enabled_q[StreamFf]      <= ff_en_i;
      next_addr_q[StreamSp]    <= sp_base_i[AXI_AW-1:0];
      next_addr_q[StreamGain]  <= gain_base_i[AXI_AW-1:0];
      next_addr_q[StreamFf]    <= ff_base_i[AXI_AW-1:0];
      to_request_q[StreamSp]   <= fb_en_i ? n_entries_i : '0;
      to_request_q[StreamGain] <= fb_en_i ? n_entries_i : '0;
      to_request_q[StreamFf]   <= ff_en_i ? n_entries_i : '0;
      for (int s = 0; s < NumStreams; s++) begin
        reserved_q[s] <= '0;
        landed_q[s]   <= '0;
        wr_ptr_q[s]   <= '0;
      end
      rd_ptr_q      <= '0;
      fifo_left_q   <= n_entries_i;
      stage_valid_q <= 1'b0;
      started_q     <= 1'b1;
      aborted_q     <= 1'b0;
    end else begin
      if (abort_i) begin
        aborted_q <= 1'b1;
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (loads[s]) begin
          next_addr_q[s]  <= next_addr_q[s] + (AXI_AW'(sel_beats_q) << WordShift);
          to_request_q[s] <= to_request_q[s] - CountW'(sel_beats_q);
        end
        // A retracted request never returns beats: give its slots back. The
        // slot of the head is free the moment it moves into the staging
        // register, so its refill is asked for at that tick.
        reserved_q[s] <= reserved_q[s] + (loads[s] ? sel_beats_q : '0) -
            (unloads[s] ? SlotW'(req_len_q) + SlotW'(1) : '0) - (moves[s] ? SlotW'(1) : '0);
        landed_q[s] <= landed_q[s] + (beat_lands[s] ? SlotW'(1) : '0) - (moves[s] ? SlotW'(1) : '0);
        if (beat_lands[s]) begin
          wr_ptr_q[s] <= wr_ptr_q[s] + PtrW'(1);
        end
      end
      if (stage_load) begin
        rd_ptr_q      <= rd_ptr_q + PtrW'(1);
        fifo_left_q   <= fifo_left_q - CountW'(1);
        stage_valid_q <= 1'b1;
      end else if (pop_accept) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_q <= 1'b0;
    end else begin
      rd_err_q <= rd_beat_valid_i && rd_beat_err_i;
    end
  end

  assign rd_err_o   = rd_err_q;

  // ---------------------------------------------------------------------------
  // Storage: one 16 x 2*DATA_W sub-FIFO per stream, read at the shared head,
  // and the staging register behind it
  // ---------------------------------------------------------------------------
  // Only the low DATA_W bits of each 32-bit lane are kept (the specification's
  // table format); the lane's upper bits are ignored on read.
  assign beat_entry = {rd_beat_data_i[LaneW+:DATA_W], rd_beat_data_i[0+:DATA_W]};

  for (genvar g = 0; g < NumStreams; g++) begin : g_stream
    kudu_storage #(
        .WIDTH(EntryW),
        .DEPTH(Depth)
    ) u_storage (
        .clk_i  (clk_i),
        .we_i   (beat_lands[g]),
        .waddr_i(wr_ptr_q[g]),
        .wdata_i(beat_entry),
        .raddr_i(rd_ptr_q),
        .rdata_o(stream_rdata[g])
    );

    always_ff @(posedge clk_i) begin
      if (stage_load) begin
        stage_q[g] <= enabled_q[g] ? stream_rdata[g] : '0;
      end
    end
  end

  assign sp_re_o   = stage_q[StreamSp][0+:DATA_W];
  assign sp_im_o   = stage_q[StreamSp][DATA_W+:DATA_W];
  assign gain_re_o = stage_q[StreamGain][0+:DATA_W];
  assign gain_im_o = stage_q[StreamGain][DATA_W+:DATA_W];
  assign ff_re_o   = stage_q[StreamFf][0+:DATA_W];
  assign ff_im_o   = stage_q[StreamFf][DATA_W+:DATA_W];

  // ---------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------
  if (BURST_LEN < 2 || BURST_LEN > Depth) begin : g_bad_burst
    $fatal(1, "kudu_prefetch: BURST_LEN must be 2 to 16");
  end
  if (AXI_AW < 13 || AXI_AW > 32) begin : g_bad_aw
    $fatal(1, "kudu_prefetch: AXI_AW must be 13 to 32");
  end
  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_prefetch: DATA_W must be 16 to 18");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  // A stream with all 16 slots reserved while the pulse pops, and a burst
  // that the 4 KB page end makes shorter than every other limit would.
  logic pf_full_any;
  logic pf_page_cut [NumStreams];
  always_comb begin
    pf_full_any = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      logic [SlotW-1:0] other_limit;
      other_limit = MaxBurst;
      if (SlotsAll - reserved_q[s] < other_limit) begin
        other_limit = SlotsAll - reserved_q[s];
      end
      if (to_request_q[s] < CountW'(other_limit)) begin
        other_limit = SlotW'(to_request_q[s]);
      end
      pf_page_cut[s] = beats_to_page_end(next_addr_q[s]) < PageBeatW'(other_limit);
      pf_full_any = pf_full_any || (enabled_q[s] && reserved_q[s] == SlotsAll);
    end
  end
  c_pf_full_while_popping :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop_accept && pf_full_any);
  c_pf_burst_cut_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !start_i && !sel_valid_q && !req_valid_q && pick_found && pf_page_cut[pick_stream]);
  // An abort withdraws a request the master had not taken.
  c_pf_request_withdrawn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_retract);
  // A pop that finds the FIFO empty, so the staging register refills later.
  c_pf_stage_refill_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop_accept && !head_valid && fifo_left_q != '0);

  for (genvar g = 0; g < NumStreams; g++) begin : g_stream_checks
    // Credit: never more slots reserved than exist, and every landed beat was reserved.
    a_reserved_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q[g] <= SlotsAll);
    a_landed_within_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) landed_q[g] <= reserved_q[g]);
    // A beat only comes back for an enabled stream with beats in flight.
    a_beat_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_lands[g] |-> enabled_q[g] && (landed_q[g] < reserved_q[g]));
    // The next pulse starts only when nothing of the last one is in flight.
    a_start_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (landed_q[g] == reserved_q[g]));
    // Landed entries are never more than the entries still to move.
    a_landed_within_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(landed_q[g]) <= 32'(fifo_left_q));
  end

  a_tag_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_beat_valid_i |-> rd_beat_tag_i != 2'd3);
  // One edge out of reset: a request or a staging load due before a reset,
  // however short, is dropped by it, so no |=> below spans one.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  // The request holds until accepted, unless an abort withdraws it.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q && !rd_req_ready_i && !blocked && !start_i |=> !past_valid_q ||
      (req_valid_q && $stable(
      req_addr_q
  ) && $stable(
      req_len_q
  ) && $stable(
      req_tag_q
  )));
  a_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> 32'(req_len_q) < BURST_LEN);
  a_req_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> 32'(req_len_q) < 32'(beats_to_page_end(
      req_addr_q
  )));
  a_no_issue_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q && !start_i && !req_valid_q |=> !past_valid_q || !req_valid_q);
  // The staging register refills in the cycle after it empties when the head
  // has landed, and it never skips an entry.
  a_stage_refills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !stage_valid_q && head_valid && !start_i |=> !past_valid_q || stage_valid_q);
  a_stage_only_from_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_load |-> fifo_left_q != '0);
  // Primed means the staging register holds the next entry (when there is one).
  a_primed_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    primed_o && fifo_left_q != '0 |-> stage_valid_q);

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal. The credit bound
  // is a_reserved_bounded and a_landed_within_reserved above.
  for (genvar g = 0; g < NumStreams; g++) begin : g_stream_formal
    // Landed beats sit between the read pointer and the stream's write
    // pointer, so a landing beat never overwrites an entry not yet moved.
    a_pointer_tracks_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q[g] |-> (wr_ptr_q[g] - rd_ptr_q) == PtrW'(landed_q[g]));
    a_disabled_stream_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enabled_q[g] |-> (reserved_q[g] == '0) && (landed_q[g] == '0));
  end
  a_no_request_while_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborted_q |-> !rd_req_valid_o);
  // A selected burst fits its stream's free slots and remaining entries.
  a_selection_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sel_valid_q |-> (sel_stream_q != 2'd3) && enabled_q[sel_stream_q] && !req_valid_q &&
      (sel_beats_q != '0) && (sel_beats_q <= MaxBurst) &&
      (32'(sel_beats_q) + 32'(reserved_q[sel_stream_q]) <= 32'(SlotsAll)) &&
      (CountW'(sel_beats_q) <= to_request_q[sel_stream_q]));
  a_request_tag_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> (req_tag_q != 2'd3) && enabled_q[req_tag_q]);
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them; proved by k-induction
  // with the harness's slave-side invariant (slots reserved = landed + owed by
  // the master + the request not yet accepted).
  for (genvar g = 0; g < NumStreams; g++) begin : g_stream_formal
    // Credit: at most 16 slots reserved, and landed beats within them, so the
    // stream's FIFO cannot overflow.
    f_reserved_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q[g] <= SlotsAll);
    f_landed_within_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) landed_q[g] <= reserved_q[g]);
    f_pointer_tracks_landed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enabled_q[g] || ((wr_ptr_q[g] - rd_ptr_q) == PtrW'(landed_q[g])));
    f_disabled_stream_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      enabled_q[g] || ((reserved_q[g] == '0) && (landed_q[g] == '0)));
  end
  // No request is shown, so none can be accepted, once aborted.
  f_no_request_while_aborted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(aborted_q && rd_req_valid_o));
  f_selection_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sel_valid_q || ((sel_stream_q != 2'd3) && enabled_q[sel_stream_q] && !req_valid_q &&
      (sel_beats_q != '0) && (sel_beats_q <= MaxBurst) &&
      (32'(sel_beats_q) + 32'(reserved_q[sel_stream_q]) <= 32'(SlotsAll)) &&
      (CountW'(sel_beats_q) <= to_request_q[sel_stream_q])));
  f_request_tag_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !req_valid_q || ((req_tag_q != 2'd3) && enabled_q[req_tag_q] &&
      (32'(req_len_q) < BURST_LEN)));
`endif

endmodule
