// The formal proof's properties of kudu_detune_est as concurrent SVA, bound to
// the block in its unit test so Verilator checks them on every cycle: the
// active set moves only after a boundary or the reset load and takes the shadow
// set whole; the record changes only with done_o and is zero until the first.
module kudu_tb_detune_est_props (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      boundary_i,
    input kudu_detune_est_pkg::cfg_t cfg_i,
    input kudu_detune_est_pkg::cfg_t cfg_active_o,
    input logic                      done_o,
    input kudu_detune_est_pkg::res_t result_o
);

  // Last cycle's view, reset with the block.
  kudu_detune_est_pkg::cfg_t active_q;
  kudu_detune_est_pkg::cfg_t cfg_q;
  kudu_detune_est_pkg::res_t result_q;
  logic                      boundary_q;
  logic                      first_q;
  logic                      loaded_q;
  logic                      past_q;
  logic                      seen_done_q;
  logic                      active_moved;
  logic                      swap_cycle;
  logic                      record_moved;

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
      active_q   <= cfg_active_o;
      cfg_q      <= cfg_i;
      result_q   <= result_o;
      boundary_q <= boundary_i;
      first_q    <= 1'b0;
      loaded_q   <= first_q;
      past_q     <= 1'b1;
      if (done_o) begin
        seen_done_q <= 1'b1;
      end
    end
  end

  assign active_moved = past_q && (cfg_active_o != active_q);
  assign swap_cycle   = boundary_q || loaded_q;
  assign record_moved = past_q && (result_o != result_q);

  p_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_moved |-> swap_cycle);
  p_active_takes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_cycle |-> (cfg_active_o == cfg_q));
  p_record_only_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_moved |-> done_o);
  p_record_zero_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !seen_done_q |-> (done_o || result_o == '0));

endmodule

bind kudu_detune_est kudu_tb_detune_est_props u_props (.*);
