// ddr3_timing_checker: DDR3 command-timing checker. Watches the DFI command slots and checks
// every command against the DDR3 timing and bank-state rules, exact to the nCK. Pipeline T
// (tap) -> D (decode, mode) -> E (rules) -> W (status, history, trig_o); configuration and
// readout over the common register port.

module ddr3_timing_checker
  import cmn_pkg::*;
  import ddr3_pkg::*;
  import ddr3_reg_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES,
    parameter int unsigned RANKS = DT_RANKS,
    parameter int unsigned ROW_W = DT_ROW_W,
    parameter int unsigned HIST_DEPTH = DT_HIST_DEPTH,
    parameter type slot_t = ddr3_pkg::ddr3_slot_t,
    parameter type slv_req_t = cmn_pkg::cmn_slv_req_t,
    parameter type slv_rsp_t = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  slot_t    [PHASES-1:0] dfi_slot_i,
    input  logic                  dfi_reset_n_i,
    input  logic                  trig_i,
    input  slv_req_t              slv_req_i,
    output logic                  slv_gnt_o,
    output slv_rsp_t              slv_rsp_o,
    output logic                  trig_o,
    output logic                  fault_o,
    output logic                  irq_o
);

  // -----------------------------------------------------------------------------------------
  // Parameter checks: one localparam per struct field width, then the checks
  // -----------------------------------------------------------------------------------------
  localparam slot_t SlotProbe = '0;
  localparam int unsigned SlotCkeW = $bits(SlotProbe.cke);
  localparam int unsigned SlotCsW = $bits(SlotProbe.cs_n);
  localparam int unsigned SlotAddrW = $bits(SlotProbe.address);
  localparam int unsigned SlotBankW = $bits(SlotProbe.bank);
  localparam slv_req_t ReqProbe = '0;
  localparam slv_rsp_t RspProbe = '0;
  localparam int unsigned ReqAddrW = $bits(ReqProbe.addr);
  localparam int unsigned ReqDataW = $bits(ReqProbe.wdata);
  localparam int unsigned ReqIdW = $bits(ReqProbe.id);
  localparam int unsigned RspDataW = $bits(RspProbe.rdata);
  localparam int unsigned RspIdW = $bits(RspProbe.id);
  localparam int unsigned PosW = (HIST_DEPTH > 1) ? $clog2(HIST_DEPTH) : 1;
  localparam int unsigned EntryWords = ddr3_entry_words(PHASES);

  if (PHASES != 1 && PHASES != 2 && PHASES != 4) begin : gen_bad_phases
    $fatal(1, "ddr3_timing_checker: PHASES must be 1, 2 or 4");
  end
  if (RANKS < 1 || RANKS > DT_MAX_RANKS) begin : gen_bad_ranks
    $fatal(1, "ddr3_timing_checker: RANKS must be 1 to 4");
  end
  if (ROW_W < 13 || ROW_W > DT_MAX_ROW_W) begin : gen_bad_row_w
    $fatal(1, "ddr3_timing_checker: ROW_W must be 13 to 16");
  end
  if (HIST_DEPTH < 2 || HIST_DEPTH > 4096 || (HIST_DEPTH & (HIST_DEPTH - 1)) != 0)
  begin : gen_bad_depth
    $fatal(1, "ddr3_timing_checker: HIST_DEPTH must be a power of two from 2 to 4096");
  end
  if (SlotCkeW != RANKS || SlotCsW != RANKS) begin : gen_bad_slot_ranks
    $fatal(1, "ddr3_timing_checker: slot_t cke and cs_n must be RANKS bits");
  end
  if (SlotAddrW != ROW_W) begin : gen_bad_slot_addr
    $fatal(1, "ddr3_timing_checker: slot_t address must be ROW_W bits");
  end
  if (SlotBankW != DT_BANK_W) begin : gen_bad_slot_bank
    $fatal(1, "ddr3_timing_checker: slot_t bank must be 3 bits");
  end
  if (ReqAddrW != CMN_ADDR_W || ReqDataW != CMN_DATA_W || ReqIdW != CMN_ID_W) begin : gen_bad_req
    $fatal(1, "ddr3_timing_checker: slv_req_t must have a 16-bit addr, 32-bit wdata, 4-bit id");
  end
  if (RspDataW != CMN_DATA_W || RspIdW != CMN_ID_W) begin : gen_bad_rsp
    $fatal(1, "ddr3_timing_checker: slv_rsp_t must have a 32-bit rdata and a 4-bit id");
  end

  // -----------------------------------------------------------------------------------------
  // Time base
  // -----------------------------------------------------------------------------------------
  logic [CMN_TIME_W-1:0] time_now;
  logic                  time_load;
  logic [CMN_TIME_W-1:0] time_load_value;

  cmn_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (time_load),
      .load_value_i(time_load_value),
      .time_o      (time_now)
  );

  // -----------------------------------------------------------------------------------------
  // T: tap
  // -----------------------------------------------------------------------------------------
  slot_t [PHASES-1:0] tap_slot;
  logic               tap_reset_n;
  logic               tap_trig;

  ddr3_tap #(
      .PHASES(PHASES),
      .slot_t(slot_t)
  ) u_tap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dfi_slot_i   (dfi_slot_i),
      .dfi_reset_n_i(dfi_reset_n_i),
      .trig_i       (trig_i),
      .slot_o       (tap_slot),
      .dfi_reset_n_o(tap_reset_n),
      .trig_o       (tap_trig)
  );

  // -----------------------------------------------------------------------------------------
  // D: decode and mode tracking
  // -----------------------------------------------------------------------------------------
  ddr3_cfg_t               cfg_active;
  ddr3_cmd_t  [PHASES-1:0] cmd_d;
  ddr3_cmd_t  [PHASES-1:0] cmd_e;
  bl_mode_e   [ RANKS-1:0] bl_mode;
  ddr3_mode_t              mode_e;

  ddr3_decode #(
      .PHASES(PHASES),
      .RANKS (RANKS),
      .slot_t(slot_t)
  ) u_decode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .slot_i    (tap_slot),
      .dram_rst_i(!tap_reset_n),
      .bl_mode_i (bl_mode),
      .cmd_d_o   (cmd_d),
      .cmd_o     (cmd_e)
  );

  ddr3_mode #(
      .PHASES(PHASES),
      .RANKS (RANKS)
  ) u_mode (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cmd_d_i   (cmd_d),
      .dram_rst_i(!tap_reset_n),
      .cfg_i     (cfg_active),
      .bl_mode_o (bl_mode),
      .mode_o    (mode_e)
  );

  // The history's trigger settings are registered in D from the same active copy as the
  // rules' limits and enables: the external trigger travels with the commands of its T cycle,
  // gated by trig_in_en of their D cycle, and the freeze count of an E cycle is that of its
  // commands' D cycle, whichever source triggers the ring in that E cycle.
  localparam ddr3_cfg_t CfgReset = ddr3_cfg_reset(HIST_DEPTH);

  logic        ext_trig_e_q;
  logic [15:0] freeze_count_e_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_trig_e_q     <= 1'b0;
      freeze_count_e_q <= CfgReset.freeze_count;
    end else begin
      ext_trig_e_q     <= tap_trig && cfg_active.trig_in_en;
      freeze_count_e_q <= cfg_active.freeze_count;
    end
  end

  // -----------------------------------------------------------------------------------------
  // E: rules
  // -----------------------------------------------------------------------------------------
  logic       [DT_NUM_FAULTS-1:0] rule_fault;
  ddr3_viol_t                     rule_viol;

  ddr3_rules #(
      .PHASES(PHASES),
      .RANKS (RANKS)
  ) u_rules (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cmd_i  (cmd_e),
      .mode_i (mode_e),
      .fault_o(rule_fault),
      .viol_o (rule_viol)
  );

  // -----------------------------------------------------------------------------------------
  // Register port, configuration
  // -----------------------------------------------------------------------------------------
  logic                                           cmd_commit;
  logic                                           cmd_cancel;
  logic                                           cmd_clear;
  logic                                           cmd_rearm;
  logic                                           cmd_sw_trig;
  logic        [DT_NUM_FAULTS-1:0]                sticky_clr;
  logic                                           stg_we;
  ddr3_cfg_t                                      stg_cfg;
  ddr3_cfg_t                                      cfg_staged;
  cmn_commit_e                                    commit_state;
  logic        [     REASON_W-1:0]                commit_reason;
  logic                                           reject_err;
  logic                                           commit_pending;
  logic        [    CMN_EVT_W-1:0]                land_count;
  logic                                           landed;
  logic                                           rejected;
  logic                                           any_fault;
  logic        [DT_NUM_FAULTS-1:0]                sticky;
  logic        [DT_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count;
  logic                                           fv_valid;
  ddr3_viol_t                                     fv;
  logic        [   CMN_TIME_W-1:0]                fv_time;
  logic                                           fault_pin;
  cmn_hist_e                                      hist_state;
  logic        [           PosW:0]                hist_valid;
  logic        [         PosW-1:0]                hist_wptr;
  logic                                           hist_trig_placed;
  logic        [           PosW:0]                hist_trig_index;
  logic                                           hist_rd_req;
  logic        [         PosW-1:0]                hist_rd_index;
  logic        [EntryWords*32-1:0]                hist_rdata;
  logic                                           hist_frozen;

  ddr3_cfg #(
      .HIST_DEPTH(HIST_DEPTH)
  ) u_cfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stg_we_i    (stg_we),
      .stg_cfg_i   (stg_cfg),
      .commit_i    (cmd_commit),
      .cancel_i    (cmd_cancel),
      .clear_i     (cmd_clear),
      .staged_o    (cfg_staged),
      .active_o    (cfg_active),
      .state_o     (commit_state),
      .reason_o    (commit_reason),
      .reject_err_o(reject_err),
      .pending_o   (commit_pending),
      .land_count_o(land_count),
      .landed_o    (landed),
      .rejected_o  (rejected)
  );

  ddr3_slave #(
      .PHASES    (PHASES),
      .RANKS     (RANKS),
      .ROW_W     (ROW_W),
      .HIST_DEPTH(HIST_DEPTH),
      .slv_req_t (slv_req_t),
      .slv_rsp_t (slv_rsp_t)
  ) u_slave (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slv_req_i         (slv_req_i),
      .slv_gnt_o         (slv_gnt_o),
      .slv_rsp_o         (slv_rsp_o),
      .time_i            (time_now),
      .time_load_o       (time_load),
      .time_load_value_o (time_load_value),
      .cmd_commit_o      (cmd_commit),
      .cmd_cancel_o      (cmd_cancel),
      .cmd_clear_o       (cmd_clear),
      .cmd_rearm_o       (cmd_rearm),
      .cmd_sw_trig_o     (cmd_sw_trig),
      .sticky_clr_o      (sticky_clr),
      .stg_we_o          (stg_we),
      .stg_cfg_o         (stg_cfg),
      .staged_i          (cfg_staged),
      .active_i          (cfg_active),
      .commit_state_i    (commit_state),
      .commit_reason_i   (commit_reason),
      .reject_err_i      (reject_err),
      .commit_pending_i  (commit_pending),
      .land_count_i      (land_count),
      .sticky_i          (sticky),
      .count_i           (count),
      .fv_valid_i        (fv_valid),
      .fv_i              (fv),
      .fv_time_i         (fv_time),
      .fault_pin_i       (fault_pin),
      .hist_state_i      (hist_state),
      .hist_valid_i      (hist_valid),
      .hist_wptr_i       (hist_wptr),
      .hist_trig_placed_i(hist_trig_placed),
      .hist_trig_index_i (hist_trig_index),
      .hist_rd_req_o     (hist_rd_req),
      .hist_rd_index_o   (hist_rd_index),
      .hist_rdata_i      (hist_rdata),
      .evt_fault_i       (any_fault),
      .evt_frozen_i      (hist_frozen),
      .evt_landed_i      (landed),
      .evt_rejected_i    (rejected),
      .irq_o             (irq_o)
  );

  // -----------------------------------------------------------------------------------------
  // W: status and history
  // -----------------------------------------------------------------------------------------
  // A cycle's faults count under the enables of their D cycle, as the rules gated them; the
  // pin masks the sticky bits with the active copy, so a COMMIT moves it at once.
  ddr3_status #(
      .PHASES(PHASES)
  ) u_status (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fault_i     (rule_fault),
      .viol_i      (rule_viol),
      .fault_en_i  (mode_e.fault_en),
      .pin_en_i    (cfg_active.fault_en),
      .time_i      (time_now),
      .clear_i     (cmd_clear),
      .sticky_clr_i(sticky_clr),
      .sw_trig_i   (cmd_sw_trig),
      .any_o       (any_fault),
      .sticky_o    (sticky),
      .count_o     (count),
      .fv_valid_o  (fv_valid),
      .fv_o        (fv),
      .fv_time_o   (fv_time),
      .trig_o      (trig_o),
      .fault_o     (fault_pin)
  );

  assign fault_o = fault_pin;

  // The history freezes on the first enabled violation, the external trigger when enabled,
  // and the software trigger, all under the set of the E cycle's commands.
  logic hist_trig;

  assign hist_trig = any_fault || ext_trig_e_q || cmd_sw_trig;

  ddr3_hist #(
      .PHASES    (PHASES),
      .HIST_DEPTH(HIST_DEPTH)
  ) u_hist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd_e),
      .time_i        (time_now),
      .trig_i        (hist_trig),
      .freeze_count_i(freeze_count_e_q),
      .rearm_i       (cmd_rearm),
      .rd_req_i      (hist_rd_req),
      .rd_index_i    (hist_rd_index),
      .rd_data_o     (hist_rdata),
      .state_o       (hist_state),
      .valid_o       (hist_valid),
      .wptr_o        (hist_wptr),
      .trig_placed_o (hist_trig_placed),
      .trig_index_o  (hist_trig_index),
      .frozen_o      (hist_frozen)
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

  // trig_o rises in W, the cycle after an E cycle with an enabled fault: within 3 DFI cycles
  // of the violating command's T cycle.
  a_trig_after_fault :
  assert property (any_fault |=> trig_o);
  // The history is triggered by every enabled violation while it records.
  a_hist_trig_on_fault :
  assert property (any_fault |-> hist_trig);
  // The history's trigger settings and the rules' fault enables are one copy: the
  // configuration active in the D cycle of the E cycle's commands.
  logic [DT_NUM_FAULTS+16:0] set_of_d;

  assign set_of_d = {
    tap_trig && cfg_active.trig_in_en, cfg_active.freeze_count, cfg_active.fault_en
  };

  a_hist_cfg_of_d_cycle :
  assert property (rst_ni |=> {ext_trig_e_q, freeze_count_e_q, mode_e.fault_en} == $past(set_of_d));
  // The freeze count the ring takes is of a validated set: the trigger entry stays.
  a_hist_freeze_in_range :
  assert property (freeze_count_e_q < 16'(HIST_DEPTH));
  // Every output is known out of reset.
  a_outputs_known :
  assert property (!$isunknown({trig_o, fault_o, irq_o, slv_gnt_o}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
