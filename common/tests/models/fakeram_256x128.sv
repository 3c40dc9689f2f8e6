// Simulation model of the ASAP7 fakeram_256x128 macro: 256 x 128, one port, no write mask. Same pins
// as the macro's LEF and Liberty (power pins aside). Read data is valid in the cycle after a
// read only: the Liberty times rd_out from every rising clk edge with no condition, so after a
// write or a cycle with ce_in low the model makes rd_out unknown.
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
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
