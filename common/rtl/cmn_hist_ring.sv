// cmn_hist_ring: history ring of an instrument. Keeps the last DEPTH entries of the cycles the
// block marks, one entry per marked cycle with no loss; freezes a programmable number of
// entries after a trigger, is readable while frozen, and is re-armed by command.

module cmn_hist_ring
  import cmn_pkg::*;
#(
    parameter  int unsigned WIDTH = 128,
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned CNT_W = 16,
    localparam int unsigned PosW  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                  wr_i,
    input  logic      [WIDTH-1:0] entry_i,
    input  logic                  trig_i,
    input  logic      [CNT_W-1:0] freeze_count_i,
    input  logic                  rearm_i,
    input  logic                  rd_req_i,
    input  logic      [ PosW-1:0] rd_index_i,
    output logic      [WIDTH-1:0] rd_data_o,
    output cmn_hist_e             state_o,
    output logic      [   PosW:0] valid_o,
    output logic      [ PosW-1:0] wptr_o,
    output logic                  trig_placed_o,
    output logic      [   PosW:0] trig_index_o,
    output logic                  frozen_o
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : gen_bad_depth
    $fatal(1, "cmn_hist_ring: DEPTH must be a power of two of at least 2");
  end
  if (CNT_W < PosW) begin : gen_bad_cnt_w
    $fatal(1, "cmn_hist_ring: CNT_W must hold DEPTH - 1");
  end

  localparam logic [PosW:0] ValidMax = (PosW + 1)'(DEPTH);

  cmn_hist_e             state_q;
  cmn_hist_e             state_d;
  logic      [ PosW-1:0] wptr_q;
  logic      [   PosW:0] valid_q;
  logic      [CNT_W-1:0] remain_q;
  logic      [CNT_W-1:0] remain_d;
  logic                  trig_placed_q;
  logic      [ PosW-1:0] trig_pos_q;
  logic                  trig_none_q;  // no entry written in or after the trigger cycle yet
  logic      [ PosW-1:0] oldest;
  logic                  write;
  logic                  trig_act;
  logic                  last_post;

  // A re-arm wins over everything in its cycle; a frozen ring takes no entry.
  assign write     = wr_i && (state_q != CMN_HIST_FROZEN) && !rearm_i;
  assign trig_act  = trig_i && (state_q == CMN_HIST_RECORDING) && !rearm_i;
  assign last_post = (state_q == CMN_HIST_POST) && write && (remain_q == CNT_W'(1));
  assign oldest    = wptr_q - PosW'(valid_q);

  always_comb begin
    state_d  = state_q;
    remain_d = remain_q;
    if (rearm_i) begin
      state_d  = CMN_HIST_RECORDING;
      remain_d = '0;
    end else if (trig_act) begin
      state_d  = (freeze_count_i == '0) ? CMN_HIST_FROZEN : CMN_HIST_POST;
      remain_d = freeze_count_i;
    end else if (state_q == CMN_HIST_POST && write) begin
      state_d  = last_post ? CMN_HIST_FROZEN : CMN_HIST_POST;
      remain_d = remain_q - CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CMN_HIST_RECORDING;
      wptr_q        <= '0;
      valid_q       <= '0;
      remain_q      <= '0;
      trig_placed_q <= 1'b0;
      trig_pos_q    <= '0;
      trig_none_q   <= 1'b0;
    end else begin
      state_q  <= state_d;
      remain_q <= remain_d;
      if (rearm_i) begin
        wptr_q        <= '0;
        valid_q       <= '0;
        trig_placed_q <= 1'b0;
        trig_pos_q    <= '0;
        trig_none_q   <= 1'b0;
      end else begin
        if (write) begin
          wptr_q <= wptr_q + PosW'(1);
          if (valid_q != ValidMax) begin
            valid_q <= valid_q + (PosW + 1)'(1);
          end
        end
        if (trig_act) begin
          trig_placed_q <= 1'b1;
          trig_pos_q    <= wptr_q;
          trig_none_q   <= !write;
        end else if (write) begin
          trig_none_q <= 1'b0;
        end
      end
    end
  end

  assign frozen_o = (state_q != CMN_HIST_FROZEN) && (state_d == CMN_HIST_FROZEN);

  // -----------------------------------------------------------------------------------------
  // RAM port: the input flops take this cycle's entry or the readout request, never both (the
  // block reads only while frozen, and a frozen ring writes nothing).
  // -----------------------------------------------------------------------------------------
  logic             ram_en_q;
  logic             ram_we_q;
  logic [ PosW-1:0] ram_addr_q;
  logic [WIDTH-1:0] ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= write || rd_req_i;
      ram_we_q <= write;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_addr_q  <= write ? wptr_q : oldest + rd_index_i;
    ram_wdata_q <= entry_i;
  end

  cmn_hist_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(rd_data_o)
  );

  assign state_o       = state_q;
  assign valid_o       = valid_q;
  assign wptr_o        = wptr_q;
  assign trig_placed_o = trig_placed_q;
  // The offset wraps at DEPTH, so it is formed at the position width.
  logic [PosW-1:0] trig_offset;

  assign trig_offset  = trig_pos_q - oldest;
  // With no trigger since the re-arm no entry is in or after one: the index is the count.
  assign trig_index_o = (trig_none_q || !trig_placed_q) ? valid_q : {1'b0, trig_offset};

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // verilator lint_off SYNCASYNCNET
  // Capture and readout never meet on the RAM port; reads only of held entries, when frozen.
  a_no_read_while_recording :
  assert property (rd_req_i |-> state_q == CMN_HIST_FROZEN && !rearm_i);
  a_read_in_range :
  assert property (rd_req_i |-> (PosW + 1)'(rd_index_i) < valid_q);
  a_no_write_when_frozen :
  assert property (state_q == CMN_HIST_FROZEN |-> !write);
  // No loss: every marked cycle of a recording ring is written.
  a_no_loss :
  assert property (wr_i && state_q != CMN_HIST_FROZEN && !rearm_i |-> write);
  a_state_legal :
  assert property (##1 state_q inside {CMN_HIST_RECORDING, CMN_HIST_POST, CMN_HIST_FROZEN});
  a_valid_bound :
  assert property (##1 valid_q <= ValidMax);
  // The trigger entry stays in the ring: the block validates the freeze count.
  a_freeze_in_range :
  assert property (trig_act |-> freeze_count_i < CNT_W'(DEPTH));
  a_post_counts :
  assert property (##1 (state_q == CMN_HIST_POST) |-> remain_q != '0);
  a_rearm_empties :
  assert property (rearm_i |=> valid_q == '0 && wptr_q == '0 && state_q == CMN_HIST_RECORDING);
  a_known :
  assert property (!$isunknown({wr_i, trig_i, rearm_i, rd_req_i}));
  a_trig_index_unplaced :
  assert property (!trig_placed_q |-> trig_index_o == valid_q);
  a_trig_index_bound :
  assert property (trig_index_o <= valid_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
