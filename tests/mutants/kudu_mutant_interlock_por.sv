// Equivalence harness for the interlock's reset-value mutant: kudu_interlock with
// its reset held low in the first cycle, so that the proof starts from reset.
module kudu_mutant_interlock_por
  import kudu_interlock_pkg::*;
#(
    parameter int unsigned DATA_W = 18
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  logic                         boundary_i,
    input  logic                         mon_valid_i,
    input  logic signed [    DATA_W-1:0] mon_u_i_i,
    input  logic signed [    DATA_W-1:0] mon_u_q_i,
    input  logic signed [    DATA_W-1:0] mon_v_i_i,
    input  logic signed [    DATA_W-1:0] mon_v_q_i,
    input  logic        [    IndexW-1:0] mon_index_i,
    input  logic        [           1:0] mon_phase_i,
    input  logic                         mon_first_i,
    input  logic                         clear_i,
    output logic                         trip_o,
    output cause_e                       trip_cause_o,
    output logic        [    IndexW-1:0] trip_index_o,
    output logic        [TripCountW-1:0] trip_count_o,
    output logic                         gone_o,
    output cfg_t                         cfg_active_o
);

  // Power-on reset of the proof only: the solver's first cycle is a reset cycle,
  // as it is on silicon, where rst_ni is low at power-up. The initial value is
  // the point of this harness (the solver starts from it), so its warning is
  // waived; it is never part of the design.
  /* verilator lint_off PROCASSINIT */
  logic por_done_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic il_rst_n;

  always_ff @(posedge clk_i) begin
    por_done_q <= 1'b1;
  end

  assign il_rst_n = rst_ni && por_done_q;

  kudu_interlock #(
      .DATA_W(DATA_W)
  ) u_il (
      .clk_i       (clk_i),
      .rst_ni      (il_rst_n),
      .cfg_i       (cfg_i),
      .boundary_i  (boundary_i),
      .mon_valid_i (mon_valid_i),
      .mon_u_i_i   (mon_u_i_i),
      .mon_u_q_i   (mon_u_q_i),
      .mon_v_i_i   (mon_v_i_i),
      .mon_v_q_i   (mon_v_q_i),
      .mon_index_i (mon_index_i),
      .mon_phase_i (mon_phase_i),
      .mon_first_i (mon_first_i),
      .clear_i     (clear_i),
      .trip_o      (trip_o),
      .trip_cause_o(trip_cause_o),
      .trip_index_o(trip_index_o),
      .trip_count_o(trip_count_o),
      .gone_o      (gone_o),
      .cfg_active_o(cfg_active_o)
  );

endmodule
