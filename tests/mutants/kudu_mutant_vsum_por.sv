// Equivalence harness for the vector sum's reset-value mutant: kudu_vsum with
// its reset held low in the first cycle, so that the proof starts from reset.
module kudu_mutant_vsum_por
  import kudu_vsum_pkg::*;
#(
    parameter int unsigned DATA_W = 18
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  vsum_cfg_t                               cfg_i,
    input  logic                                    boundary_i,
    input  logic                                    strobe_i,
    input  logic        [    NumCh-1:0][DATA_W-1:0] ch_data_i,
    input  logic                                    sat_clear_i,
    output logic signed [   DATA_W-1:0]             if_o,
    output logic                                    if_valid_o,
    output logic                                    mon_valid_o,
    output logic        [          1:0]             mon_phase_o,
    output logic signed [   DATA_W-1:0]             mon_sum_i_o,
    output logic signed [   DATA_W-1:0]             mon_sum_q_o,
    output logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_i_o,
    output logic        [    NumCh-1:0][DATA_W-1:0] mon_ch_q_o,
    output logic                                    mon_sat_o,
    output logic                                    sat_o,
    output logic        [SatCountW-1:0]             sat_count_o,
    output vsum_cfg_t                               active_o
);

  // Power-on reset of the proof only: the solver's first cycle is a reset cycle,
  // as it is on silicon, where rst_ni is low at power-up. The initial value is
  // the point of this harness (the solver starts from it), so its warning is
  // waived; it is never part of the design.
  /* verilator lint_off PROCASSINIT */
  logic por_done_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic vs_rst_n;

  always_ff @(posedge clk_i) begin
    por_done_q <= 1'b1;
  end

  assign vs_rst_n = rst_ni && por_done_q;

  kudu_vsum #(
      .DATA_W(DATA_W)
  ) u_vs (
      .clk_i      (clk_i),
      .rst_ni     (vs_rst_n),
      .cfg_i      (cfg_i),
      .boundary_i (boundary_i),
      .strobe_i   (strobe_i),
      .ch_data_i  (ch_data_i),
      .sat_clear_i(sat_clear_i),
      .if_o       (if_o),
      .if_valid_o (if_valid_o),
      .mon_valid_o(mon_valid_o),
      .mon_phase_o(mon_phase_o),
      .mon_sum_i_o(mon_sum_i_o),
      .mon_sum_q_o(mon_sum_q_o),
      .mon_ch_i_o (mon_ch_i_o),
      .mon_ch_q_o (mon_ch_q_o),
      .mon_sat_o  (mon_sat_o),
      .sat_o      (sat_o),
      .sat_count_o(sat_count_o),
      .active_o   (active_o)
  );

endmodule
