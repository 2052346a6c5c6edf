// Unit-test wrapper of kudu_interlock: the configuration struct as a plain
// vector for the C++ bench, and the formal proof's properties as concurrent SVA.
module kudu_interlock_tb (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic        [239:0] cfg_i,
    input  logic                boundary_i,
    input  logic                mon_valid_i,
    input  logic signed [ 17:0] mon_u_i_i,
    input  logic signed [ 17:0] mon_u_q_i,
    input  logic signed [ 17:0] mon_v_i_i,
    input  logic signed [ 17:0] mon_v_q_i,
    input  logic        [ 15:0] mon_index_i,
    input  logic        [  1:0] mon_phase_i,
    input  logic                mon_first_i,
    input  logic                clear_i,
    output logic                trip_o,
    output logic        [  2:0] trip_cause_o,
    output logic        [ 15:0] trip_index_o,
    output logic        [ 15:0] trip_count_o,
    output logic                gone_o,
    output logic        [239:0] cfg_active_o
);

  kudu_interlock_pkg::cfg_t   cfg;
  kudu_interlock_pkg::cfg_t   cfg_active;
  kudu_interlock_pkg::cause_e cause;

  assign cfg = kudu_interlock_pkg::cfg_t'(cfg_i);

  kudu_interlock #(
      .DATA_W(18)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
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
      .trip_cause_o(cause),
      .trip_index_o(trip_index_o),
      .trip_count_o(trip_count_o),
      .gone_o      (gone_o),
      .cfg_active_o(cfg_active)
  );

  assign trip_cause_o = cause;
  assign cfg_active_o = cfg_active;

  // High during the first cycle after reset, when the active set loads once.
  logic first_cycle_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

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

  // The formal proof's properties (flow/formal/kudu_formal_interlock.sv).
  // A trip stays latched, with its cause and index, until a clear while the
  // condition has gone; it falls only after such a clear.
  a_trip_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_o && !(clear_i && gone_o) |=> !past_valid_q || trip_o);
  a_trip_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trip_o && !(clear_i && gone_o) |=> !past_valid_q || ($stable(
      trip_cause_o
  ) && $stable(
      trip_index_o
  )));
  a_trip_falls_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $fell(
      trip_o
  ) |-> $past(
      clear_i && gone_o
  ));
  a_gone_only_tripped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gone_o |-> trip_o);
  a_cause_with_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trip_o == (trip_cause_o != 3'd0));
  // The active set changes only at a boundary or in the first cycle after reset.
  a_active_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !$stable(
      cfg_active_o
  ) |-> $past(
      boundary_i
  ) || $past(
      first_cycle_q
  ));

endmodule
