// AXI4 master port: the descriptor and prefetch read clients share AR/R through
// a round-robin arbiter and an in-order steering queue; the capture/status
// writer owns AW/W/B. Every AXI output comes from a flop; RREADY and BREADY stay high.
module kudu_axi_master #(
    parameter int unsigned AXI_AW = 32,
    parameter int unsigned AXI_DW = 64,
    parameter int unsigned AXI_IW = 4,
    parameter int unsigned BURST_LEN = 8,
    parameter type axi_req_t = kudu_pkg::axi_req_t,
    parameter type axi_rsp_t = kudu_pkg::axi_rsp_t
) (
    input  logic                  clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     [       3:0] rd_cache_i,
    input  logic     [       2:0] rd_prot_i,
    input  logic     [       3:0] wr_cache_i,
    input  logic     [       2:0] wr_prot_i,
    // Descriptor read port
    input  logic                  desc_req_valid_i,
    input  logic     [AXI_AW-1:0] desc_req_addr_i,
    input  logic     [       7:0] desc_req_len_i,
    output logic                  desc_req_ready_o,
    output logic                  desc_beat_valid_o,
    output logic     [AXI_DW-1:0] desc_beat_data_o,
    output logic                  desc_beat_last_o,
    output logic                  desc_beat_err_o,
    // Prefetch read port
    input  logic                  pf_req_valid_i,
    input  logic     [AXI_AW-1:0] pf_req_addr_i,
    input  logic     [       7:0] pf_req_len_i,
    input  logic     [       1:0] pf_req_tag_i,
    output logic                  pf_req_ready_o,
    output logic                  pf_beat_valid_o,
    output logic     [AXI_DW-1:0] pf_beat_data_o,
    output logic                  pf_beat_last_o,
    output logic                  pf_beat_err_o,
    output logic     [       1:0] pf_beat_tag_o,
    // Write port
    input  logic                  wr_req_valid_i,
    input  logic     [AXI_AW-1:0] wr_req_addr_i,
    input  logic     [       7:0] wr_req_len_i,
    output logic                  wr_req_ready_o,
    input  logic                  wr_data_valid_i,
    input  logic     [AXI_DW-1:0] wr_data_i,
    input  logic                  wr_data_last_i,
    output logic                  wr_data_ready_o,
    output logic                  wr_resp_valid_o,
    output logic                  wr_resp_err_o,
    // Status
    output logic                  rd_idle_o,
    output logic                  wr_idle_o,
    // AXI4
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i
);

  localparam int unsigned MaxOutstanding = kudu_pkg::MaxOutstanding;
  localparam int unsigned CntW = $clog2(MaxOutstanding + 1);
  localparam logic [CntW-1:0] CntMax = CntW'(MaxOutstanding);
  localparam int unsigned LenW = 8;
  localparam int unsigned TagW = 2;
  localparam int unsigned WordBytes = AXI_DW / 8;
  localparam logic [2:0] AxSizeWord = 3'($clog2(WordBytes));
  // The status record goes out as one burst of all its words whatever BURST_LEN.
  localparam int unsigned StatusWords = kudu_pkg::StatusWords;

  typedef enum logic {
    PortDesc = 1'b0,
    PortPf   = 1'b1
  } rd_port_e;

  // One entry per accepted read burst, in issue order: who gets its R beats.
  typedef struct packed {
    rd_port_e        port;
    logic [TagW-1:0] tag;
    logic [LenW-1:0] len;
  } rd_entry_t;

  // ---------------------------------------------------------------------------
  // Read address: arbitration and the AR register
  // ---------------------------------------------------------------------------
  logic                   ar_valid_q;
  logic      [AXI_AW-1:0] ar_addr_q;
  logic      [  LenW-1:0] ar_len_q;
  logic      [       3:0] ar_cache_q;
  logic      [       2:0] ar_prot_q;
  rd_port_e               last_rd_port_q;
  logic                   rd_slot_free;
  logic                   grant_desc;
  logic                   grant_pf;
  logic                   rd_accept;
  rd_entry_t              rd_new_entry;
  rd_entry_t              rd_head;
  logic                   rdq_full;
  logic                   rdq_empty;
  logic                   rdq_pop;
  logic      [  CntW-1:0] rd_outstanding;

  // Ready depends only on flops and the clients' own valid flops: the AR slot
  // must be empty and the steering queue must have room (at most four bursts).
  assign rd_slot_free = !ar_valid_q && !rdq_full;

  // Round-robin between the two clients: on a tie the one not granted last wins.
  always_comb begin
    grant_desc = 1'b0;
    grant_pf   = 1'b0;
    if (rd_slot_free) begin
      if (desc_req_valid_i && (!pf_req_valid_i || last_rd_port_q == PortPf)) begin
        grant_desc = 1'b1;
      end else if (pf_req_valid_i) begin
        grant_pf = 1'b1;
      end
    end
  end

  assign desc_req_ready_o = grant_desc;
  assign pf_req_ready_o = grant_pf;
  assign rd_accept = grant_desc || grant_pf;

  always_comb begin
    rd_new_entry.port = grant_desc ? PortDesc : PortPf;
    rd_new_entry.tag  = grant_desc ? '0 : pf_req_tag_i;
    rd_new_entry.len  = grant_desc ? desc_req_len_i : pf_req_len_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q     <= 1'b0;
      ar_addr_q      <= '0;
      ar_len_q       <= '0;
      ar_cache_q     <= '0;
      ar_prot_q      <= '0;
      last_rd_port_q <= PortPf;
    end else begin
      if (rd_accept) begin
        ar_valid_q     <= 1'b1;
        ar_addr_q      <= grant_desc ? desc_req_addr_i : pf_req_addr_i;
        ar_len_q       <= rd_new_entry.len;
        ar_cache_q     <= rd_cache_i;
        ar_prot_q      <= rd_prot_i;
        last_rd_port_q <= rd_new_entry.port;
      end else if (ar_valid_q && axi_rsp_i.ar_ready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  // The queue entry is written when the master accepts the request, before AR
  // goes out, so it always exists when the burst's first R beat arrives.
  kudu_fifo #(
      .WIDTH($bits(rd_entry_t)),
      .DEPTH(MaxOutstanding)
  ) u_rd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (rd_accept),
      .data_i (rd_new_entry),
      .pop_i  (rdq_pop),
      .full_o (rdq_full),
      .empty_o(rdq_empty),
      .data_o (rd_head),
      .count_o(rd_outstanding)
  );

  // ---------------------------------------------------------------------------
  // Read data: one register stage, then steering by the queue head
  // ---------------------------------------------------------------------------
  logic              r_valid_q;
  logic [AXI_DW-1:0] r_data_q;
  logic              r_last_q;
  logic              r_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi_rsp_i.r_valid;
    end
  end

  // Datapath flops, qualified by r_valid_q.
  always_ff @(posedge clk_i) begin
    if (axi_rsp_i.r_valid) begin
      r_data_q <= axi_rsp_i.r.data;
      r_last_q <= axi_rsp_i.r.last;
      // SLVERR and DECERR both have RRESP[1] set; EXOKAY never comes (no locks).
      r_err_q  <= axi_rsp_i.r.resp[1];
    end
  end

  assign rdq_pop = r_valid_q && r_last_q;

  assign desc_beat_valid_o = r_valid_q && (rd_head.port == PortDesc);
  assign desc_beat_data_o = r_data_q;
  assign desc_beat_last_o = r_last_q;
  assign desc_beat_err_o = r_err_q;

  assign pf_beat_valid_o = r_valid_q && (rd_head.port == PortPf);
  assign pf_beat_data_o = r_data_q;
  assign pf_beat_last_o = r_last_q;
  assign pf_beat_err_o = r_err_q;
  assign pf_beat_tag_o = rd_head.tag;

  assign rd_idle_o = rdq_empty;

  // ---------------------------------------------------------------------------
  // Write address: the AW register and the outstanding-burst count
  // ---------------------------------------------------------------------------
  logic              aw_valid_q;
  logic [AXI_AW-1:0] aw_addr_q;
  logic [  LenW-1:0] aw_len_q;
  logic [       3:0] aw_cache_q;
  logic [       2:0] aw_prot_q;
  logic [  CntW-1:0] wr_outstanding_q;
  logic              wr_accept;
  logic              b_valid_q;
  logic              b_err_q;

  // A write burst counts as outstanding from acceptance here until its B.
  assign wr_req_ready_o = !aw_valid_q && (wr_outstanding_q != CntMax);
  assign wr_accept = wr_req_valid_i && wr_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q       <= 1'b0;
      aw_addr_q        <= '0;
      aw_len_q         <= '0;
      aw_cache_q       <= '0;
      aw_prot_q        <= '0;
      wr_outstanding_q <= '0;
    end else begin
      if (wr_accept) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= wr_req_addr_i;
        aw_len_q   <= wr_req_len_i;
        aw_cache_q <= wr_cache_i;
        aw_prot_q  <= wr_prot_i;
      end else if (aw_valid_q && axi_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (wr_accept && !b_valid_q) begin
        wr_outstanding_q <= wr_outstanding_q + CntW'(1);
      end else if (b_valid_q && !wr_accept) begin
        wr_outstanding_q <= wr_outstanding_q - CntW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data: accepted only for bursts whose AW was accepted, through a
  // two-entry skid buffer so WREADY never reaches the client combinationally.
  // ---------------------------------------------------------------------------
  logic              w_valid_q;
  logic [AXI_DW-1:0] w_data_q;
  logic              w_last_q;
  logic              w_skid_valid_q;
  logic [AXI_DW-1:0] w_skid_data_q;
  logic              w_skid_last_q;
  logic              w_in_accept;
  logic              w_out_accept;
  logic              wlen_full;
  logic              wlen_empty;
  logic [  CntW-1:0] wlen_count;
  logic              wlen_pop;
  logic [  LenW-1:0] wlen_head;
  logic [  LenW-1:0] w_beat_cnt_q;

  assign wr_data_ready_o = !w_skid_valid_q && !wlen_empty;
  assign w_in_accept = wr_data_valid_i && wr_data_ready_o;
  assign w_out_accept = w_valid_q && axi_rsp_i.w_ready;
  assign wlen_pop = w_in_accept && wr_data_last_i;

  // Lengths of bursts accepted on AW whose data is not yet all taken; the
  // head's length is what the client's WLAST is checked against.
  kudu_fifo #(
      .WIDTH(LenW),
      .DEPTH(MaxOutstanding)
  ) u_wlen_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (wr_accept),
      .data_i (wr_req_len_i),
      .pop_i  (wlen_pop),
      .full_o (wlen_full),
      .empty_o(wlen_empty),
      .data_o (wlen_head),
      .count_o(wlen_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q      <= 1'b0;
      w_data_q       <= '0;
      w_last_q       <= 1'b0;
      w_skid_valid_q <= 1'b0;
      w_skid_data_q  <= '0;
      w_skid_last_q  <= 1'b0;
      w_beat_cnt_q   <= '0;
    end else begin
      if (w_out_accept || !w_valid_q) begin
        // Output register free this cycle: refill from the skid entry first.
        if (w_skid_valid_q) begin
          w_valid_q      <= 1'b1;
          w_data_q       <= w_skid_data_q;
          w_last_q       <= w_skid_last_q;
          w_skid_valid_q <= 1'b0;
        end else if (w_in_accept) begin
          w_valid_q <= 1'b1;
          w_data_q  <= wr_data_i;
          w_last_q  <= wr_data_last_i;
        end else begin
          w_valid_q <= 1'b0;
        end
      end else if (w_in_accept) begin
        w_skid_valid_q <= 1'b1;
        w_skid_data_q  <= wr_data_i;
        w_skid_last_q  <= wr_data_last_i;
      end
      if (w_in_accept) begin
        w_beat_cnt_q <= wr_data_last_i ? '0 : w_beat_cnt_q + LenW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write response: one register stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_err_q   <= 1'b0;
    end else begin
      b_valid_q <= axi_rsp_i.b_valid;
      b_err_q   <= axi_rsp_i.b_valid && axi_rsp_i.b.resp[1];
    end
  end

  assign wr_resp_valid_o = b_valid_q;
  assign wr_resp_err_o = b_err_q;
  assign wr_idle_o = (wr_outstanding_q == '0);

  // ---------------------------------------------------------------------------
  // AXI request assembly
  // ---------------------------------------------------------------------------
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.ar.id    = '0;
    axi_req_o.ar.addr  = ar_addr_q;
    axi_req_o.ar.len   = ar_len_q;
    axi_req_o.ar.size  = AxSizeWord;
    axi_req_o.ar.burst = kudu_pkg::AxiBurstIncr;
    axi_req_o.ar.lock  = 1'b0;
    axi_req_o.ar.cache = ar_cache_q;
    axi_req_o.ar.prot  = ar_prot_q;
    axi_req_o.ar.qos   = '0;
    axi_req_o.r_ready  = 1'b1;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw.id    = '0;
    axi_req_o.aw.addr  = aw_addr_q;
    axi_req_o.aw.len   = aw_len_q;
    axi_req_o.aw.size  = AxSizeWord;
    axi_req_o.aw.burst = kudu_pkg::AxiBurstIncr;
    axi_req_o.aw.lock  = 1'b0;
    axi_req_o.aw.cache = aw_cache_q;
    axi_req_o.aw.prot  = aw_prot_q;
    axi_req_o.aw.qos   = '0;
    axi_req_o.w_valid  = w_valid_q;
    axi_req_o.w.data   = w_data_q;
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = w_last_q;
    axi_req_o.b_ready  = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------
  if (AXI_DW != 64) begin : g_bad_dw
    $fatal(1, "kudu_axi_master: AXI_DW must be 64");
  end
  if (BURST_LEN < 2 || BURST_LEN > 16) begin : g_bad_burst
    $fatal(1, "kudu_axi_master: BURST_LEN must be 2 to 16");
  end
  if ($bits(axi_req_o.ar.addr) != AXI_AW || $bits(axi_req_o.aw.addr) != AXI_AW) begin : g_bad_aw
    $fatal(1, "kudu_axi_master: axi_req_t address width differs from AXI_AW");
  end
  if ($bits(axi_req_o.w.data) != AXI_DW || $bits(axi_rsp_i.r.data) != AXI_DW) begin : g_bad_data
    $fatal(1, "kudu_axi_master: AXI struct data width differs from AXI_DW");
  end
  if ($bits(
          axi_req_o.ar.id
      ) != AXI_IW || $bits(
          axi_req_o.aw.id
      ) != AXI_IW || $bits(
          axi_rsp_i.r.id
      ) != AXI_IW || $bits(
          axi_rsp_i.b.id
      ) != AXI_IW) begin : g_bad_id
    $fatal(1, "kudu_axi_master: AXI struct ID width differs from AXI_IW");
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Test-plan cover points (tb/coverage/test_plan.rst)
  // ---------------------------------------------------------------------------
  c_rd_outstanding_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_outstanding == CntMax);
  c_wr_outstanding_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_outstanding_q == CntMax);
  // The descriptor fetch and the prefetch ask for the read channel at once.
  c_rd_clients_contend :
  cover property (@(posedge clk_i) disable iff (!rst_ni) desc_req_valid_i && pf_req_valid_i);

  logic [LenW-1:0] rd_beat_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_cnt_q <= '0;
    end else if (r_valid_q) begin
      rd_beat_cnt_q <= r_last_q ? '0 : rd_beat_cnt_q + LenW'(1);
    end
  end

  // A burst of len + 1 beats from addr stays within its 4 KB page (the
  // package's one page-end function; a narrower address is zero-extended).
  function automatic logic burst_in_page(input logic [AXI_AW-1:0] addr, input logic [LenW-1:0] len);
    logic [31:0] addr_word;
    addr_word = '0;
    addr_word[AXI_AW-1:0] = addr;
    return 32'(len) < 32'(kudu_pkg::page_beats_left(addr_word));
  endfunction

  // One edge out of reset: a stalled beat before a reset, however short, may
  // be dropped by it (AXI lets a reset clear VALID), so no |=> below spans one.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // AXI: a valid request or data beat holds, unchanged, until its handshake.
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !axi_rsp_i.ar_ready |=> !past_valid_q || (ar_valid_q && $stable(
      axi_req_o.ar
  )));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !axi_rsp_i.aw_ready |=> !past_valid_q || (aw_valid_q && $stable(
      axi_req_o.aw
  )));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_q && !axi_rsp_i.w_ready |=> !past_valid_q || (w_valid_q && $stable(
      axi_req_o.w
  )));
  // Client rules: bursts at most BURST_LEN beats and never across 4 KB.
  // The descriptor is the one exception: always one 16-beat burst.
  a_pf_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_pf |-> 32'(pf_req_len_i) < BURST_LEN);
  a_desc_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_desc |-> 32'(desc_req_len_i) < kudu_pkg::DescWords);
  a_rd_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_accept |-> burst_in_page(
      grant_desc ? desc_req_addr_i : pf_req_addr_i, rd_new_entry.len
  ));
  a_rd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_accept |-> (grant_desc ? desc_req_addr_i[2:0] : pf_req_addr_i[2:0]) == 3'b000);
  // Capture bursts keep BURST_LEN; the status record is one burst of its words.
  a_wr_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_accept |-> 32'(wr_req_len_i) < BURST_LEN || 32'(wr_req_len_i) == StatusWords - 1);
  a_wr_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_accept |-> burst_in_page(
      wr_req_addr_i, wr_req_len_i
  ));
  a_wr_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_accept |-> wr_req_addr_i[2:0] == 3'b000);
  // Outstanding bursts stay within four per direction.
  a_rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_outstanding <= CntMax);
  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_outstanding_q <= CntMax);
  // Responses only for requests made, with ID 0 and RLAST on the burst's last beat.
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !rdq_empty);
  a_r_last_matches_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_q |-> (r_last_q == (rd_beat_cnt_q == rd_head.len)));
  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.r_valid |-> axi_rsp_i.r.id == '0);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> wr_outstanding_q != '0);
  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> axi_rsp_i.b.id == '0);
  // The client's WLAST falls on the beat that its AW length names.
  a_w_last_matches_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_in_accept |-> (wr_data_last_i == (w_beat_cnt_q == wlen_head)));
  // Bursts awaiting data are a subset of the outstanding ones.
  a_wlen_within_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wlen_count <= wr_outstanding_q) && !(wr_accept && wlen_full));
  // The skid entry is used only while the output register is stalled.
  a_skid_behind_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_skid_valid_q |-> w_valid_q);

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal. The outstanding
  // bounds and the AR/AW/W hold rules are a_rd_outstanding, a_wr_outstanding
  // and a_ar_stable, a_aw_stable, a_w_stable above; these add the clients'
  // view: bursts taken from a client and not yet finished back to it.
  logic [CntW:0] rd_open_q;
  logic [CntW:0] wr_open_q;
  logic          rd_last_delivered;

  assign rd_last_delivered = (desc_beat_valid_o && desc_beat_last_o) ||
      (pf_beat_valid_o && pf_beat_last_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      rd_open_q <= rd_open_q + (CntW + 1)'(rd_accept) - (CntW + 1)'(rd_last_delivered);
      wr_open_q <= wr_open_q + (CntW + 1)'(wr_accept) - (CntW + 1)'(wr_resp_valid_o);
    end
  end

  a_rd_open_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open_q <= (CntW + 1)'(MaxOutstanding));
  a_wr_open_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_open_q <= (CntW + 1)'(MaxOutstanding));
  a_rd_idle_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_idle_o == (rd_open_q == '0));
  a_wr_idle_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_idle_o == (wr_open_q == '0));
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them. Registered shadows
  // stand in for $past: the last cycle's AXI payloads and stall flags, and
  // the bursts each side has open, counted at the client ports.
  logic                           f_ar_wait_q;
  logic                           f_aw_wait_q;
  logic                           f_w_wait_q;
  logic [$bits(axi_req_o.ar)-1:0] f_ar_prev_q;
  logic [$bits(axi_req_o.aw)-1:0] f_aw_prev_q;
  logic [ $bits(axi_req_o.w)-1:0] f_w_prev_q;
  logic [                 CntW:0] f_rd_open_q;
  logic [                 CntW:0] f_wr_open_q;
  logic                           f_rd_last_delivered;

  assign f_rd_last_delivered = (desc_beat_valid_o && desc_beat_last_o) ||
      (pf_beat_valid_o && pf_beat_last_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_ar_wait_q <= 1'b0;
      f_aw_wait_q <= 1'b0;
      f_w_wait_q  <= 1'b0;
      f_ar_prev_q <= '0;
      f_aw_prev_q <= '0;
      f_w_prev_q  <= '0;
      f_rd_open_q <= '0;
      f_wr_open_q <= '0;
    end else begin
      f_ar_wait_q <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      f_aw_wait_q <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      f_w_wait_q  <= axi_req_o.w_valid && !axi_rsp_i.w_ready;
      f_ar_prev_q <= axi_req_o.ar;
      f_aw_prev_q <= axi_req_o.aw;
      f_w_prev_q  <= axi_req_o.w;
      f_rd_open_q <= f_rd_open_q + (CntW + 1)'(rd_accept) - (CntW + 1)'(f_rd_last_delivered);
      f_wr_open_q <= f_wr_open_q + (CntW + 1)'(wr_accept) - (CntW + 1)'(wr_resp_valid_o);
    end
  end

  // At most four bursts per direction, in the master's own counts and as the
  // clients see them.
  f_rd_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_outstanding <= CntMax);
  f_wr_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_outstanding_q <= CntMax);
  f_rd_open_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_rd_open_q <= (CntW + 1)'(MaxOutstanding));
  f_wr_open_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_wr_open_q <= (CntW + 1)'(MaxOutstanding));
  // A stalled AR, AW or W stays valid with its payload unchanged.
  f_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !f_ar_wait_q || (axi_req_o.ar_valid && (axi_req_o.ar == f_ar_prev_q)));
  f_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !f_aw_wait_q || (axi_req_o.aw_valid && (axi_req_o.aw == f_aw_prev_q)));
  f_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !f_w_wait_q || (axi_req_o.w_valid && (axi_req_o.w == f_w_prev_q)));
  // Idle exactly when no burst is open; the steering queue holds exactly the
  // open read bursts (the inductive step needs the second).
  f_rd_idle_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_idle_o == (f_rd_open_q == '0));
  f_wr_idle_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_idle_o == (f_wr_open_q == '0));
  f_rd_queue_is_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (CntW + 1)'(rd_outstanding) == f_rd_open_q);
  f_wr_count_is_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (CntW + 1)'(wr_outstanding_q) == f_wr_open_q);
`endif

endmodule
