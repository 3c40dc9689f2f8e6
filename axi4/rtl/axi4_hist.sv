// axi4_hist: history of the AXI4 checker bank on the common history ring. One entry per E
// cycle with a handshake on any channel or an enabled fault: every channel's handshake of that
// cycle (IDs, addresses and lengths, last bits, responses, the strobe summary; no data) and
// the 64-bit time. Frozen after the trigger, read out, re-armed by command.

module axi4_hist
  import cmn_pkg::*;
  import axi4_pkg::*;
#(
    parameter  int unsigned ID_W       = AX_ID_W,
    parameter  int unsigned ADDR_W     = AX_ADDR_W,
    parameter  int unsigned HIST_DEPTH = AX_HIST_DEPTH,
    localparam int unsigned PosW       = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1,
    localparam int unsigned EntryW     = 32 * AX_ENTRY_WORDS
) (
    input  logic                            clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            aresetn_i,
    input  logic                            aw_hs_i,
    input  logic           [      ID_W-1:0] aw_id_i,
    input  logic           [    ADDR_W-1:0] aw_addr_i,
    input  logic           [  AX_LEN_W-1:0] aw_len_i,
    input  logic           [           2:0] aw_size_i,
    input  logic           [           1:0] aw_burst_i,
    input  logic                            aw_lock_i,
    input  logic           [           3:0] aw_cache_i,
    input  logic                            w_hs_i,
    input  logic                            w_last_i,
    input  logic                            w_early_i,
    input  axi4_strb_sum_t                  w_sum_i,
    input  logic           [  AX_LEN_W-1:0] w_beat_i,
    input  logic                            b_hs_i,
    input  logic           [      ID_W-1:0] b_id_i,
    input  logic           [           1:0] b_resp_i,
    input  logic                            ar_hs_i,
    input  logic           [      ID_W-1:0] ar_id_i,
    input  logic           [    ADDR_W-1:0] ar_addr_i,
    input  logic           [  AX_LEN_W-1:0] ar_len_i,
    input  logic           [           2:0] ar_size_i,
    input  logic           [           1:0] ar_burst_i,
    input  logic                            ar_lock_i,
    input  logic           [           3:0] ar_cache_i,
    input  logic                            r_hs_i,
    input  logic           [      ID_W-1:0] r_id_i,
    input  logic           [           1:0] r_resp_i,
    input  logic                            r_last_i,
    input  logic           [  AX_LEN_W-1:0] r_beat_i,
    input  logic                            tap_trig_i,
    input  logic                            fault_e_i,
    input  logic           [CMN_TIME_W-1:0] time_i,
    input  logic                            trig_in_en_i,
    input  logic                            sw_trig_i,
    input  logic           [  AX_EVT_W-1:0] freeze_count_i,
    input  logic                            rearm_i,
    input  logic                            rd_req_i,
    input  logic           [      PosW-1:0] rd_index_i,
    output logic           [    EntryW-1:0] rd_data_o,
    output cmn_hist_e                       state_o,
    output logic           [        PosW:0] valid_o,
    output logic           [      PosW-1:0] wptr_o,
    output logic                            trig_placed_o,
    output logic           [        PosW:0] trig_index_o,
    output logic                            frozen_o
);

  // -------------------------------------------------------------------------------------------
  // Entry of the E cycle
  // -------------------------------------------------------------------------------------------
  logic [AX_ENTRY_WORDS-1:0][31:0] words;
  logic                            wr_e;

  always_comb begin
    words = '0;
    words[HE_TIME_LO_WORD] = time_i[31:0];
    words[HE_TIME_HI_WORD] = time_i[63:32];
    words[HE_FLAGS_WORD][HE_FLAGS_AW_HS_LSB] = aw_hs_i;
    words[HE_FLAGS_WORD][HE_FLAGS_W_HS_LSB] = w_hs_i;
    words[HE_FLAGS_WORD][HE_FLAGS_B_HS_LSB] = b_hs_i;
    words[HE_FLAGS_WORD][HE_FLAGS_AR_HS_LSB] = ar_hs_i;
    words[HE_FLAGS_WORD][HE_FLAGS_R_HS_LSB] = r_hs_i;
    words[HE_FLAGS_WORD][HE_FLAGS_ARESETN_LSB] = aresetn_i;
    words[HE_FLAGS_WORD][HE_FLAGS_FAULT_LSB] = fault_e_i;
    words[HE_FLAGS_WORD][HE_FLAGS_TRIG_LSB] = tap_trig_i;
    if (w_hs_i) begin
      words[HE_FLAGS_WORD][HE_FLAGS_WLAST_LSB] = w_last_i;
      words[HE_FLAGS_WORD][HE_FLAGS_W_EARLY_LSB] = w_early_i;
      words[HE_FLAGS_WORD][HE_FLAGS_STRB_ANY_LSB] = w_sum_i.any;
      words[HE_FLAGS_WORD][HE_FLAGS_STRB_FIRST_LSB+:HE_FLAGS_STRB_FIRST_W] = w_sum_i.first;
      words[HE_FLAGS_WORD][HE_FLAGS_STRB_LAST_LSB+:HE_FLAGS_STRB_LAST_W] = w_sum_i.last;
      words[HE_IDS_WORD][HE_IDS_W_BEAT_LSB+:HE_IDS_W_BEAT_W] = w_beat_i;
    end
    if (b_hs_i) begin
      words[HE_FLAGS_WORD][HE_FLAGS_BRESP_LSB+:HE_FLAGS_BRESP_W] = b_resp_i;
      words[HE_IDS_WORD][HE_IDS_BID_LSB+:ID_W] = b_id_i;
    end
    if (r_hs_i) begin
      words[HE_FLAGS_WORD][HE_FLAGS_RRESP_LSB+:HE_FLAGS_RRESP_W] = r_resp_i;
      words[HE_FLAGS_WORD][HE_FLAGS_RLAST_LSB] = r_last_i;
      words[HE_IDS_WORD][HE_IDS_RID_LSB+:ID_W] = r_id_i;
      words[HE_IDS_WORD][HE_IDS_R_BEAT_LSB+:HE_IDS_R_BEAT_W] = r_beat_i;
    end
    if (aw_hs_i) begin
      words[HE_AW_WORD][HE_AX_ID_LSB+:ID_W] = aw_id_i;
      words[HE_AW_WORD][HE_AX_LEN_LSB+:HE_AX_LEN_W] = aw_len_i;
      words[HE_AW_WORD][HE_AX_SIZE_LSB+:HE_AX_SIZE_W] = aw_size_i;
      words[HE_AW_WORD][HE_AX_BURST_LSB+:HE_AX_BURST_W] = aw_burst_i;
      words[HE_AW_WORD][HE_AX_LOCK_LSB] = aw_lock_i;
      words[HE_AW_WORD][HE_AX_CACHE_LSB+:HE_AX_CACHE_W] = aw_cache_i;
      words[HE_AWADDR_WORD][ADDR_W-1:0] = aw_addr_i;
    end
    if (ar_hs_i) begin
      words[HE_AR_WORD][HE_AX_ID_LSB+:ID_W] = ar_id_i;
      words[HE_AR_WORD][HE_AX_LEN_LSB+:HE_AX_LEN_W] = ar_len_i;
      words[HE_AR_WORD][HE_AX_SIZE_LSB+:HE_AX_SIZE_W] = ar_size_i;
      words[HE_AR_WORD][HE_AX_BURST_LSB+:HE_AX_BURST_W] = ar_burst_i;
      words[HE_AR_WORD][HE_AX_LOCK_LSB] = ar_lock_i;
      words[HE_AR_WORD][HE_AX_CACHE_LSB+:HE_AX_CACHE_W] = ar_cache_i;
      words[HE_ARADDR_WORD][ADDR_W-1:0] = ar_addr_i;
    end
  end

  assign wr_e = aw_hs_i || w_hs_i || b_hs_i || ar_hs_i || r_hs_i || fault_e_i;

  // -------------------------------------------------------------------------------------------
  // E/W registers: the entry and its triggers reach the ring in W, with the status bank
  // -------------------------------------------------------------------------------------------
  localparam axi4_cfg_t CfgReset = axi4_cfg_default(HIST_DEPTH);

  logic                wr_w_q;
  logic                fault_w_q;
  logic                ext_w_q;
  logic                sw_w_q;
  logic [AX_EVT_W-1:0] freeze_w_q;
  logic [  EntryW-1:0] entry_w_q;
  logic                ring_trig;

  // The freeze count travels with the triggers: the ring acts in W on the count of the E
  // cycle that decided the trigger, so a COMMIT landing at the end of that E cycle does not
  // reach it. Reset to the reset configuration's count, the active copy's value in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_w_q     <= 1'b0;
      fault_w_q  <= 1'b0;
      ext_w_q    <= 1'b0;
      sw_w_q     <= 1'b0;
      freeze_w_q <= CfgReset.freeze_count;
    end else begin
      wr_w_q     <= wr_e;
      fault_w_q  <= fault_e_i;
      ext_w_q    <= tap_trig_i && trig_in_en_i;
      // The software trigger's S1 cycle is its trigger cycle, as an E cycle is for a fault:
      // it reaches the ring with that cycle's entry.
      sw_w_q     <= sw_trig_i;
      freeze_w_q <= freeze_count_i;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_w_q <= words;
  end

  assign ring_trig = fault_w_q || ext_w_q || sw_w_q;

  cmn_hist_ring #(
      .WIDTH(EntryW),
      .DEPTH(HIST_DEPTH),
      .CNT_W(AX_EVT_W)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wr_i          (wr_w_q),
      .entry_i       (entry_w_q),
      .trig_i        (ring_trig),
      .freeze_count_i(freeze_w_q),
      .rearm_i       (rearm_i),
      .rd_req_i      (rd_req_i),
      .rd_index_i    (rd_index_i),
      .rd_data_o     (rd_data_o),
      .state_o       (state_o),
      .valid_o       (valid_o),
      .wptr_o        (wptr_o),
      .trig_placed_o (trig_placed_o),
      .trig_index_o  (trig_index_o),
      .frozen_o      (frozen_o)
  );

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design relies on no initial value
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // Every cycle with an enabled fault is written and triggers the ring in the next cycle.
  a_fault_entry :
  assert property (fault_e_i |=> wr_w_q && ring_trig);
  a_entry_written :
  assert property (wr_e |=> wr_w_q);
  // A software trigger marks the entry of its own S1 cycle, never the one before.
  a_sw_trig_with_entry :
  assert property (sw_trig_i |=> ring_trig);
  a_ring_trig_cause :
  assert property (ring_trig |-> $past(fault_e_i || (tap_trig_i && trig_in_en_i) || sw_trig_i));
  // The ring freezes after the count of the trigger's E cycle, whichever source fired.
  a_freeze_of_trig_cycle :
  assert property (ring_trig |-> freeze_w_q == $past(freeze_count_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
