// Formal harness for kudu_detune_est: every input free. The active set changes
// only in the cycle after a boundary strobe or after the load in the first
// cycle out of reset, and takes the shadow set of that cycle whole; the result
// record changes only with done_o and is zero until the first one.
module kudu_formal_detune_est #(
    parameter bit CHECK_SWAP   = 1'b1,
    parameter bit CHECK_RECORD = 1'b1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input kudu_detune_est_pkg::cfg_t        cfg_i,
    input logic                             boundary_i,
    input logic                             mon_valid_i,
    input logic signed               [17:0] mon_v_i_i,
    input logic signed               [17:0] mon_v_q_i,
    input logic                      [15:0] mon_index_i,
    input logic                      [ 1:0] mon_phase_i,
    input logic                             mon_first_i,
    input logic                             mon_last_i
);

  kudu_detune_est_pkg::cfg_t active;
  kudu_detune_est_pkg::res_t result;
  logic                      done;
  // Last cycle's view, reset with the block, so each property is one expression.
  kudu_detune_est_pkg::cfg_t active_q;
  kudu_detune_est_pkg::cfg_t cfg_q;
  kudu_detune_est_pkg::res_t result_q;
  logic                      boundary_q;
  logic                      first_q;
  logic                      loaded_q;
  logic                      past_q;
  logic                      seen_done_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_detune_est #(
      .DATA_W     (18),
      .MAX_SAMPLES(4096)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .boundary_i  (boundary_i),
      .mon_valid_i (mon_valid_i),
      .mon_v_i_i   (mon_v_i_i),
      .mon_v_q_i   (mon_v_q_i),
      .mon_index_i (mon_index_i),
      .mon_phase_i (mon_phase_i),
      .mon_first_i (mon_first_i),
      .mon_last_i  (mon_last_i),
      .est_valid_o (),
      .est_index_o (),
      .est_phase_o (),
      .est_j_o     (),
      .est_dw_o    (),
      .est_ln_o    (),
      .est_mag_sq_o(),
      .est_masked_o(),
      .est_sat_o   (),
      .est_fit_o   (),
      .done_o      (done),
      .result_o    (result),
      .drop_count_o(),
      .lost_count_o(),
      .cfg_active_o(active)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= '0;
      cfg_q       <= '0;
      result_q    <= '0;
      boundary_q  <= 1'b0;
      first_q     <= 1'b1;
      loaded_q    <= 1'b0;
      past_q      <= 1'b0;
      seen_done_q <= 1'b0;
    end else begin
      active_q   <= active;
      cfg_q      <= cfg_i;
      result_q   <= result;
      boundary_q <= boundary_i;
      first_q    <= 1'b0;
      loaded_q   <= first_q;
      past_q     <= 1'b1;
      if (done) begin
        seen_done_q <= 1'b1;
      end
    end
  end

  if (CHECK_SWAP) begin : g_swap
    // The active set moves only in the cycle after a boundary or the reset load.
    f_active_only_at_boundary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !past_q || active == active_q || boundary_q || loaded_q);
    // Then it holds the shadow set of that cycle, whole.
    f_active_takes_shadow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(boundary_q || loaded_q) || active == cfg_q);
  end

  if (CHECK_RECORD) begin : g_record
    // The record changes only in a cycle with done_o.
    f_record_only_with_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !past_q || result == result_q || done);
    // From reset to the first done_o the record is zero.
    f_record_zero_until_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) seen_done_q || done || result == '0);
  end

endmodule
