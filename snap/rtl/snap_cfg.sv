// snap_cfg: configuration of the snapshot chain on the common shadow. Validates the staged copy
// at COMMIT (empty mask, unusable lane count, zero period); a valid commit lands only while
// the controller is idle. Registers the geometry of the active selection.

module snap_cfg
  import cmn_pkg::*;
  import snap_pkg::*;
#(
    parameter int unsigned SEGMENTS = SNAP_SEGMENTS,
    parameter int unsigned CHAIN_W = SNAP_CHAIN_W,
    parameter snap_w_tab_t SEG_W_TAB = snap_uniform_w(SNAP_SEGW_W'(SNAP_SEG_W)),
    parameter int unsigned SNAP_WORDS = SNAP_DEF_WORDS
) (
    input  logic                            clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                            stg_we_i,
    input  snap_cfg_t                       stg_cfg_i,
    input  logic                            commit_i,
    input  logic                            cancel_i,
    input  logic                            clear_i,
    input  logic                            land_en_i,
    output snap_cfg_t                       staged_o,
    output snap_cfg_t                       active_o,
    output snap_geom_t                      geom_o,
    output cmn_commit_e                     state_o,
    output logic        [SNAP_REASON_W-1:0] reason_o,
    output logic                            reject_err_o,
    output logic                            pending_o,
    output logic        [    CMN_EVT_W-1:0] land_count_o,
    output logic                            landed_o,
    output logic                            rejected_o
);

  localparam int unsigned Lines = SNAP_WORDS / SNAP_LINE_WORDS;
  localparam snap_cfg_t CfgReset = snap_cfg_reset(SEGMENTS, 6'(CHAIN_W));
  localparam logic [31:0] SegMask = CfgReset.mask;

  // Payload words of a mask: a constant per segment, gated and summed.
  function automatic logic [SNAP_PWORDS_W-1:0] mask_words(logic [31:0] mask);
    logic [SNAP_PWORDS_W-1:0] words;
    words = '0;
    for (int seg = 0; seg < SNAP_MAX_SEGMENTS; seg++) begin
      if (seg < int'(SEGMENTS) && mask[seg]) begin
        words += SNAP_PWORDS_W'(snap_rec_words(int'(SEG_W_TAB[seg])));
      end
    end
    return words;
  endfunction

  function automatic logic [SNAP_PWORDS_W-1:0] slot_lines(logic [SNAP_PWORDS_W-1:0] words);
    return SNAP_PWORDS_W'(1) + ((words + SNAP_PWORDS_W'(3)) >> 2);
  endfunction

  function automatic logic lanes_ok(logic [5:0] chain_w);
    return chain_w != '0 && (chain_w & (chain_w - 6'd1)) == '0 && 32'(chain_w) <= CHAIN_W;
  endfunction

  function automatic logic [SNAP_LANES_LOG2_W-1:0] lanes_log2(logic [5:0] chain_w);
    logic [SNAP_LANES_LOG2_W-1:0] value;
    value = '0;
    for (int idx = 0; idx < 6; idx++) begin
      if (chain_w[idx]) begin
        value = SNAP_LANES_LOG2_W'(idx);
      end
    end
    return value;
  endfunction

  // Lowest failing reason of a configuration, NONE when valid. The enables and modes are not
  // checked: every value of them is legal.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SNAP_REASON_W-1:0] check_cfg(snap_cfg_t cfg);
    logic [SNAP_REASON_W-1:0] reason;
    reason = SNAP_REASON_NONE;
    if (cfg.periodic_en && cfg.period == '0) begin
      reason = SNAP_REASON_PERIOD_ZERO;
    end
    if (!lanes_ok(cfg.chain_w)) begin
      reason = SNAP_REASON_CHAIN_W_BAD;
    end
    if ((cfg.mask & SegMask) == '0) begin
      reason = SNAP_REASON_SELECT_EMPTY;
    end
    return reason;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic      [SNAP_REASON_W-1:0] staged_reason;
  snap_cfg_t                     staged;
  snap_cfg_t                     active;

  assign staged_reason = check_cfg(staged);

  cmn_cfg_shadow #(
      .cfg_t    (snap_cfg_t),
      .CFG_RESET(CfgReset),
      .REASON_W (SNAP_REASON_W)
  ) u_shadow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stg_we_i       (stg_we_i),
      .stg_cfg_i      (stg_cfg_i),
      .commit_i       (commit_i),
      .cancel_i       (cancel_i),
      .clear_i        (clear_i),
      .land_en_i      (land_en_i),
      .staged_valid_i (staged_reason == SNAP_REASON_NONE),
      .staged_reason_i(staged_reason),
      .staged_o       (staged),
      .active_o       (active),
      .state_o        (state_o),
      .reason_o       (reason_o),
      .reject_err_o   (reject_err_o),
      .pending_o      (pending_o),
      .land_count_o   (land_count_o),
      .landed_o       (landed_o),
      .rejected_o     (rejected_o)
  );

  assign staged_o = staged;
  assign active_o = active;

  // -------------------------------------------------------------------------------------------
  // Geometry of the active selection, registered: first used SEGMENTS + 1 cycles after a
  // landing at the earliest.
  // -------------------------------------------------------------------------------------------
  snap_geom_t geom_q;
  snap_geom_t geom_d;

  // The geometry depends on the mask and the lane count only.
  // verilator lint_off UNUSEDSIGNAL
  function automatic snap_geom_t geometry(snap_cfg_t cfg);
    snap_geom_t geom;
    geom.pwords     = mask_words(cfg.mask);
    geom.lines      = SNAP_LINES_W'(slot_lines(geom.pwords));
    geom.lanes_log2 = lanes_log2(cfg.chain_w);
    geom.beats      = ({4'd0, geom.pwords} << 5) >> geom.lanes_log2;
    return geom;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam snap_geom_t GeomReset = geometry(CfgReset);

  assign geom_d = geometry(active);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      geom_q <= GeomReset;
    end else begin
      geom_q <= geom_d;
    end
  end

  assign geom_o = geom_q;

`ifndef SYNTHESIS
  // Assertions hold off until the first reset: the state before it is arbitrary.
  // verilator lint_off PROCASSINIT
  bit rst_seen = 1'b0;  // simulation-only gate; the design has no initial values
  // verilator lint_on PROCASSINIT
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_seen <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen);

  // The reset set is valid, only valid sets become active, and a landing needs the enable.
  a_reset_valid :
  assert property (check_cfg(CfgReset) == SNAP_REASON_NONE);
  a_active_valid :
  assert property (check_cfg(active) == SNAP_REASON_NONE);
  a_land_needs_enable :
  assert property (landed_o |-> land_en_i);
  // Elaboration makes a snapshot of every segment fit, so every selection's slot fits.
  a_slot_fits :
  assert property (32'(geom_q.lines) <= Lines);
  a_mask_in_range :
  assert property ((active.mask & ~SegMask) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
