// Synchronous FIFO on kudu_storage: head data shown combinationally (show-ahead),
// push while full and pop while empty are ignored; flush empties it.
module kudu_fifo #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              flush_i,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] data_i,
    input  logic              pop_i,
    output logic              full_o,
    output logic              empty_o,
    output logic [ WIDTH-1:0] data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(DEPTH - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  logic [ AddrW-1:0] wr_ptr_q;
  logic [ AddrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push_accept;
  logic              pop_accept;

  // Flags come from the registered count only, so a pop never makes room for a
  // push in the same cycle: full and empty mean what they show.
  assign full_o = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign push_accept = push_i && !full_o && !flush_i;
  assign pop_accept = pop_i && !empty_o && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_accept) begin
        wr_ptr_q <= (wr_ptr_q == LastAddr) ? '0 : wr_ptr_q + AddrW'(1);
      end
      if (pop_accept) begin
        rd_ptr_q <= (rd_ptr_q == LastAddr) ? '0 : rd_ptr_q + AddrW'(1);
      end
      if (push_accept && !pop_accept) begin
        count_q <= count_q + CountW'(1);
      end else if (pop_accept && !push_accept) begin
        count_q <= count_q - CountW'(1);
      end
    end
  end

  kudu_storage #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_storage (
      .clk_i  (clk_i),
      .we_i   (push_accept),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .raddr_i(rd_ptr_q),
      .rdata_o(data_o)
  );

  if (DEPTH < 1) begin : g_bad_params
    $fatal(1, "kudu_fifo: DEPTH must be at least 1");
  end

`ifndef SYNTHESIS
  // One edge out of reset: a |=> that began before a reset, however short,
  // is not judged on the reset state.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o && !flush_i));
  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o && !flush_i));
  // With a depth of 2^k - 1 the count cannot exceed it by construction.
  if ((2 ** CountW) - 1 > DEPTH) begin : g_count_check
    a_count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  end
  // The pointers differ by the count, modulo the depth.
  a_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_ptr_q) + DEPTH - 32'(rd_ptr_q)) % DEPTH == 32'(count_q) % DEPTH);
  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !past_valid_q || empty_o);

  // Formal properties
  // Concurrent forms of the properties proved in flow/formal; the count bound
  // and the pointer distance are the two assertions above.
  a_flags_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (full_o == (count_q == FullCount)) && (empty_o == (count_q == '0)));
  // With a power-of-two depth every pointer value names a word.
  if ((1 << AddrW) != DEPTH) begin : g_pointer_check
    a_pointers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_ptr_q <= LastAddr) && (rd_ptr_q <= LastAddr));
  end
  a_full_empty_pointers_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (full_o || empty_o) |-> (wr_ptr_q == rd_ptr_q));
  // Order and data: the entry pushed while none is tracked is followed to the
  // head, where it must show its own data after exactly the entries before it.
  // The formal flow proves this for a freely chosen entry (kudu_formal_fifo_order).
  logic              order_tracking_q;
  logic [ WIDTH-1:0] order_data_q;
  logic [CountW-1:0] order_ahead_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_tracking_q <= 1'b0;
      order_data_q     <= '0;
      order_ahead_q    <= '0;
    end else if (flush_i) begin
      order_tracking_q <= 1'b0;
    end else if (!order_tracking_q) begin
      if (push_accept) begin
        order_tracking_q <= 1'b1;
        order_data_q     <= data_i;
        order_ahead_q    <= count_q - (pop_accept ? CountW'(1) : '0);
      end
    end else if (pop_accept) begin
      if (order_ahead_q == '0) begin
        order_tracking_q <= 1'b0;
      end else begin
        order_ahead_q <= order_ahead_q - CountW'(1);
      end
    end
  end
  a_tracked_entry_in_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_tracking_q |-> order_ahead_q < count_q);
  a_tracked_entry_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_tracking_q && (order_ahead_q == '0) |-> data_o == order_data_q);
`endif

`ifdef FORMAL
  // Formal properties
  // One expression each, as the formal flow takes them; proved by k-induction.
  f_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  f_flags_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (full_o == (count_q == FullCount)) && (empty_o == (count_q == '0)));
  if ((1 << AddrW) != DEPTH) begin : g_pointer_check_formal
    f_pointers_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wr_ptr_q <= LastAddr) && (rd_ptr_q <= LastAddr));
  end
  f_pointers_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wr_ptr_q) + DEPTH - 32'(rd_ptr_q)) % DEPTH == 32'(count_q) % DEPTH);
  f_full_empty_pointers_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(full_o || empty_o) || (wr_ptr_q == rd_ptr_q));
`endif

endmodule
