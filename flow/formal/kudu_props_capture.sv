// Port properties of kudu_capture's status write: a request made with the unit
// idle gives one 4-beat INCR burst at the latched address carrying the record's
// words in order, last on the fourth. One expression each under FORMAL;
// concurrent SVA otherwise.
module kudu_props_capture #(
    parameter int unsigned AXI_AW = 32,
    parameter int unsigned SLOT_W = 5
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               stat_req_i,
    input logic                  [      31:0] stat_addr_i,
    input kudu_pkg::status_rec_t              stat_rec_i,
    input logic                               idle_o,
    input logic                               wr_req_valid_o,
    input logic                  [AXI_AW-1:0] wr_req_addr_o,
    input logic                  [       7:0] wr_req_len_o,
    input logic                               wr_req_ready_i,
    input logic                               wr_data_valid_o,
    input logic                  [      63:0] wr_data_o,
    input logic                               wr_data_last_o,
    input logic                               wr_data_ready_i,
    input logic                               stat_done_o,
    // The unit's own view, for the inductive links only: FIFO empty and no
    // capture burst outstanding, the status request pending, its latched
    // address and record, the write state (idle, status request, data,
    // response, any request state, any data state), the beats loaded into the
    // W register and the burst's length.
    input logic                               quiet_i,
    input logic                               pending_i,
    input logic                  [AXI_AW-1:0] int_addr_i,
    input kudu_pkg::status_rec_t              int_rec_i,
    input logic                               st_idle_i,
    input logic                               st_req_i,
    input logic                               st_data_i,
    input logic                               st_resp_i,
    input logic                  [SLOT_W-1:0] beats_loaded_i,
    input logic                  [SLOT_W-1:0] burst_beats_i,
    input logic                               st_any_req_i,
    input logic                               st_any_data_i
);

  localparam int unsigned StatusWords = kudu_pkg::StatusWords;
  localparam int unsigned BeatW = $clog2(StatusWords + 1);
  localparam logic [BeatW-1:0] LastBeat = BeatW'(StatusWords - 1);
  localparam logic [BeatW-1:0] AllBeats = BeatW'(StatusWords);
  localparam logic [7:0] StatusLen = 8'(StatusWords - 1);

  // A status write requested with the unit idle (as the sequencer does after
  // its drain), until stat_done_o: its address and record as latched with the
  // request, whether its AW was taken, and the W beats taken.
  logic                               status_q;
  logic                  [AXI_AW-1:0] addr_q;
  kudu_pkg::status_rec_t              rec_q;
  logic                               aw_taken_q;
  logic                  [ BeatW-1:0] beats_q;
  logic                               stat_req_prev_q;
  logic                               request_now;
  logic                  [      63:0] word_due;
  logic                               data_ok;

  assign request_now = stat_req_i && !stat_req_prev_q && idle_o && !status_q;
  assign word_due = rec_q[64*beats_q[BeatW-2:0]+:64];
  // W register: beats taken plus the one shown.
  assign data_ok = 32'(beats_loaded_i) == 32'(beats_q) + 32'(wr_data_valid_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q        <= 1'b0;
      addr_q          <= '0;
      rec_q           <= '0;
      aw_taken_q      <= 1'b0;
      beats_q         <= '0;
      stat_req_prev_q <= 1'b0;
    end else begin
      stat_req_prev_q <= stat_req_i;
      if (request_now) begin
        status_q   <= 1'b1;
        addr_q     <= stat_addr_i[AXI_AW-1:0];
        rec_q      <= stat_rec_i;
        aw_taken_q <= 1'b0;
        beats_q    <= '0;
      end else if (status_q) begin
        if (stat_done_o) begin
          status_q <= 1'b0;
        end
        if (wr_req_valid_o && wr_req_ready_i) begin
          aw_taken_q <= 1'b1;
        end
        if (wr_data_valid_o && wr_data_ready_i) begin
          beats_q <= beats_q + BeatW'(1);
        end
      end
    end
  end

`ifdef FORMAL
  // One burst of the record's four words at the status address.
  p_status_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && wr_req_valid_o) || (wr_req_len_o == StatusLen));
  p_status_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && wr_req_valid_o) || (wr_req_addr_o == addr_q));
  p_status_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(status_q && wr_req_valid_o) || !aw_taken_q);
  // The words in order, last on the fourth, none after it.
  p_status_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && wr_data_valid_o) || (beats_q <= LastBeat));
  p_status_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && wr_data_valid_o) || (wr_data_o == word_due));
  p_status_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && wr_data_valid_o) || (wr_data_last_o == (beats_q == LastBeat)));
  // The links: during the status write the FIFO is empty with nothing
  // outstanding, the unit holds the same request, and its state follows the
  // burst's progress.
  p_link_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !status_q || quiet_i);
  p_link_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !status_q || pending_i || (stat_done_o && st_idle_i));
  p_link_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !status_q || ((int_addr_i == addr_q) && (int_rec_i == rec_q)));
  p_link_before_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && !aw_taken_q) || ((st_idle_i || st_req_i) && !wr_data_valid_o && (beats_q == '0) &&
      !stat_done_o));
  p_link_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && aw_taken_q) || (st_data_i && data_ok) || ((st_resp_i || st_idle_i) &&
      !wr_data_valid_o && (beats_q == AllBeats)));
  p_link_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(status_q && stat_done_o) || st_idle_i);
  p_link_request_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(status_q && st_req_i) || wr_req_valid_o);
  p_link_request_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_req_valid_o || st_any_req_i);
  p_link_data_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wr_data_valid_o || st_any_data_i);
  p_link_last_coherent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !wr_data_valid_o || (wr_data_last_o == (beats_loaded_i == burst_beats_i)));
  p_link_burst_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(status_q && (st_req_i || st_data_i)) || (32'(burst_beats_i) == StatusWords));
`else
  p_status_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && wr_req_valid_o |-> wr_req_len_o == StatusLen);
  p_status_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && wr_req_valid_o |-> wr_req_addr_o == addr_q);
  p_status_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && wr_req_valid_o |-> !aw_taken_q);
  p_status_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && wr_data_valid_o |-> beats_q <= LastBeat);
  p_status_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && wr_data_valid_o |-> wr_data_o == word_due);
  p_status_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q && wr_data_valid_o |-> wr_data_last_o == (beats_q == LastBeat));
  p_link_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q |-> quiet_i);
  p_link_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q |-> pending_i || (stat_done_o && st_idle_i));
  p_link_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q |-> int_addr_i == addr_q && int_rec_i == rec_q);
  p_link_before_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q && !aw_taken_q |-> (st_idle_i || st_req_i) && !wr_data_valid_o && beats_q == '0 && !stat_done_o);
  p_link_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q && aw_taken_q |-> (st_data_i && data_ok) ||
      ((st_resp_i || st_idle_i) && !wr_data_valid_o && beats_q == AllBeats));
  p_link_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && stat_done_o |-> st_idle_i);
  p_link_request_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_q && st_req_i |-> wr_req_valid_o);
  p_link_request_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_req_valid_o |-> st_any_req_i);
  p_link_data_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_data_valid_o |-> st_any_data_i);
  p_link_last_coherent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_data_valid_o |-> wr_data_last_o == (beats_loaded_i == burst_beats_i));
  p_link_burst_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_q && (st_req_i || st_data_i) |-> 32'(burst_beats_i) == StatusWords);
`endif

endmodule
