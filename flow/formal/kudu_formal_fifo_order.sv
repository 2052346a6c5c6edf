// Formal harness for kudu_fifo order and data at depth 16: one freely chosen
// push is tracked until it is popped, and it must reach the head intact.
module kudu_formal_fifo_order (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic push_i,
    input logic pop_i,
    input logic data_i,
    input logic track_i
);

  localparam int unsigned DataW = 1;  // one bit tells the tracked entry from the rest
  localparam int unsigned Depth = 16;
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              full;
  logic              empty;
  logic [ DataW-1:0] head;
  logic [CountW-1:0] count;
  logic              push_taken;
  logic              pop_taken;
  // The tracked entry: its data and how many entries are ahead of it.
  logic              tracking_q;
  logic [ DataW-1:0] tracked_data_q;
  logic [CountW-1:0] ahead_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_fifo #(
      .WIDTH(DataW),
      .DEPTH(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .full_o (full),
      .empty_o(empty),
      .data_o (head),
      .count_o(count)
  );

  // The FIFO's rules, seen at its ports: a push while full and a pop while
  // empty are ignored, a flush drops everything.
  assign push_taken = push_i && !full && !flush_i;
  assign pop_taken  = pop_i && !empty && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q     <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (!tracking_q) begin
      if (track_i && push_taken) begin
        tracking_q     <= 1'b1;
        tracked_data_q <= data_i;
        ahead_q        <= count - (pop_taken ? CountW'(1) : '0);
      end
    end else if (pop_taken) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - CountW'(1);
      end
    end
  end

  // The tracked entry stays in the FIFO until popped, and reaches the head
  // with its own data after exactly the entries pushed before it.
  f_tracked_entry_in_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracking_q || (ahead_q < count));
  f_tracked_entry_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(tracking_q && (ahead_q == '0)) || (head == tracked_data_q));

endmodule
