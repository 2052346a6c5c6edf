// Klystron gain and phase predistortion between the DAC pins and the vector
// modulator: u' = P(|u|^2) * u from a double-buffered, linearly interpolated
// table; bypass is exact identity; fixed latency of 12 cycles.
module kudu_predistort
  import kudu_predistort_pkg::*;
#(
    parameter  int unsigned DATA_W = 18,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IdxW   = $clog2(DEPTH)
) (
    input  logic                       clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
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

  // The apply unit takes the sample's drive in cycle 8 (the first cycle of
  // P * u); the input register is cycle 1.
  localparam int unsigned ApplyCycle = 8;
  localparam int unsigned DriveDelay = ApplyCycle - 1;

  logic                       in_valid_q;
  logic signed [  DATA_W-1:0] in_re_q;
  logic signed [  DATA_W-1:0] in_im_q;
  logic                       zero_drive;
  logic signed [  DATA_W-1:0] u_re_pipe_q   [DriveDelay];
  logic signed [  DATA_W-1:0] u_im_pipe_q   [DriveDelay];

  logic                       mag_valid;
  logic        [2*DATA_W-1:0] sq_sum;

  logic                       active_bank;
  logic                       table_valid;
  cfg_t                       active_cfg;
  logic                       read_bypass;

  logic                       tab_valid;
  logic signed [  DATA_W-1:0] base_re;
  logic signed [  DATA_W-1:0] base_im;
  logic signed [    DATA_W:0] delta_re;
  logic signed [    DATA_W:0] delta_im;
  logic        [   FracW-1:0] frac;
  logic                       tab_bypass;

  logic                       interp_valid;
  logic signed [  DATA_W-1:0] p_re;
  logic signed [  DATA_W-1:0] p_im;
  logic                       interp_bypass;

  // The pins are registered every cycle, strobe or not: kudu_llrf zeroes them
  // at once on an abort, and the zero must reach the modulator just as fast.
  // Reset to zero, so the output starts from the zero drive it shows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_re_q    <= '0;
      in_im_q    <= '0;
    end else begin
      in_valid_q <= in_valid_i;
      in_re_q    <= in_i_i;
      in_im_q    <= in_q_i;
    end
  end

  assign zero_drive = (in_re_q == '0) && (in_im_q == '0);

  always_ff @(posedge clk_i) begin
    u_re_pipe_q[0] <= in_re_q;
    u_im_pipe_q[0] <= in_im_q;
    for (int stage = 1; stage < DriveDelay; stage++) begin
      u_re_pipe_q[stage] <= u_re_pipe_q[stage-1];
      u_im_pipe_q[stage] <= u_im_pipe_q[stage-1];
    end
  end

  kudu_predistort_mag #(
      .DATA_W(DATA_W)
  ) u_mag (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (in_valid_q),
      .re_i    (in_re_q),
      .im_i    (in_im_q),
      .valid_o (mag_valid),
      .sq_sum_o(sq_sum)
  );

  kudu_predistort_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .boundary_i    (boundary_i),
      .commit_i      (tab_commit_i),
      .cfg_i         (cfg_i),
      .active_bank_o (active_bank),
      .swap_pending_o(swap_pending_o),
      .table_valid_o (table_valid),
      .active_cfg_o  (active_cfg)
  );

  // Until a table has been swapped in, the RAMs hold nothing: pass through.
  assign read_bypass = active_cfg.bypass || !table_valid;

  kudu_predistort_table #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_valid_i   (mag_valid),
      .sq_sum_i     (sq_sum),
      .active_bank_i(active_bank),
      .bypass_i     (read_bypass),
      .wr_valid_i   (tab_wr_valid_i),
      .wr_addr_i    (tab_wr_addr_i),
      .wr_data_i    (tab_wr_data_i),
      .valid_o      (tab_valid),
      .base_re_o    (base_re),
      .base_im_o    (base_im),
      .delta_re_o   (delta_re),
      .delta_im_o   (delta_im),
      .frac_o       (frac),
      .bypass_o     (tab_bypass)
  );

  kudu_predistort_interp #(
      .DATA_W(DATA_W)
  ) u_interp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (tab_valid),
      .base_re_i (base_re),
      .base_im_i (base_im),
      .delta_re_i(delta_re),
      .delta_im_i(delta_im),
      .frac_i    (frac),
      .bypass_i  (tab_bypass),
      .valid_o   (interp_valid),
      .p_re_o    (p_re),
      .p_im_o    (p_im),
      .bypass_o  (interp_bypass)
  );

  kudu_predistort_apply #(
      .DATA_W(DATA_W)
  ) u_apply (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (interp_valid),
      .p_re_i      (p_re),
      .p_im_i      (p_im),
      .bypass_i    (interp_bypass),
      .u_re_i      (u_re_pipe_q[DriveDelay-1]),
      .u_im_i      (u_im_pipe_q[DriveDelay-1]),
      .zero_i      (zero_drive),
      .boundary_i  (boundary_i),
      .out_valid_o (out_valid_o),
      .out_i_o     (out_i_o),
      .out_q_o     (out_q_o),
      .sat_o       (sat_o),
      .sat_sticky_o(sat_sticky_o),
      .sat_count_o (sat_count_o)
  );

  assign active_bank_o = active_bank;
  assign table_valid_o = table_valid;

  if (DATA_W < 16 || DATA_W > 18) begin : g_bad_data_w
    $fatal(1, "kudu_predistort: DATA_W must be 16 to 18");
  end
  if (DEPTH < 16 || DEPTH > 1024 || (1 << IdxW) != DEPTH) begin : g_bad_depth
    $fatal(1, "kudu_predistort: DEPTH must be a power of two, 16 to 1024");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to Latency: no check below compares
  // with, or waits across, a cycle before a reset, however short.
  localparam int unsigned AgeW = $clog2(Latency + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(Latency);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_i_i, in_q_i}
  ));
  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, boundary_i, tab_wr_valid_i, tab_commit_i}
  ));
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ##Latency (out_valid_o || (reset_age_q != AgeFull)));
  // Every output strobe has its input strobe Latency cycles before, and only one.
  logic [Latency-1:0] strobe_history_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_history_q <= '0;
    end else begin
      strobe_history_q <= {strobe_history_q[Latency-2:0], in_valid_i};
    end
  end
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == strobe_history_q[Latency-1]);
  a_read_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ##ReadCycle (mag_valid || (reset_age_q < AgeW'(ReadCycle))));
  // Drive off at the pins is drive off at the modulator two cycles later.
  a_zero_follows_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_i_i == '0 && in_q_i == '0 |-> ##2
      ((out_i_o == '0 && out_q_o == '0) || (reset_age_q < AgeW'(2))));
  a_bank_changes_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reset_age_q != '0) && active_bank_o != $past(
      active_bank_o
  ) |-> $past(
      boundary_i
  ));
`endif

endmodule
