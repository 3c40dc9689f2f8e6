// sp_trace_ram: single-port RAM wrapper of the trace ring, one synchronous port, read data valid
// in the cycle after the read. At WIDTH = 128 and DEPTH a multiple of 256 it is built from ASAP7
// fakeram_256x128 banks with only the addressed bank enabled; other sizes get a behavioural array.
// A write leaves the read data unchanged, as the macro does.

module sp_trace_ram #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 1024
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 128;
  localparam int unsigned MacroAddrW = 8;
  localparam bit UseMacro = (WIDTH == MacroWidth) && (DEPTH >= MacroWords)
                            && (DEPTH % MacroWords == 0);

  if (DEPTH < 2) begin : gen_bad_depth
    $fatal(1, "sp_trace_ram: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : gen_bad_width
    $fatal(1, "sp_trace_ram: WIDTH must be at least 1");
  end

  if (UseMacro) begin : gen_macro
    localparam int unsigned NumBanks = DEPTH / MacroWords;

    logic [NumBanks-1:0]                 bank_en;
    logic [NumBanks-1:0][MacroWidth-1:0] bank_rdata;

    if (NumBanks == 1) begin : gen_one_bank
      assign bank_en = en_i;
      assign rdata_o = bank_rdata[0];
    end else begin : gen_banks
      localparam int unsigned BankW = $clog2(NumBanks);

      logic [BankW-1:0] bank_idx;
      logic [BankW-1:0] rd_bank_q;

      assign bank_idx = addr_i[AddrW-1:MacroAddrW];

      always_comb begin
        bank_en = '0;
        bank_en[bank_idx] = en_i;
      end

      // The bank index of the last read selects the read data until the next read, so the
      // output holds across writes like a single macro's.
      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_bank_q <= bank_idx;
        end
      end

      // A bank count that is not a power of two leaves unused index values; they read bank 0.
      assign rdata_o = (32'(rd_bank_q) < NumBanks) ? bank_rdata[rd_bank_q] : bank_rdata[0];
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      fakeram_256x128 u_macro (
          .rd_out (bank_rdata[bank]),
          .addr_in(addr_i[MacroAddrW-1:0]),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (bank_en[bank])
      );
    end

`ifndef SYNTHESIS
    // Only the addressed bank is clocked, so at most one is enabled in any cycle.
    a_one_bank_enabled :
    assert property (@(posedge clk_i) $onehot0(bank_en));
    a_bank_needs_enable :
    assert property (@(posedge clk_i) (bank_en != '0) == en_i);
`endif
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
