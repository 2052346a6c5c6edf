// Formal harness for kudu_interlock: every input free (monitor samples, clear,
// boundary, configuration), so the properties hold for any partner.
module kudu_formal_interlock (
    input logic                            clk_i,
    input logic                            rst_ni,
    input kudu_interlock_pkg::cfg_t        cfg_i,
    input logic                            boundary_i,
    input logic                            mon_valid_i,
    input logic signed              [17:0] mon_u_i_i,
    input logic signed              [17:0] mon_u_q_i,
    input logic signed              [17:0] mon_v_i_i,
    input logic signed              [17:0] mon_v_q_i,
    input logic                     [15:0] mon_index_i,
    input logic                     [ 1:0] mon_phase_i,
    input logic                            mon_first_i,
    input logic                            clear_i
);

  kudu_interlock_pkg::cfg_t          cfg_active;
  kudu_interlock_pkg::cause_e        cause;
  logic                              trip;
  logic                       [15:0] trip_index;
  logic                              gone;

  kudu_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  kudu_interlock #(
      .DATA_W(18)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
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
      .trip_o      (trip),
      .trip_cause_o(cause),
      .trip_index_o(trip_index),
      .trip_count_o(),
      .gone_o      (gone),
      .cfg_active_o(cfg_active)
  );

  // Registered shadows stand in for $past, one expression per assertion as the
  // formal flow takes them; tb/unit/interlock/kudu_interlock_tb.sv holds the
  // same properties as concurrent SVA for Verilator.
  logic                              past_valid_q;  // a cycle out of reset has passed
  logic                              first_cycle_q;  // the first cycle after reset
  logic                              first_cycle_d1_q;
  logic                              trip_d1_q;
  logic                              release_d1_q;  // a clear while gone in the last cycle
  logic                              boundary_d1_q;
  kudu_interlock_pkg::cause_e        cause_d1_q;
  logic                       [15:0] trip_index_d1_q;
  kudu_interlock_pkg::cfg_t          cfg_active_d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q     <= 1'b0;
      first_cycle_q    <= 1'b1;
      first_cycle_d1_q <= 1'b0;
      trip_d1_q        <= 1'b0;
      release_d1_q     <= 1'b0;
      boundary_d1_q    <= 1'b0;
      cause_d1_q       <= kudu_interlock_pkg::CauseNone;
      trip_index_d1_q  <= '0;
      cfg_active_d1_q  <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      first_cycle_q    <= 1'b0;
      first_cycle_d1_q <= first_cycle_q;
      trip_d1_q        <= trip;
      release_d1_q     <= clear_i && gone;
      boundary_d1_q    <= boundary_i;
      cause_d1_q       <= cause;
      trip_index_d1_q  <= trip_index;
      cfg_active_d1_q  <= cfg_active;
    end
  end

  // A trip stays latched until a clear while its condition has gone.
  f_trip_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_valid_q && trip_d1_q && !release_d1_q) || trip);
  // ... with the cause and index it latched.
  f_trip_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_valid_q && trip_d1_q && !release_d1_q) ||
      (cause == cause_d1_q && trip_index == trip_index_d1_q));
  // It falls only after such a clear.
  f_trip_falls_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_valid_q && trip_d1_q && !trip) || release_d1_q);
  // Gone is reported only while tripped; a trip always has a cause.
  f_gone_only_tripped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !gone || trip);
  f_cause_with_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip == (cause != kudu_interlock_pkg::CauseNone));
  // The active set changes only after a boundary or the first cycle after reset.
  f_active_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(past_valid_q && cfg_active != cfg_active_d1_q) || boundary_d1_q || first_cycle_d1_q);

endmodule
