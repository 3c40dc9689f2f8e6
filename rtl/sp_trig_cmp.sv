// sp_trig_cmp: one trigger stage's comparator over the tap record, the fault vector and the
// registered external trigger. Purely combinational; the sequencer evaluates every stage's
// comparator in parallel and selects the current stage's match.

module sp_trig_cmp
  import survey_probe_pkg::*;
(
    input  stage_cfg_t                     stage_cfg_i,
    input  tap_t                           tap_i,
    input  logic       [SP_NUM_FAULTS-1:0] fault_i,
    output logic                           match_o
);

  logic [SP_NUM_CTRL-1:0] ctrl;
  logic [  SP_DATA_W-1:0] data;
  logic [    SP_ID_W-1:0] id;
  logic                   ctrl_ok;
  logic                   addr_ok;
  logic                   data_ok;
  logic                   id_ok;
  logic                   fields_ok;
  logic                   no_fault_term;
  logic                   fault_hit;
  logic                   match_if_hit;
  logic                   match_if_no_hit;

  always_comb begin
    ctrl                 = '0;
    ctrl[CTRL_REQ]       = tap_i.req;
    ctrl[CTRL_WE]        = tap_i.we;
    ctrl[CTRL_GNT]       = tap_i.gnt;
    ctrl[CTRL_RVALID]    = tap_i.rvalid;
    ctrl[CTRL_HANDSHAKE] = tap_i.req && tap_i.gnt;
    ctrl[CTRL_WIN]       = tap_i.win;
    ctrl[CTRL_TRIG_IN]   = tap_i.ext_trig;
  end

  // The data and id source is a static configuration bit, so selecting before the compare adds
  // one mux level off a flop and halves the compare logic.
  assign data = stage_cfg_i.rsp_sel ? tap_i.rdata : tap_i.wdata;
  assign id = stage_cfg_i.rsp_sel ? tap_i.rsp_id : tap_i.id;

  assign ctrl_ok = ((ctrl ^ stage_cfg_i.ctrl_value) & stage_cfg_i.ctrl_mask) == '0;
  assign addr_ok = ((tap_i.addr ^ stage_cfg_i.addr_value) & stage_cfg_i.addr_mask) == '0;
  assign data_ok = ((data ^ stage_cfg_i.data_value) & stage_cfg_i.data_mask) == '0;
  assign id_ok = ((id ^ stage_cfg_i.id_value) & stage_cfg_i.id_mask) == '0;
  assign fields_ok = ctrl_ok && addr_ok && data_ok && id_ok;

  // The fault vector is the latest input of the E stage (behind the checkers' compares), so the
  // match is formed for both outcomes of the fault term from the tap fields and the settings,
  // and the fault hit only selects: one AND-OR and one mux behind the fault vector.
  assign no_fault_term = stage_cfg_i.fault_mask == '0;
  assign fault_hit = (fault_i & stage_cfg_i.fault_mask) != '0;
  assign match_if_hit = fields_ok ^ stage_cfg_i.invert;
  assign match_if_no_hit = (fields_ok && no_fault_term) ^ stage_cfg_i.invert;
  assign match_o = fault_hit ? match_if_hit : match_if_no_hit;

  // The counter fields belong to the sequencer, the separate window bits to the trace record.
  logic unused_fields;
  assign unused_fields = ^{
      stage_cfg_i.consecutive,
      stage_cfg_i.repeat_count,
      stage_cfg_i.timeout,
      tap_i.win_req,
      tap_i.win_rsp
  };

`ifndef SYNTHESIS
  // Deferred checks: the comparator has no clock, so they run once the inputs have settled.
  // The match equals the specification's form: all terms, then the invert bit.
  logic spec_terms;
  assign spec_terms = fields_ok && (no_fault_term || fault_hit);
  always_comb begin
    a_match_def : assert final (match_o == (spec_terms ^ stage_cfg_i.invert));
  end
  // A stage with every mask zero matches every cycle, or none when inverted.
  always_comb begin
    if (stage_cfg_i.ctrl_mask == '0 && stage_cfg_i.addr_mask == '0 &&
        stage_cfg_i.data_mask == '0 && stage_cfg_i.id_mask == '0 &&
        stage_cfg_i.fault_mask == '0) begin
      a_no_terms_match_all : assert final (match_o == !stage_cfg_i.invert);
    end
  end
  // A set fault term can hold only with one selected fault present.
  always_comb begin
    if (stage_cfg_i.fault_mask != '0 && match_o && !stage_cfg_i.invert) begin
      a_fault_term_needs_fault : assert final ((fault_i & stage_cfg_i.fault_mask) != '0);
    end
  end
`endif

endmodule
