// Formal harness for kudu_vsum: every input free. The active set changes only
// in the cycle after a boundary strobe, takes the shadow set of that cycle
// whole, and stays zero from reset until the first boundary.
module kudu_formal_vsum #(
    parameter int unsigned DATA_W = 18
) (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input kudu_vsum_pkg::vsum_cfg_t                                        cfg_i,
    input logic                                                            boundary_i,
    input logic                                                            strobe_i,
    input logic                     [kudu_vsum_pkg::NumCh-1:0][DATA_W-1:0] ch_data_i,
    input logic                                                            sat_clear_i
);

  kudu_vsum_pkg::vsum_cfg_t active;
  // Last cycle's view, reset with the block, so each property is one expression.
  kudu_vsum_pkg::vsum_cfg_t active_q;
  kudu_vsum_pkg::vsum_cfg_t cfg_q;
  logic                     boundary_q;
  logic                     seen_boundary_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_vsum #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .boundary_i (boundary_i),
      .strobe_i   (strobe_i),
      .ch_data_i  (ch_data_i),
      .sat_clear_i(sat_clear_i),
      .if_o       (),
      .if_valid_o (),
      .mon_valid_o(),
      .mon_phase_o(),
      .mon_sum_i_o(),
      .mon_sum_q_o(),
      .mon_ch_i_o (),
      .mon_ch_q_o (),
      .mon_sat_o  (),
      .sat_o      (),
      .sat_count_o(),
      .active_o   (active)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= '0;
      cfg_q           <= '0;
      boundary_q      <= 1'b0;
      seen_boundary_q <= 1'b0;
    end else begin
      active_q   <= active;
      cfg_q      <= cfg_i;
      boundary_q <= boundary_i;
      if (boundary_i) begin
        seen_boundary_q <= 1'b1;
      end
    end
  end

  // The active set moves only in the cycle after a boundary strobe.
  f_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active == active_q || boundary_q);
  // After a boundary it holds the shadow set of the boundary cycle, whole.
  f_active_takes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !boundary_q || active == cfg_q);
  // From reset to the first boundary the active set is zero.
  f_zero_until_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_boundary_q || active == '0);

endmodule
