// Flop storage wrapper: one write port, one combinational read port, no reset.
// Below 4,096 bits the flow keeps arrays in flops; larger ones need macros.
module kudu_storage #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned MaxFlopBits = 4096;

  // Contents are unreset: the user's own reset pointers say which words are valid.
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  assign rdata_o = mem_q[raddr_i];

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_params
    $fatal(1, "kudu_storage: WIDTH and DEPTH must be at least 1");
  end
  if (WIDTH * DEPTH > MaxFlopBits) begin : g_too_big
    $fatal(1, "kudu_storage: more than 4096 bits needs a RAM macro, not flops");
  end

  // With a depth that is not a power of two some addresses name no word. The
  // storage has no reset, so a check here would see the user's pointers before
  // their reset (random at power-up, or at an edge where the reset is asserted):
  // each user checks its pointers under its own reset instead.

endmodule
