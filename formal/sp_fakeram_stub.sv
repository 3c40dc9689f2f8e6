// Proof stand-in for the ASAP7 fakeram_256x128 macro: the same pins, read data tied to zero.
// No proved property depends on the ring's contents, only on the accesses at its port.
module fakeram_256x128 (
    output logic [127:0] rd_out,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [127:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
    // verilator lint_on UNUSEDSIGNAL
);

  assign rd_out = '0;

endmodule
