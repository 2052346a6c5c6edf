// Formal harness for kudu_predistort: every input free; the active bank changes
// only in the cycle after a boundary strobe that finds a swap pending or a commit.
module kudu_formal_predistort (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kudu_predistort_pkg::cfg_t        cfg_i,
    input logic                             boundary_i,
    input logic                             tab_wr_valid_i,
    input logic                      [ 7:0] tab_wr_addr_i,
    input logic                      [35:0] tab_wr_data_i,
    input logic                             tab_commit_i,
    input logic                             in_valid_i,
    input logic signed               [17:0] in_i_i,
    input logic signed               [17:0] in_q_i
);

  logic active_bank;
  logic swap_pending;
  logic table_valid;
  // Last cycle's view, reset with the block, so each property is one expression.
  logic bank_q;
  logic pending_q;
  logic valid_q;
  logic boundary_q;
  logic commit_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_predistort #(
      .DATA_W(18),
      .DEPTH (256)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .boundary_i    (boundary_i),
      .tab_wr_valid_i(tab_wr_valid_i),
      .tab_wr_addr_i (tab_wr_addr_i),
      .tab_wr_data_i (tab_wr_data_i),
      .tab_commit_i  (tab_commit_i),
      .in_valid_i    (in_valid_i),
      .in_i_i        (in_i_i),
      .in_q_i        (in_q_i),
      .out_valid_o   (),
      .out_i_o       (),
      .out_q_o       (),
      .sat_o         (),
      .sat_sticky_o  (),
      .sat_count_o   (),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending),
      .table_valid_o (table_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q     <= 1'b0;
      pending_q  <= 1'b0;
      valid_q    <= 1'b0;
      boundary_q <= 1'b0;
      commit_q   <= 1'b0;
    end else begin
      bank_q     <= active_bank;
      pending_q  <= swap_pending;
      valid_q    <= table_valid;
      boundary_q <= boundary_i;
      commit_q   <= tab_commit_i;
    end
  end

  // The active bank moves only after a boundary strobe.
  f_bank_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_bank == bank_q || boundary_q);
  // ... and only when that boundary found a swap pending or a commit with it.
  f_bank_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_bank == bank_q || pending_q || commit_q);
  // A boundary that finds a swap pending always swaps, and the table is then valid.
  f_pending_boundary_swaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(boundary_q && (pending_q || commit_q)) || (active_bank != bank_q && table_valid));
  // A pending swap is dropped only by the boundary that takes it.
  f_pending_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pending_q || swap_pending || boundary_q);
  // table_valid never falls outside reset, and rises only with a swap.
  f_table_valid_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q || table_valid);
  f_table_valid_rises_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q || !table_valid || (boundary_q && active_bank != bank_q));

endmodule
