// cmn_time_regs: the time-base load register and the high-word latches of the 64-bit values of
// a register map. A low-word read latches the high word of its own cycle, so two reads return
// one consistent value; the high word of the load register loads both words at once.

module cmn_time_regs
  import cmn_reg_pkg::*;
#(
    // The first-violation time is the one 64-bit value whose offset is the block's.
    parameter  int unsigned FV_TIME_OFF = 'h34,
    localparam int unsigned OffW        = REG_FIXED_PAGE_W
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            s1_read_i,
    input  logic            s1_write_i,
    input  logic            low_page_i,
    input  logic [OffW-1:0] fixed_off_i,
    input  logic [    31:0] s1_wdata_i,
    input  logic [    31:0] time_hi_i,
    input  logic [    31:0] fv_time_hi_i,
    input  logic [    31:0] serr_time_hi_i,
    output logic [    31:0] ts_hi_o,
    output logic [    31:0] fv_hi_o,
    output logic [    31:0] serr_hi_o,
    output logic [    31:0] load_lo_o,
    output logic            time_load_o,
    output logic [    63:0] time_load_value_o
);

  logic        rd_ts_lo;
  logic        rd_fv_lo;
  logic        rd_serr_lo;
  logic        wr_load_lo;
  logic        wr_load_hi;
  logic [31:0] ts_hi_q;
  logic [31:0] fv_hi_q;
  logic [31:0] serr_hi_q;
  logic [31:0] load_lo_q;

  // Each register is decoded straight from the low-page bits.
  assign rd_ts_lo   = s1_read_i && low_page_i && (fixed_off_i == OffW'(REG_TIMESTAMP));
  assign rd_fv_lo   = s1_read_i && low_page_i && (fixed_off_i == OffW'(FV_TIME_OFF));
  assign rd_serr_lo = s1_read_i && low_page_i && (fixed_off_i == OffW'(REG_SERR_TIME));
  assign wr_load_lo = s1_write_i && low_page_i && (fixed_off_i == OffW'(REG_TIME_LOAD_LO));
  assign wr_load_hi = s1_write_i && low_page_i && (fixed_off_i == OffW'(REG_TIME_LOAD_HI));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_lo_q <= '0;
      ts_hi_q   <= '0;
      fv_hi_q   <= '0;
      serr_hi_q <= '0;
    end else begin
      if (wr_load_lo) begin
        load_lo_q <= s1_wdata_i;
      end
      if (rd_ts_lo) begin
        ts_hi_q <= time_hi_i;
      end
      if (rd_fv_lo) begin
        fv_hi_q <= fv_time_hi_i;
      end
      if (rd_serr_lo) begin
        serr_hi_q <= serr_time_hi_i;
      end
    end
  end

  assign ts_hi_o = ts_hi_q;
  assign fv_hi_o = fv_hi_q;
  assign serr_hi_o = serr_hi_q;
  assign load_lo_o = load_lo_q;

  // The high word's write loads both words at the end of its S1 cycle.
  assign time_load_o = wr_load_hi;
  assign time_load_value_o = {s1_wdata_i, load_lo_q};

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // Five distinct registers: one request is at most one of them.
  a_offsets_distinct :
  assert property ($onehot0({rd_ts_lo, rd_fv_lo, rd_serr_lo, wr_load_lo, wr_load_hi}));
  // A latch moves only at its low-word read; the load register only at its write.
  a_ts_hi_holds :
  assert property (!rd_ts_lo |=> ts_hi_o == $past(ts_hi_o));
  a_ts_hi_latches :
  assert property (rd_ts_lo |=> ts_hi_o == $past(time_hi_i));
  a_load_lo_holds :
  assert property (!wr_load_lo |=> load_lo_o == $past(load_lo_o));
  a_load_known :
  assert property (!$isunknown(time_load_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
