// Unit-test wrapper of kudu_predistort: the ports passed through, plus the
// formal proof's bank properties as concurrent SVA, so Verilator runs them too.
module kudu_predistort_tb
  import kudu_predistort_pkg::*;
#(
    parameter  int unsigned DATA_W = 18,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IdxW   = $clog2(DEPTH)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_t                       cfg_i,
    input  logic                       boundary_i,
    input  logic                       tab_wr_valid_i,
    input  logic        [    IdxW-1:0] tab_wr_addr_i,
    input  logic        [2*DATA_W-1:0] tab_wr_data_i,
    input  logic                       tab_commit_i,
    input  logic                       in_valid_i,
    input  logic signed [  DATA_W-1:0] in_i_i,
    input  logic signed [  DATA_W-1:0] in_q_i,
    output logic                       out_valid_o,
    output logic signed [  DATA_W-1:0] out_i_o,
    output logic signed [  DATA_W-1:0] out_q_o,
    output logic                       sat_o,
    output logic                       sat_sticky_o,
    output logic        [  CountW-1:0] sat_count_o,
    output logic                       active_bank_o,
    output logic                       swap_pending_o,
    output logic                       table_valid_o
);

  kudu_predistort #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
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
      .out_valid_o   (out_valid_o),
      .out_i_o       (out_i_o),
      .out_q_o       (out_q_o),
      .sat_o         (sat_o),
      .sat_sticky_o  (sat_sticky_o),
      .sat_count_o   (sat_count_o),
      .active_bank_o (active_bank_o),
      .swap_pending_o(swap_pending_o),
      .table_valid_o (table_valid_o)
  );

  // Cleared by every reset, however short, and set by the first edge after it:
  // a property whose history reaches back over a reset is not checked then.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // The properties of the formal proof (flow/formal/predistort.sby), as concurrent SVA.
  p_bank_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && active_bank_o != $past(
      active_bank_o
  ) |-> $past(
      boundary_i
  ));
  p_bank_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && active_bank_o != $past(
      active_bank_o
  ) |-> $past(
      swap_pending_o || tab_commit_i
  ));
  p_pending_boundary_swaps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    boundary_i && (swap_pending_o || tab_commit_i) |=> !past_valid_q || (active_bank_o != $past(
      active_bank_o
  ) && table_valid_o));
  p_pending_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    swap_pending_o && !boundary_i |=> !past_valid_q || swap_pending_o);
  p_table_valid_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_valid_o |=> !past_valid_q || table_valid_o);
  p_table_valid_rises_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && table_valid_o && !$past(
      table_valid_o
  ) |-> $past(
      boundary_i
  ) && active_bank_o != $past(
      active_bank_o
  ));

endmodule
