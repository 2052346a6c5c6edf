// Capture and status writer: the 17-entry capture FIFO of (u_k, v_k), INCR write
// bursts of u and then v for the same samples once all their data is held, and
// the per-pulse status record written after every capture write is answered.
module kudu_capture #(
    parameter int unsigned AXI_AW = 32,
    parameter int unsigned DATA_W = 18,
    parameter int unsigned BURST_LEN = 8
) (
    input  logic                               clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Pulse set-up, taken at start_i
    input  logic                               start_i,
    input  logic                  [      31:0] ucap_base_i,
    input  logic                  [      31:0] vcap_base_i,
    input  logic                  [      15:0] n_samples_i,
    input  logic                               cap_en_i,
    input  logic                               abort_i,
    // Samples
    input  logic                               push_i,
    input  logic signed           [DATA_W-1:0] u_re_i,
    input  logic signed           [DATA_W-1:0] u_im_i,
    input  logic signed           [DATA_W-1:0] v_re_i,
    input  logic signed           [DATA_W-1:0] v_im_i,
    output logic                               overflow_o,
    // Write port
    output logic                               wr_req_valid_o,
    output logic                  [AXI_AW-1:0] wr_req_addr_o,
    output logic                  [       7:0] wr_req_len_o,
    input  logic                               wr_req_ready_i,
    output logic                               wr_data_valid_o,
    output logic                  [      63:0] wr_data_o,
    output logic                               wr_data_last_o,
    input  logic                               wr_data_ready_i,
    input  logic                               wr_resp_valid_i,
    input  logic                               wr_resp_err_i,
    // Status record
    input  logic                               stat_req_i,
    input  logic                  [      31:0] stat_addr_i,
    input  kudu_pkg::status_rec_t              stat_rec_i,
    output logic                               stat_done_o,
    output logic                               stat_err_o,
    output logic                               wr_err_o,
    output logic                               idle_o
);

  localparam int unsigned Depth = kudu_pkg::CapDepth;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [PtrW:0] DepthWide = (PtrW + 1)'(Depth);
  localparam int unsigned SlotW = $clog2(Depth + 1);
  localparam logic [SlotW-1:0] SlotsAll = SlotW'(Depth);
  // Capture bursts are capped at half the FIFO so the next burst's samples can
  // collect while one burst is being written.
  localparam int unsigned CapBurst = (BURST_LEN < Depth / 2) ? BURST_LEN : Depth / 2;
  localparam logic [SlotW-1:0] CapBurstBeats = SlotW'(CapBurst);
  localparam int unsigned LaneW = kudu_pkg::LaneW;
  localparam int unsigned WordW = 64;
  localparam int unsigned EntryW = 4 * DATA_W;
  localparam int unsigned WordShift = $clog2(kudu_pkg::WordBytes);
  localparam int unsigned PageBeatW = kudu_pkg::PageBeatsW;
  // The status record is one burst of all its words, whatever BURST_LEN: it is
  // aligned to its own size, so it never crosses a 4 KB page.
  localparam int unsigned StatusWords = kudu_pkg::StatusWords;
  localparam int unsigned StatusWordW = $clog2(StatusWords);
  localparam logic [SlotW-1:0] StatusBeats = SlotW'(StatusWords);
  localparam int unsigned MaxOutstanding = kudu_pkg::MaxOutstanding;
  localparam int unsigned OutW = $clog2(MaxOutstanding + 1);
  localparam int unsigned CountW = kudu_pkg::LenW;

  typedef enum logic [2:0] {
    WsIdle     = 3'd0,
    WsReqU     = 3'd1,
    WsDataU    = 3'd2,
    WsReqV     = 3'd3,
    WsDataV    = 3'd4,
    WsReqStat  = 3'd5,
    WsDataStat = 3'd6,
    WsStatResp = 3'd7
  } wr_state_e;

  // FIFO entry: one sample's u and v, DATA_W bits per component.
  typedef struct packed {
    logic [DATA_W-1:0] v_im;
    logic [DATA_W-1:0] v_re;
    logic [DATA_W-1:0] u_im;
    logic [DATA_W-1:0] u_re;
  } cap_entry_t;

  wr_state_e                             state_q;
  logic                                  cap_en_q;
  logic                                  aborted_q;
  logic                  [   AXI_AW-1:0] ucap_addr_q;
  logic                  [   AXI_AW-1:0] vcap_addr_q;
  logic                  [   CountW-1:0] n_samples_q;
  logic                  [   CountW-1:0] pushed_q;
  logic                  [     PtrW-1:0] wr_ptr_q;
  logic                  [     PtrW-1:0] head_ptr_q;
  logic                  [    SlotW-1:0] count_q;
  logic                  [    SlotW-1:0] burst_beats_q;
  logic                  [    SlotW-1:0] beats_loaded_q;
  logic                  [     OutW-1:0] cap_outstanding_q;
  logic                                  req_valid_q;
  logic                  [   AXI_AW-1:0] req_addr_q;
  logic                  [          7:0] req_len_q;
  logic                                  wdata_valid_q;
  logic                  [    WordW-1:0] wdata_q;
  logic                                  wlast_q;
  logic                                  stat_pending_q;
  logic                                  stat_req_prev_q;
  logic                  [   AXI_AW-1:0] stat_addr_q;
  kudu_pkg::status_rec_t                 stat_rec_q;
  logic                                  overflow_q;
  logic                                  wr_err_q;
  logic                                  stat_done_q;
  logic                                  stat_err_q;

  logic                                  blocked;
  logic                                  push_taken;
  logic                                  push_store;
  logic                                  push_overflow;
  logic                                  all_pushed;
  logic                  [PageBeatW-1:0] u_page_left;
  logic                  [PageBeatW-1:0] v_page_left;
  logic                  [    SlotW-1:0] full_burst;
  logic                                  start_cap_burst;
  logic                  [    SlotW-1:0] cap_burst_beats;
  logic                                  discard;
  logic                                  start_status;
  logic                                  stat_req_edge;
  logic                                  req_accept;
  logic                                  w_accept;
  logic                                  w_last_accept;
  logic                                  in_data_state;
  logic                                  load_beat;
  logic                  [     PtrW-1:0] beat_ptr;
  cap_entry_t                            beat_entry;
  logic                  [    WordW-1:0] next_word;
  logic                                  status_resp;
  logic                                  cap_resp;
  logic                                  free_burst;

  // Beats to the 4 KB page end by the package's one page-end function; an
  // address narrower than 32 bits is zero-extended for it.
  function automatic logic [PageBeatW-1:0] beats_to_page_end(input logic [AXI_AW-1:0] addr);
    logic [31:0] addr_word;
    addr_word = '0;
    addr_word[AXI_AW-1:0] = addr;
    return kudu_pkg::page_beats_left(addr_word);
  endfunction

  // The depth is not a power of two, so the pointers wrap by hand. Every
  // step is below the depth, so one subtraction brings the sum back into range.
  function automatic logic [PtrW-1:0] ptr_add(input logic [PtrW-1:0] ptr,
                                              input logic [SlotW-1:0] step);
    logic [PtrW:0] sum;
    sum = {1'b0, ptr} + (PtrW + 1)'(step);
    return (sum >= DepthWide) ? PtrW'(sum - DepthWide) : sum[PtrW-1:0];
  endfunction

  assign blocked = abort_i || aborted_q;

  // ---------------------------------------------------------------------------
  // Pushes into the capture FIFO
  // ---------------------------------------------------------------------------
  // Pushes count only with capture enabled, before an abort, and up to the
  // pulse's sample count, so a burst never runs past the validated buffer.
  assign push_taken = push_i && cap_en_q && !blocked && (pushed_q != n_samples_q);
  assign push_overflow = push_taken && (count_q == SlotsAll);
  assign push_store = push_taken && !push_overflow;
  assign all_pushed = (pushed_q == n_samples_q);

  kudu_storage #(
      .WIDTH(EntryW),
      .DEPTH(Depth)
  ) u_storage (
      .clk_i  (clk_i),
      .we_i   (push_store),
      .waddr_i(wr_ptr_q),
      .wdata_i({v_im_i, v_re_i, u_im_i, u_re_i}),
      .raddr_i(beat_ptr),
      .rdata_o(beat_entry)
  );

  // ---------------------------------------------------------------------------
  // Burst scheduling
  // ---------------------------------------------------------------------------
  // A burst takes every sample waiting, up to CapBurst, shortened so neither
  // the u nor the v burst crosses a 4 KB page. Issuing as soon as one sample
  // waits keeps the FIFO nearly empty, so it rides out the longest write stall;
  // at 1 % bus load the short steady-state bursts cost nothing.
  assign u_page_left = beats_to_page_end(ucap_addr_q);
  assign v_page_left = beats_to_page_end(vcap_addr_q);

  always_comb begin
    full_burst = CapBurstBeats;
    if (u_page_left < PageBeatW'(full_burst)) begin
      full_burst = SlotW'(u_page_left);
    end
    if (v_page_left < PageBeatW'(full_burst)) begin
      full_burst = SlotW'(v_page_left);
    end
  end

  assign cap_burst_beats = (count_q >= full_burst) ? full_burst : count_q;
  assign start_cap_burst = (state_q == WsIdle) && cap_en_q && !blocked && (count_q != '0);
  assign discard = (state_q == WsIdle) && blocked && (count_q != '0);
  // The status record goes out only after every capture burst is answered.
  assign start_status = (state_q == WsIdle) && stat_pending_q && (count_q == '0) &&
      (cap_outstanding_q == '0) && !start_cap_burst;

  assign req_accept = req_valid_q && wr_req_ready_i;
  assign w_accept = wdata_valid_q && wr_data_ready_i;
  assign w_last_accept = w_accept && wlast_q;
  assign in_data_state = (state_q == WsDataU) || (state_q == WsDataV) || (state_q == WsDataStat);
  assign load_beat = in_data_state && (beats_loaded_q != burst_beats_q) &&
      (!wdata_valid_q || wr_data_ready_i);
  assign free_burst = (state_q == WsDataV) && w_last_accept;

  // The B of the status write is the only one that comes with no capture
  // burst outstanding, since the status write waits for those.
  assign cap_resp = wr_resp_valid_i && (cap_outstanding_q != '0);
  assign status_resp = wr_resp_valid_i && (cap_outstanding_q == '0);

  assign stat_req_edge = stat_req_i && !stat_req_prev_q;

  // ---------------------------------------------------------------------------
  // Write data: the beat at head + beats_loaded, u or v lanes sign-extended
  // ---------------------------------------------------------------------------
  assign beat_ptr = ptr_add(head_ptr_q, beats_loaded_q);

  always_comb begin
    case (state_q)
      WsDataU: begin
        next_word = {LaneW'(signed'(beat_entry.u_im)), LaneW'(signed'(beat_entry.u_re))};
      end
      WsDataV: begin
        next_word = {LaneW'(signed'(beat_entry.v_im)), LaneW'(signed'(beat_entry.v_re))};
      end
      default: begin
        // Status record word w sits at bits [64*w +: 64].
        next_word = stat_rec_q[WordW*beats_loaded_q[StatusWordW-1:0]+:WordW];
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= WsIdle;
      burst_beats_q  <= '0;
      beats_loaded_q <= '0;
      req_valid_q    <= 1'b0;
      req_addr_q     <= '0;
      req_len_q      <= '0;
      wdata_valid_q  <= 1'b0;
      wdata_q        <= '0;
      wlast_q        <= 1'b0;
      ucap_addr_q    <= '0;
      vcap_addr_q    <= '0;
    end else begin
      if (start_i) begin
        ucap_addr_q <= ucap_base_i[AXI_AW-1:0];
        vcap_addr_q <= vcap_base_i[AXI_AW-1:0];
      end
      unique case (state_q)
        WsIdle: begin
          if (start_cap_burst) begin
            state_q       <= WsReqU;
            burst_beats_q <= cap_burst_beats;
            req_valid_q   <= 1'b1;
            req_addr_q    <= ucap_addr_q;
            req_len_q     <= 8'(cap_burst_beats - SlotW'(1));
          end else if (start_status) begin
            state_q       <= WsReqStat;
            burst_beats_q <= StatusBeats;
            req_valid_q   <= 1'b1;
            req_addr_q    <= stat_addr_q;
            req_len_q     <= 8'(StatusBeats - SlotW'(1));
          end
        end
        WsReqU, WsReqV: begin
          if (req_accept) begin
            state_q        <= (state_q == WsReqU) ? WsDataU : WsDataV;
            req_valid_q    <= 1'b0;
            beats_loaded_q <= '0;
            if (state_q == WsReqU) begin
              ucap_addr_q <= ucap_addr_q + (AXI_AW'(burst_beats_q) << WordShift);
            end else begin
              vcap_addr_q <= vcap_addr_q + (AXI_AW'(burst_beats_q) << WordShift);
            end
          end else if (blocked) begin
            // Not yet accepted, so not started: withdraw it.
            state_q     <= WsIdle;
            req_valid_q <= 1'b0;
          end
        end
        WsDataU: begin
          if (w_last_accept) begin
            if (blocked) begin
              state_q <= WsIdle;
            end else begin
              state_q     <= WsReqV;
              req_valid_q <= 1'b1;
              req_addr_q  <= vcap_addr_q;
              req_len_q   <= 8'(burst_beats_q - SlotW'(1));
            end
          end
        end
        WsDataV: begin
          if (w_last_accept) begin
            state_q <= WsIdle;
          end
        end
        WsReqStat: begin
          if (req_accept) begin
            state_q        <= WsDataStat;
            req_valid_q    <= 1'b0;
            beats_loaded_q <= '0;
          end
        end
        WsDataStat: begin
          if (w_last_accept) begin
            state_q <= WsStatResp;
          end
        end
        WsStatResp: begin
          if (status_resp) begin
            state_q <= WsIdle;
          end
        end
      endcase
      // W beats: the output register refills as soon as its beat is taken.
      if (load_beat) begin
        wdata_valid_q  <= 1'b1;
        wdata_q        <= next_word;
        wlast_q        <= (beats_loaded_q == burst_beats_q - SlotW'(1));
        beats_loaded_q <= beats_loaded_q + SlotW'(1);
      end else if (w_accept) begin
        wdata_valid_q <= 1'b0;
      end
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_addr_o = req_addr_q;
  assign wr_req_len_o = req_len_q;
  assign wr_data_valid_o = wdata_valid_q;
  assign wr_data_o = wdata_q;
  assign wr_data_last_o = wlast_q;

  // ---------------------------------------------------------------------------
  // FIFO pointers, pulse state and outstanding capture bursts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_en_q          <= 1'b0;
      aborted_q         <= 1'b0;
      n_samples_q       <= '0;
      pushed_q          <= '0;
      wr_ptr_q          <= '0;
      head_ptr_q        <= '0;
      count_q           <= '0;
      cap_outstanding_q <= '0;
    end else begin
      if (start_i) begin
        cap_en_q    <= cap_en_i;
        aborted_q   <= 1'b0;
        n_samples_q <= n_samples_i;
        pushed_q    <= '0;
        wr_ptr_q    <= '0;
        head_ptr_q  <= '0;
        count_q     <= '0;
      end else begin
        if (abort_i) begin
          aborted_q <= 1'b1;
        end
        if (push_taken) begin
          pushed_q <= pushed_q + CountW'(1);
        end
        if (push_store) begin
          wr_ptr_q <= ptr_add(wr_ptr_q, SlotW'(1));
        end
        // After an abort the samples not in a started burst are dropped.
        if (discard) begin
          head_ptr_q <= wr_ptr_q;
          count_q    <= '0;
        end else begin
          if (free_burst) begin
            head_ptr_q <= ptr_add(head_ptr_q, burst_beats_q);
          end
          count_q <= count_q + (push_store ? SlotW'(1) : '0) - (free_burst ? burst_beats_q : '0);
        end
      end
      if (req_accept && (state_q == WsReqU || state_q == WsReqV)) begin
        cap_outstanding_q <= cap_outstanding_q + OutW'(1) - (cap_resp ? OutW'(1) : '0);
      end else if (cap_resp) begin
        cap_outstanding_q <= cap_outstanding_q - OutW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status request and the unit's strobes
  // ---------------------------------------------------------------------------
  // The request is taken on its rising edge, so a sequencer holding it high
  // until stat_done_o does not start a second write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_req_prev_q <= 1'b0;
      stat_pending_q  <= 1'b0;
      stat_addr_q     <= '0;
      stat_rec_q      <= '0;
      overflow_q      <= 1'b0;
      wr_err_q        <= 1'b0;
      stat_done_q     <= 1'b0;
      stat_err_q      <= 1'b0;
    end else begin
      stat_req_prev_q <= stat_req_i;
      if (stat_req_edge && !stat_pending_q) begin
        stat_pending_q <= 1'b1;
        stat_addr_q    <= stat_addr_i[AXI_AW-1:0];
        stat_rec_q     <= stat_rec_i;
      end else if ((state_q == WsStatResp) && status_resp) begin
        stat_pending_q <= 1'b0;
      end
      overflow_q  <= push_overflow;
      wr_err_q    <= cap_resp && wr_resp_err_i;
      stat_done_q <= (state_q == WsStatResp) && status_resp;
      stat_err_q  <= (state_q == WsStatResp) && status_resp && wr_resp_err_i;
    end
  end

  assign overflow_o = overflow_q;
  assign wr_err_o = wr_err_q;
  assign stat_done_o = stat_done_q;
  assign stat_err_o = stat_err_q;
  assign idle_o = (state_q == WsIdle) && (count_q == '0) && (cap_outstanding_q == '0) &&
      !stat_pending_q;

  // ---------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------
  if (BURST_LEN < 2 || BURST_LEN > kudu_pkg::FifoDepth) begin : g_bad_burst
    $fatal(1, "kudu_capture: BURST_LEN must be 2 to 16");
  end
  if (AXI_AW < 13 || AXI_AW > 32) begin : g_bad_aw
    $fatal(1, "kudu_capture: AXI_AW must be 13 to 32");
  end
  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_capture: DATA_W must be 16 to 18");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  c_cap_fifo_8_or_more :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_q >= SlotW'(8));
  // More samples wait than the 4 KB page end of the u or v buffer lets go.
  c_cap_burst_cut_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_cap_burst && full_burst < CapBurstBeats && count_q > full_burst);
  // After an abort: samples not in a started burst dropped, a request withdrawn,
  // a u burst finished without its v burst.
  c_cap_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) discard);
  c_cap_request_withdrawn :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == WsReqU || state_q == WsReqV) && !req_accept && blocked);
  c_cap_u_burst_then_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == WsDataU && w_last_accept && blocked);
  c_cap_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_overflow);
  c_cap_wr_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_resp && wr_resp_err_i);
  c_cap_status_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_status);

  a_count_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= SlotsAll);
  a_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_add(
      head_ptr_q, (count_q == SlotsAll) ? '0 : count_q
  ) == wr_ptr_q);
  a_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_ptr_q) < Depth) && (32'(head_ptr_q) < Depth));
  // The store's depth is not a power of two, so some addresses name no word.
  // The store has no reset to qualify a check of its own; the pointers are
  // checked here, under this unit's reset.
  a_beat_ptr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(beat_ptr) < Depth);
  a_outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_outstanding_q <= OutW'(MaxOutstanding));
  // One edge out of reset: a request or beat stalled before a reset, however
  // short, is dropped by it, so no |=> below spans one.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  // A request holds until accepted; only an abort withdraws a capture request.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q && !wr_req_ready_i && !blocked |=> !past_valid_q ||
      (req_valid_q && $stable(
      req_addr_q
  ) && $stable(
      req_len_q
  )));
  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdata_valid_q && !wr_data_ready_i |=> !past_valid_q ||
      (wdata_valid_q && $stable(
      wdata_q
  ) && $stable(
      wlast_q
  )));
  a_req_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> (state_q == WsReqStat) ? (32'(req_len_q) == StatusWords - 1) :
      (32'(req_len_q) < BURST_LEN));
  a_req_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> 32'(req_len_q) < 32'(beats_to_page_end(
      req_addr_q
  )));
  // The status write takes the record's words in order, one per beat.
  a_status_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_beat && state_q == WsDataStat |-> 32'(beats_loaded_q) < StatusWords);
  // Every beat of a capture burst is already in the FIFO when its AW goes out.
  a_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q && (state_q == WsReqU || state_q == WsReqV) |-> count_q >= burst_beats_q);
  a_no_push_past_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && cap_en_q && !blocked |-> !all_pushed);
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (state_q == WsIdle) && (cap_outstanding_q == '0) && !stat_pending_q);
  a_stat_req_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_req_edge |-> !stat_pending_q);
  a_status_resp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_resp |-> state_q == WsStatResp);
  // After an abort no capture burst is requested; the status write still is.
  a_no_burst_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q && !req_valid_q |=> !past_valid_q || !req_valid_q || (state_q == WsReqStat));

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal. The count bound
  // and the pointer distance are a_count_bounded and a_pointers_match_count
  // above; a_data_held covers the AW, these cover the whole burst.
  logic in_capture_burst;
  assign in_capture_burst = (state_q == WsReqU) || (state_q == WsDataU) ||
      (state_q == WsReqV) || (state_q == WsDataV);
  // From its AW to the v burst's last beat, a capture burst's samples stay in
  // the FIFO, and every W beat loaded reads one of them.
  a_burst_data_in_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_capture_burst |-> (burst_beats_q != '0) && (burst_beats_q <= CapBurstBeats) &&
      (burst_beats_q <= count_q) && (!in_data_state || (beats_loaded_q <= burst_beats_q)));
  a_beat_from_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_beat && in_capture_burst |-> beats_loaded_q < count_q);
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them; proved by k-induction.
  logic f_in_capture_burst;
  assign f_in_capture_burst = (state_q == WsReqU) || (state_q == WsDataU) ||
      (state_q == WsReqV) || (state_q == WsDataV);

  f_count_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= SlotsAll);
  f_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_add(
      head_ptr_q, (count_q == SlotsAll) ? '0 : count_q
  ) == wr_ptr_q);
  f_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_ptr_q) < Depth) && (32'(head_ptr_q) < Depth));
  // No write burst is requested for data not in the FIFO, and none of its
  // beats reads past the samples held.
  f_aw_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(req_valid_q && ((state_q == WsReqU) || (state_q == WsReqV))) ||
      (burst_beats_q <= count_q));
  f_burst_data_in_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !f_in_capture_burst || ((burst_beats_q != '0) && (burst_beats_q <= CapBurstBeats) &&
      (burst_beats_q <= count_q) && (!in_data_state || (beats_loaded_q <= burst_beats_q))));
  f_beat_from_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_beat && f_in_capture_burst) || (beats_loaded_q < count_q));
`endif

endmodule
