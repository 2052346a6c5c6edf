// Port view of the ASAP7 fakeram7_128x64 macro, so that tools reading the RTL
// with SYNTHESIS defined can elaborate kudu_ram_1p; the layout flow takes the
// macro from its library and LEF instead of this file.
`ifdef SYNTHESIS
(* blackbox *)
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
endmodule
`endif
