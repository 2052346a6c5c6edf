// Icarus bench for the synthesized kudu_llrf netlist: the cells start at X, reset is applied,
// and every control output must be known (and at its idle value) from then on.
`timescale 1ns / 1ps
module kudu_gl_reset_tb;

  // The netlist is built with kudu_llrf's default parameters.
  localparam int unsigned DataW = 18;
  localparam int unsigned SampleDiv = 500;
  localparam time ClkHalf = 1ns;  // 500 MHz; zero-delay cells, so only the order matters
  localparam int unsigned XCycles = 8;  // clock runs with rst_ni unknown, as at power-up
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 2 * SampleDiv + 20;  // two sample ticks after release
  localparam int unsigned WatchdogCycles = XCycles + ResetCycles + RunCycles + 100;

  logic                                                clk;
  logic                                                rst_n;
  kudu_pkg::cfg_t                                      cfg;
  logic                                                trig;
  logic                                                interlock;
  logic                                                adc_strobe;
  logic signed        [                     DataW-1:0] adc_data;
  logic                                                dac_update;
  logic signed        [                     DataW-1:0] dac_i;
  logic signed        [                     DataW-1:0] dac_q;
  logic signed        [                     DataW-1:0] ext_drive_i;
  logic signed        [                     DataW-1:0] ext_drive_q;
  logic signed        [                     DataW-1:0] emu_if;
  logic                                                emu_v_valid;
  logic signed        [                     DataW-1:0] emu_v_i;
  logic signed        [                     DataW-1:0] emu_v_q;
  logic               [$bits(kudu_pkg::axi_req_t)-1:0] axi_req_bits;
  logic               [$bits(kudu_pkg::axi_rsp_t)-1:0] axi_rsp_bits;
  logic                                                irq;
  logic                                                irq_ack;
  logic                                                busy;
  logic               [                           3:0] phase;
  logic               [ $bits(kudu_pkg::status_t)-1:0] status_bits;
  logic                                                mon_valid;
  logic signed        [                     DataW-1:0] mon_u_i;
  logic signed        [                     DataW-1:0] mon_u_q;
  logic signed        [                     DataW-1:0] mon_v_i;
  logic signed        [                     DataW-1:0] mon_v_q;
  logic               [                          15:0] mon_index;
  logic               [                           1:0] mon_phase;
  logic                                                mon_first;
  logic                                                mon_last;

  kudu_pkg::axi_req_t                                  axi_req;
  kudu_pkg::status_t                                   status;
  assign axi_req = axi_req_bits;
  assign status  = status_bits;

  kudu_llrf u_llrf (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .trig_i       (trig),
      .interlock_i  (interlock),
      .adc_strobe_o (adc_strobe),
      .adc_data_i   (adc_data),
      .dac_update_o (dac_update),
      .dac_i_o      (dac_i),
      .dac_q_o      (dac_q),
      .ext_drive_i_i(ext_drive_i),
      .ext_drive_q_i(ext_drive_q),
      .emu_if_o     (emu_if),
      .emu_v_valid_o(emu_v_valid),
      .emu_v_i_o    (emu_v_i),
      .emu_v_q_o    (emu_v_q),
      .axi_req_o    (axi_req_bits),
      .axi_rsp_i    (axi_rsp_bits),
      .irq_o        (irq),
      .irq_ack_i    (irq_ack),
      .busy_o       (busy),
      .phase_o      (phase),
      .status_o     (status_bits),
      .mon_valid_o  (mon_valid),
      .mon_u_i_o    (mon_u_i),
      .mon_u_q_o    (mon_u_q),
      .mon_v_i_o    (mon_v_i),
      .mon_v_q_o    (mon_v_q),
      .mon_index_o  (mon_index),
      .mon_phase_o  (mon_phase),
      .mon_first_o  (mon_first),
      .mon_last_o   (mon_last)
  );

  // Control outputs, in one vector so that a single X test covers them all. X is tested with
  // the reduction XOR: Icarus's $isunknown misreports some concatenations as unknown.
  logic [7+4+$bits(kudu_pkg::status_t)+5+16-1:0] control;
  assign control = {
    mon_valid,
    mon_first,
    mon_last,
    mon_phase,
    mon_index,
    irq,
    busy,
    dac_update,
    adc_strobe,
    emu_v_valid,
    axi_req.aw_valid,
    axi_req.w_valid,
    axi_req.ar_valid,
    axi_req.b_ready,
    axi_req.r_ready,
    phase,
    status_bits
  };

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned strobes = 0;
  int unsigned first_strobe = 0;
  int unsigned strobe_period = 0;
  int unsigned dac_checks = 0;
  int unsigned emu_x_cycles = 0;
  int unsigned dac_x_cycles = 0;
  int unsigned axi_payload_x_cycles = 0;

  always #(ClkHalf) clk = ~clk;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Idle values after reset, from the specification: no pulse, no interrupt, no request
  // (AXI valids low out of reset), RREADY and BREADY always high, drive exactly zero.
  task automatic check_idle();
    check(^control !== 1'bx, $sformatf("control output unknown: %b", control));
    check(busy === 1'b0, "busy_o not low after reset");
    check(phase === kudu_pkg::PhIdle, $sformatf("phase_o %0d, not idle", phase));
    check(irq === 1'b0, "irq_o not low after reset");
    check(mon_valid === 1'b0, "mon_valid_o not low after reset");
    check(axi_req.aw_valid === 1'b0 && axi_req.w_valid === 1'b0 && axi_req.ar_valid === 1'b0,
          "an AXI valid is not low after reset");
    check(axi_req.b_ready === 1'b1 && axi_req.r_ready === 1'b1, "BREADY or RREADY not high");
    check(status.rec.pulse_count === 32'd0, "status pulse_count not zero after reset");
  endtask

  initial begin
    // Everything but the clock starts unknown: the cells' own state is never forced.
    clk = 1'b0;
    rst_n = 1'bx;
    cfg = 'x;
    trig = 1'bx;
    interlock = 1'bx;
    adc_data = 'x;
    ext_drive_i = 'x;
    ext_drive_q = 'x;
    axi_rsp_bits = 'x;
    irq_ack = 1'bx;
    repeat (XCycles) @(negedge clk);
    // Proof that the bench starts from X: with rst_ni unknown nothing can be known yet.
    check(^control === 1'bx, "control outputs known before any reset: X not seen");

    // Reset asserted; inputs go to quiet values as a driving system would hold them.
    rst_n = 1'b0;
    cfg = '0;
    trig = 1'b0;
    interlock = 1'b0;
    adc_data = '0;
    ext_drive_i = '0;
    ext_drive_q = '0;
    axi_rsp_bits = '0;
    irq_ack = 1'b0;
    #(ClkHalf / 2);
    // The reset is asynchronous: control outputs are known before any clock edge.
    check(^control !== 1'bx, $sformatf("control unknown right after rst_ni fell: %b", control));
    repeat (ResetCycles) begin
      @(negedge clk);
      check_idle();
    end

    rst_n = 1'b1;
    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_idle();
      if (adc_strobe === 1'b1) begin
        if (strobes == 1) strobe_period = cycle - first_strobe;
        if (strobes == 0) first_strobe = cycle;
        strobes++;
      end
      // Between pulses the DAC pins carry exactly zero once the first update has shown.
      if (dac_update === 1'b1 || dac_checks > 0) begin
        check(dac_i === '0 && dac_q === '0, $sformatf(
              "drive not zero between pulses: %h %h", dac_i, dac_q));
        dac_checks++;
      end
      if (^{emu_if, emu_v_i, emu_v_q} === 1'bx) emu_x_cycles++;
      if (^{dac_i, dac_q} === 1'bx) dac_x_cycles++;
      if (^{axi_req.aw, axi_req.ar, axi_req.w} === 1'bx) axi_payload_x_cycles++;
    end

    check(strobes >= 2, $sformatf("adc_strobe_o seen %0d times in %0d cycles", strobes, RunCycles));
    check(strobe_period == SampleDiv, $sformatf(
          "sample period %0d cycles, SAMPLE_DIV is %0d", strobe_period, SampleDiv));
    check(dac_checks > 0, "dac_update_o never rose, the drive was never checked");

    $display("MEASURED gl_reset_sample_period=%0d (SAMPLE_DIV %0d) strobes=%0d dac_zero_checks=%0d",
             strobe_period, SampleDiv, strobes, dac_checks);
    // Data outputs are qualified by a valid or strobe, so X there is reported, not failed.
    $display("MEASURED gl_reset_x_cycles emu=%0d dac=%0d axi_payload=%0d of %0d (informational)",
             emu_x_cycles, dac_x_cycles, axi_payload_x_cycles, RunCycles);
    $display("RESULT pnr_gl_reset %s: checks=%0d errors=%0d control_bits=%0d",
             (errors == 0 && checks > 0) ? "PASS" : "FAIL", checks, errors, $bits(control));
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog: bench did not finish in %0d cycles", WatchdogCycles);
    $display("RESULT pnr_gl_reset FAIL: watchdog");
    $finish;
  end

endmodule
