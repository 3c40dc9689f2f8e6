// sp_trace_ram: single-port RAM wrapper of the trace ring, one synchronous port with a one-cycle
// read latency; read data holds until the next read. Up to 4096 bits it is an array of flops;
// above, at WIDTH = 128, one ASAP7 fakeram_256x128 (DEPTH below 256) or DEPTH / 256 banks of it
// with only the addressed bank enabled. Any other size stops elaboration.

module sp_trace_ram #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 1024
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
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
  // The layout flow refuses an array of flops above this many bits.
  localparam longint unsigned ArrayMaxBits = 4096;
  localparam bit UseArray = (longint'(WIDTH) * longint'(DEPTH)) <= ArrayMaxBits;
  // One macro with the upper address bits tied to 0, or whole banks of it.
  localparam bit UseOneMacro = !UseArray && (WIDTH == MacroWidth) && (DEPTH < MacroWords);
  localparam bit UseBanks = !UseArray && (WIDTH == MacroWidth) && (DEPTH >= MacroWords)
                            && (DEPTH % MacroWords == 0);
  localparam bit UseMacro = UseOneMacro || UseBanks;

  if (DEPTH < 2) begin : gen_bad_depth
    $fatal(1, "sp_trace_ram: DEPTH must be at least 2");
  end
  if (WIDTH < 1) begin : gen_bad_width
    $fatal(1, "sp_trace_ram: WIDTH must be at least 1");
  end
  if (!UseArray && !UseMacro) begin : gen_no_mapping
    $fatal(
        1,
        "sp_trace_ram: no mapping for this WIDTH and DEPTH: above 4096 bits the ring needs ",
        "WIDTH = 128 (fakeram_256x128) and DEPTH below 256 or a multiple of 256"
    );
  end

  // The caller drives the port from flops (the RAM's inputs are flops), so the macro samples
  // them at the next edge: one-cycle read latency. rd_valid_q marks the cycle after a read,
  // the only cycle in which the macro's read data is defined.
  logic rd_access;
  logic rd_valid_q;

  assign rd_access = en_i && !we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_access;
    end
  end

  if (UseMacro) begin : gen_macro
    localparam int unsigned NumBanks = UseOneMacro ? 1 : DEPTH / MacroWords;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [  NumBanks-1:0]                 bank_ce;
    logic [  NumBanks-1:0][MacroWidth-1:0] bank_rdata;
    logic [     BankW-1:0]                 bank_idx;
    logic [     BankW-1:0]                 out_bank_q;
    logic [MacroWidth-1:0]                 macro_rdata;
    logic [MacroWidth-1:0]                 hold_q;

    logic [MacroAddrW-1:0]                 macro_addr;

    if (NumBanks == 1) begin : gen_one_bank
      assign bank_idx = '0;
    end else begin : gen_bank_idx
      assign bank_idx = BankW'(addr_i[AddrW-1:MacroAddrW]);
    end
    // Below 256 words the macro's upper address bits are tied to 0: words DEPTH..255 stay unused.
    assign macro_addr = MacroAddrW'(addr_i);

    // Only the addressed bank is clocked: a two-level decode of the caller's address flops.
    always_comb begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        bank_ce[bank] = en_i && (32'(bank_idx) == bank);
      end
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      fakeram_256x128 u_macro (
          .rd_out (bank_rdata[bank]),
          .addr_in(macro_addr),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (bank_ce[bank])
      );
    end

    // The bank of a read selects the macro data in the cycle after it.
    always_ff @(posedge clk_i) begin
      if (rd_access) begin
        out_bank_q <= bank_idx;
      end
    end

    assign macro_rdata = bank_rdata[out_bank_q];

    // The macro's read data is only specified in the cycle after a read (its Liberty has an
    // unconditional clock-to-output arc), so the wrapper keeps the last read word itself.
    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = rd_valid_q ? macro_rdata : hold_q;

`ifndef SYNTHESIS
    // verilator lint_off SYNCASYNCNET
    // disable iff samples rst_ni at the clock; that is no synchronous reset logic.
    // At most one bank is enabled in any cycle, one exactly when the port performs an access,
    // and it is the addressed one.
    a_one_bank_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_ce));
    a_bank_needs_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_ce != '0) == en_i);
    a_bank_matches_addr :
    assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> bank_ce[bank_idx]);
    // Every access lands in the words the ring owns: with one macro below 256 words, the tied
    // upper address bits keep it below DEPTH.
    a_macro_addr_in_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        en_i |-> (32'(bank_idx) * MacroWords + 32'(macro_addr)) < DEPTH);
    // verilator lint_on SYNCASYNCNET
`endif
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // The read register holds until the next read.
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

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples rst_ni at the clock; that is no synchronous reset logic.
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({en_i, we_i}));
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> !$isunknown(addr_i));
  // The output changes only in the cycle after a read, and holds until the next one.
  a_rdata_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_q |-> $stable(rdata_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
