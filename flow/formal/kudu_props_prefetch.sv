// Port properties of kudu_prefetch with the staging register: the entries asked
// for never exceed the FIFO and the staging register, and every returning beat
// finds a free slot. One expression each under FORMAL; concurrent SVA otherwise.
module kudu_props_prefetch #(
    parameter int unsigned SLOT_W = 5
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              start_i,
    input logic              fb_en_i,
    input logic              ff_en_i,
    input logic              rd_req_valid_o,
    input logic [       7:0] rd_req_len_o,
    input logic [       1:0] rd_req_tag_o,
    input logic              rd_req_ready_i,
    input logic              rd_beat_valid_i,
    input logic [       1:0] rd_beat_tag_i,
    input logic              pop_i,
    input logic              entry_valid_o,
    // The unit's credit counters, for the inductive link only.
    input logic [SLOT_W-1:0] reserved_q     [3],
    input logic [SLOT_W-1:0] landed_q       [3],
    input logic              enabled_q      [3],
    input logic              stage_valid_q
);

  localparam int unsigned NumStreams = 3;
  localparam int unsigned FifoDepth = kudu_pkg::FifoDepth;
  localparam int unsigned HeldW = 8;
  localparam logic [HeldW-1:0] HeldMax = HeldW'(FifoDepth + 1);  // the FIFO and the staging register

  // Per stream: entries asked for (accepted request beats) and not yet popped
  // from the staging register, since the pulse's start.
  logic             stream_en_q[NumStreams];
  logic [HeldW-1:0] held_q     [NumStreams];
  logic             pop_taken;
  logic             req_taken;

  assign pop_taken = pop_i && entry_valid_o;
  assign req_taken = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        stream_en_q[s] <= 1'b0;
        held_q[s] <= '0;
      end
    end else if (start_i) begin
      stream_en_q[0] <= fb_en_i;
      stream_en_q[1] <= fb_en_i;
      stream_en_q[2] <= ff_en_i;
      for (int s = 0; s < NumStreams; s++) begin
        held_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (stream_en_q[s]) begin
          held_q[s] <= held_q[s] +
              ((req_taken && rd_req_tag_o == 2'(s)) ? HeldW'(rd_req_len_o) + HeldW'(1) : '0) -
              (pop_taken ? HeldW'(1) : '0);
        end
      end
    end
  end

  // Beats of the request shown and not yet taken, per stream.
  function automatic logic [HeldW-1:0] pending_beats(input int unsigned stream);
    return (rd_req_valid_o && rd_req_tag_o == 2'(stream)) ? HeldW'(rd_req_len_o) + HeldW'(1) : '0;
  endfunction

  for (genvar g = 0; g < NumStreams; g++) begin : g_stream
`ifdef FORMAL
    // Never more entries asked for than the 16 FIFO slots and the staging register hold.
    p_held_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[g] <= HeldMax);
    // No R beat ever waits: every beat of the stream finds a free FIFO slot.
    p_beat_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rd_beat_valid_i && rd_beat_tag_i == 2'(g) && stream_en_q[g]) ||
        (32'(landed_q[g]) < FifoDepth));
    // The link to the unit's counters: asked for and not popped = slots reserved
    // (less the request not yet taken) + the staging register.
    p_held_located :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stream_en_q[g] || (held_q[g] == HeldW'(reserved_q[g]) - pending_beats(
        g
    ) + HeldW'(stage_valid_q)));
    p_enable_tracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stream_en_q[g] == enabled_q[g]);
`else
    p_held_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[g] <= HeldMax);
    p_beat_has_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i && rd_beat_tag_i == 2'(g) && stream_en_q[g] |-> 32'(landed_q[g]) < FifoDepth);
    p_held_located :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_en_q[g] |-> held_q[g] == HeldW'(reserved_q[g]) - pending_beats(
        g
    ) + HeldW'(stage_valid_q));
    p_enable_tracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stream_en_q[g] == enabled_q[g]);
`endif
  end

endmodule
