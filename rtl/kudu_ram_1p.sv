// One-port RAM, synchronous read, no reset: the ASAP7 fakeram7_128x64 macro
// under synthesis, a behavioural model of the same port in simulation.
module kudu_ram_1p #(
    parameter  int unsigned WIDTH = 36,
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = 128;

  logic [MacroWidth-1:0] macro_wdata;
  // The macro's word is wider than an entry; its upper read bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroWidth-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  if (WIDTH > MacroWidth || DEPTH != MacroDepth) begin : g_no_macro
    $fatal(1, "kudu_ram_1p: synthesis maps only WIDTH <= 64, DEPTH = 128 (fakeram7_128x64)");
  end

  assign macro_wdata = MacroWidth'(wdata_i);

  fakeram7_128x64 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (macro_wdata),
      .rd_out (macro_rdata)
  );

  assign rdata_o = macro_rdata[WIDTH-1:0];
`else
  // Contents are unreset like the macro's: the user's reset state says which
  // words hold data.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_params
    $fatal(1, "kudu_ram_1p: WIDTH must be at least 1 and DEPTH at least 2");
  end

`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  // With a depth that is not a power of two some addresses name no word.
  if ((1 << AddrW) != DEPTH) begin : g_addr_check
    a_addr_in_range :
    assert property (@(posedge clk_i) ce_i |-> addr_i < AddrW'(DEPTH));
  end
`endif

endmodule
