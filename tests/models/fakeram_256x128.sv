// Simulation model of the ASAP7 fakeram_256x128 macro: 256 x 128, one port, no write mask.
// Same pins as the macro; read data is registered (valid the cycle after a read).
// A write does not update rd_out; rd_out holds when ce_in is low.
module fakeram_256x128 (
    output logic [127:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [127:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  logic [127:0] mem[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
