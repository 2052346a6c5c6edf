// kudu_lsq: least-squares accumulator on kudu_llrf's monitor port. Forms the
// normal equations Z'Z and Z'V of Eqs. (4)-(8) of *Superconducting cavity
// driving with FPGA controller*, section 3, exactly, over a selected range.
module kudu_lsq
  import kudu_lsq_pkg::*;
#(
    parameter int unsigned POLY_ORDER = 2
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  lsq_cfg_t                 cfg_i,
    input  logic                     boundary_i,
    input  logic                     busy_i,
    input  logic                     mon_valid_i,
    input  logic signed [ DataW-1:0] mon_u_i_i,
    input  logic signed [ DataW-1:0] mon_u_q_i,
    input  logic signed [ DataW-1:0] mon_v_i_i,
    input  logic signed [ DataW-1:0] mon_v_q_i,
    input  logic        [IndexW-1:0] mon_index_i,
    input  logic        [       1:0] mon_phase_i,
    input  logic                     mon_first_i,
    input  logic                     mon_last_i,
    output logic                     done_o,
    output lsq_record_t              record_o,
    output lsq_cfg_t                 active_o
);

  logic row_start;
  logic row_first;
  logic [IndexW-1:0] row_n;
  logic [3:0] row_shift;
  logic signed [DataW-1:0] row_vr;
  logic signed [DataW-1:0] row_vi;
  logic signed [DataW-1:0] row_vpr;
  logic signed [DataW-1:0] row_vpi;
  logic signed [DataW-1:0] row_ur;
  logic signed [DataW-1:0] row_ui;
  logic fire;
  lsq_meta_t fire_meta;
  logic clear;
  logic add_valid;
  logic [AccIdW-1:0] add_dest;
  logic [AccW-1:0] add_value;
  logic add_cin;
  logic mac_running;

  kudu_lsq_ctrl u_ctrl (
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
      .row_start_o(row_start),
      .row_first_o(row_first),
      .row_n_o    (row_n),
      .row_shift_o(row_shift),
      .row_vr_o   (row_vr),
      .row_vi_o   (row_vi),
      .row_vpr_o  (row_vpr),
      .row_vpi_o  (row_vpi),
      .row_ur_o   (row_ur),
      .row_ui_o   (row_ui),
      .fire_o     (fire),
      .fire_meta_o(fire_meta),
      .active_o   (active_o)
  );

  kudu_lsq_mac #(
      .POLY_ORDER(POLY_ORDER)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_start_i(row_start),
      .row_first_i(row_first),
      .row_n_i    (row_n),
      .row_shift_i(row_shift),
      .row_vr_i   (row_vr),
      .row_vi_i   (row_vi),
      .row_vpr_i  (row_vpr),
      .row_vpi_i  (row_vpi),
      .row_ur_i   (row_ur),
      .row_ui_i   (row_ui),
      .clear_o    (clear),
      .add_valid_o(add_valid),
      .add_dest_o (add_dest),
      .add_value_o(add_value),
      .add_cin_o  (add_cin),
      .running_o  (mac_running)
  );

  kudu_lsq_acc #(
      .POLY_ORDER(POLY_ORDER)
  ) u_acc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .add_valid_i(add_valid),
      .add_dest_i (add_dest),
      .add_value_i(add_value),
      .add_cin_i  (add_cin),
      .fire_i     (fire),
      .fire_meta_i(fire_meta),
      .done_o     (done_o),
      .record_o   (record_o)
  );

`ifndef SYNTHESIS
  // Checks that look one cycle back start one cycle after reset, so a value
  // from before reset is never compared.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  // A close is answered only after the datapath has finished its last row.
  a_fire_after_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !mac_running);
  // The record holds between done strobes.
  a_record_only_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (past_valid_q && record_o != $past(
      record_o
  )) |-> done_o);
`else
  logic unused_running;
  assign unused_running = mac_running;
`endif

  if (POLY_ORDER < 1 || POLY_ORDER > MaxOrder) begin : g_bad_order
    $fatal(1, "kudu_lsq: POLY_ORDER must be 1 to 3");
  end

endmodule
