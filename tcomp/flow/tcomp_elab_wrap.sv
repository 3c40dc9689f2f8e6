// tcomp_elab_wrap: the trace compressor at one of several field tables, for the elaboration
// check: 0 the default record and table, 1 a 200-bit record of six fields on 256-bit words.

module tcomp_elab_wrap
  import tcomp_pkg::*;
#(
    parameter  int unsigned SET        = 0,
    parameter  int unsigned RING_WORDS = 1024,
    localparam int unsigned RecordW    = (SET == 1) ? 200 : TC_DEF_RECORD_W,
    localparam int unsigned NumFields  = (SET == 1) ? 6 : TC_DEF_NUM_FIELDS
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                  [RecordW-1:0] rec_i,
    input  logic                                rec_valid_i,
    input  logic                                trig_i,
    input  cmn_pkg::cmn_slv_req_t               slv_req_i,
    output logic                                slv_gnt_o,
    output cmn_pkg::cmn_slv_rsp_t               slv_rsp_o,
    output logic                                trig_o,
    output logic                                fault_o,
    output logic                                irq_o
);

  function automatic tc_field_tab_t wide_fields();
    tc_field_tab_t tab;
    tab    = '0;
    tab[0] = tc_field(8, 1'b0, 0);
    tab[1] = tc_field(32, 1'b1, 8);
    tab[2] = tc_field(32, 1'b1, 8);
    tab[3] = tc_field(64, 1'b0, 0);
    tab[4] = tc_field(32, 1'b1, 8);
    tab[5] = tc_field(32, 1'b0, 0);
    return tab;
  endfunction

  localparam tc_field_tab_t Fields = (SET == 1) ? wide_fields() : TC_DEF_FIELDS;

  typedef logic [RecordW-1:0] rec_t;

  trace_comp #(
      .rec_t     (rec_t),
      .RECORD_W  (RecordW),
      .NUM_FIELDS(NumFields),
      .FIELDS    (Fields),
      .RING_WORDS(RING_WORDS)
  ) u_trace_comp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_i      (rec_i),
      .rec_valid_i(rec_valid_i),
      .trig_i     (trig_i),
      .slv_req_i  (slv_req_i),
      .slv_gnt_o  (slv_gnt_o),
      .slv_rsp_o  (slv_rsp_o),
      .trig_o     (trig_o),
      .fault_o    (fault_o),
      .irq_o      (irq_o)
  );

endmodule
