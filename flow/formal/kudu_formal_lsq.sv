// Formal harness for kudu_lsq: every input free. The result record changes
// only in a cycle with done_o high, and the active set changes only in the
// cycle after a boundary strobe, taking the shadow set of that cycle whole.
module kudu_formal_lsq #(
    parameter int unsigned POLY_ORDER = 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input kudu_lsq_pkg::lsq_cfg_t                           cfg_i,
    input logic                                             boundary_i,
    input logic                                             busy_i,
    input logic                                             mon_valid_i,
    input logic signed            [kudu_lsq_pkg::DataW-1:0] mon_u_i_i,
    input logic signed            [kudu_lsq_pkg::DataW-1:0] mon_u_q_i,
    input logic signed            [kudu_lsq_pkg::DataW-1:0] mon_v_i_i,
    input logic signed            [kudu_lsq_pkg::DataW-1:0] mon_v_q_i,
    input logic                   [                   15:0] mon_index_i,
    input logic                   [                    1:0] mon_phase_i,
    input logic                                             mon_first_i,
    input logic                                             mon_last_i
);

  logic                      done;
  kudu_lsq_pkg::lsq_record_t record;
  kudu_lsq_pkg::lsq_cfg_t    active;
  // Last cycle's view, reset with the block, so each property is one expression.
  kudu_lsq_pkg::lsq_record_t record_q;
  kudu_lsq_pkg::lsq_cfg_t    active_q;
  kudu_lsq_pkg::lsq_cfg_t    cfg_q;
  logic                      boundary_q;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_lsq #(
      .POLY_ORDER(POLY_ORDER)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .boundary_i (boundary_i),
      .busy_i     (busy_i),
      .mon_valid_i(mon_valid_i),
      .mon_u_i_i  (mon_u_i_i),
      .mon_u_q_i  (mon_u_q_i),
      .mon_v_i_i  (mon_v_i_i),
      .mon_v_q_i  (mon_v_q_i),
      .mon_index_i(mon_index_i),
      .mon_phase_i(mon_phase_i),
      .mon_first_i(mon_first_i),
      .mon_last_i (mon_last_i),
      .done_o     (done),
      .record_o   (record),
      .active_o   (active)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q   <= '0;
      active_q   <= '0;
      cfg_q      <= '0;
      boundary_q <= 1'b0;
    end else begin
      record_q   <= record;
      active_q   <= active;
      cfg_q      <= cfg_i;
      boundary_q <= boundary_i;
    end
  end

  // The record moves only with done_o.
  f_record_only_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record == record_q || done);
  // The active set moves only in the cycle after a boundary strobe.
  f_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active == active_q || boundary_q);
  // After a boundary it holds the shadow set of the boundary cycle, whole.
  f_active_takes_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !boundary_q || active == cfg_q);

`ifndef FORMAL
  // The same properties as concurrent SVA, for a Verilator run of this wrapper.
  // They look one cycle back only from the second edge after a reset, so a
  // value from before a reset, however short, is never compared.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_record_only_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      record
  ) |-> done);
  a_active_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      active
  ) |-> $past(
      boundary_i
  ));
`endif

endmodule
