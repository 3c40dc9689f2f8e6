// cmn_hist_ram: single-port RAM wrapper of a history ring: one synchronous port with a
// one-cycle read latency, read data held until the next read. Up to 4,096 bits it is flops;
// larger sets map onto ASAP7 fakeram_256x128 or fakeram7_64x256 banks, and any other set
// stops elaboration.

module cmn_hist_ram #(
    parameter  int unsigned WIDTH = 128,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    // The assertions sample rst_ni in their disable iff; the read-valid flop is reset.
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseFlops = (WIDTH * DEPTH) <= FlopBitsMax;
  localparam bit UseRam128 = !UseFlops && (WIDTH <= 128) && (DEPTH % 256 == 0);
  localparam bit UseRam256 = !UseFlops && !UseRam128 && (WIDTH <= 256) && (DEPTH % 64 == 0);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_bad_depth
    $fatal(1, "cmn_hist_ram: DEPTH must be a power of two of at least 2");
  end
  if (WIDTH < 1) begin : gen_bad_width
    $fatal(1, "cmn_hist_ram: WIDTH must be at least 1");
  end
  if (!UseFlops && !UseRam128 && !UseRam256) begin : gen_bad_map
    $fatal(
        1,
        "cmn_hist_ram: WIDTH x DEPTH is above 4096 bits and maps onto no ASAP7 macro ",
        "(WIDTH <= 128 with DEPTH a multiple of 256, or WIDTH <= 256 with DEPTH a ",
        "multiple of 64)"
    );
  end

  // rd_valid_q marks the cycle after a read, the only cycle with defined macro read data.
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

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
`endif

  if (UseFlops) begin : gen_flops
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
  end else begin : gen_macro
    localparam int unsigned MacroWords = UseRam128 ? 256 : 64;
    localparam int unsigned MacroWidth = UseRam128 ? 128 : 256;
    localparam int unsigned MacroAddrW = UseRam128 ? 8 : 6;
    localparam int unsigned NumBanks = DEPTH / MacroWords;
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [  NumBanks-1:0]                 bank_ce;
    logic [  NumBanks-1:0][MacroWidth-1:0] bank_rdata;
    logic [     BankW-1:0]                 bank_idx;
    logic [     BankW-1:0]                 out_bank_q;
    logic [MacroWidth-1:0]                 macro_wdata;
    // The bits above WIDTH are written 0 and never read back.
    // verilator lint_off UNUSEDSIGNAL
    logic [MacroWidth-1:0]                 macro_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [     WIDTH-1:0]                 hold_q;

    if (NumBanks == 1) begin : gen_one_bank
      assign bank_idx = '0;
    end else begin : gen_bank_idx
      assign bank_idx = BankW'(addr_i[AddrW-1:MacroAddrW]);
    end

    // The macro has no write mask: the bits above WIDTH are written 0.
    if (WIDTH < MacroWidth) begin : gen_pad_wdata
      assign macro_wdata = {{(MacroWidth - WIDTH) {1'b0}}, wdata_i};
    end else begin : gen_full_wdata
      assign macro_wdata = wdata_i;
    end

    // Only the addressed bank is enabled.
    always_comb begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        bank_ce[bank] = en_i && (32'(bank_idx) == bank);
      end
    end

    for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
      if (UseRam128) begin : gen_256x128
        fakeram_256x128 u_macro (
            .rd_out (bank_rdata[bank]),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .we_in  (we_i),
            .wd_in  (macro_wdata),
            .clk    (clk_i),
            .ce_in  (bank_ce[bank])
        );
      end else begin : gen_64x256
        fakeram7_64x256 u_macro (
            .rd_out (bank_rdata[bank]),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .we_in  (we_i),
            .wd_in  (macro_wdata),
            .clk    (clk_i),
            .ce_in  (bank_ce[bank])
        );
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_access) begin
        out_bank_q <= bank_idx;
      end
    end

    assign macro_rdata = bank_rdata[out_bank_q];

    // The macro's read data is only specified in the cycle after a read, so the wrapper
    // keeps the last read word itself.
    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        hold_q <= macro_rdata[WIDTH-1:0];
      end
    end

    assign rdata_o = rd_valid_q ? macro_rdata[WIDTH-1:0] : hold_q;

`ifndef SYNTHESIS
    // verilator lint_off SYNCASYNCNET
    a_one_bank_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) $onehot0(bank_ce));
    a_bank_needs_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) (bank_ce != '0) == en_i);
    // verilator lint_on SYNCASYNCNET
`endif
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) !$isunknown({en_i, we_i}));
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) en_i |-> !$isunknown(
      addr_i
  ));
  // The output changes only in the cycle after a read, and holds until the next one.
  a_rdata_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen) !rd_valid_q |-> $stable(
      rdata_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
