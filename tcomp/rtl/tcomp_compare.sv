// tcomp_compare: stages C and L of the trace compressor. C compares every field of the record
// with the reference (the last valid record) and subtracts the delta fields; L checks which
// deltas are short, forms each changed field's code and length and sums the record token.

module tcomp_compare
  import tcomp_pkg::*;
#(
    parameter int unsigned RECORD_W = TC_DEF_RECORD_W,
    parameter int unsigned NUM_FIELDS = TC_DEF_NUM_FIELDS,
    parameter tc_field_tab_t FIELDS = TC_DEF_FIELDS
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  logic [  RECORD_W-1:0]                   rec_i,
    input  logic                                    trig_i,
    input  logic [ TC_TIME_W-1:0]                   time_i,
    output logic                                    l_valid_o,
    output logic                                    l_same_o,
    output logic                                    l_trig_o,
    output logic [ TC_TIME_W-1:0]                   l_time_o,
    output logic [  RECORD_W-1:0]                   l_full_o,
    output logic [NUM_FIELDS-1:0]                   l_changed_o,
    output logic [NUM_FIELDS-1:0][    TC_SEG_W-1:0] l_code_o,
    output logic [NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] l_len_o,
    output logic [  TC_LEN_W-1:0]                   l_rec_len_o
);

  localparam int unsigned DiffW = 32;  // delta fields are at most 32 bits wide
  localparam int unsigned SumLeaves = 16;  // the length tree is built for TC_MAX_FIELDS

  if (!tc_fields_legal(FIELDS, NUM_FIELDS)) begin : gen_bad_fields
    $fatal(1, "tcomp_compare: illegal field table");
  end
  if (tc_table_width(FIELDS, NUM_FIELDS) != RECORD_W) begin : gen_bad_width
    $fatal(1, "tcomp_compare: the field widths must sum to RECORD_W");
  end

  // -------------------------------------------------------------------------------------------
  // Stage C
  // -------------------------------------------------------------------------------------------
  logic [  RECORD_W-1:0]            ref_q;
  logic [NUM_FIELDS-1:0]            eq;
  logic [NUM_FIELDS-1:0][DiffW-1:0] diff;

  logic                             c_valid_q;
  logic                             c_trig_q;
  logic [ TC_TIME_W-1:0]            c_time_q;
  logic [  RECORD_W-1:0]            c_rec_q;
  logic [  RECORD_W-1:0]            c_full_q;
  logic [NUM_FIELDS-1:0]            c_eq_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only a delta field's low Width bits are differences; the rest are zero.
  logic [NUM_FIELDS-1:0][DiffW-1:0] c_diff_q;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : gen_cmp
    localparam int unsigned Off = tc_field_off(FIELDS, f);
    localparam int unsigned Width = int'(FIELDS[f].width);

    assign eq[f] = rec_i[Off+:Width] == ref_q[Off+:Width];
    if (FIELDS[f].delta) begin : gen_delta
      // The subtract is modulo 2^Width; the range check waits for stage L.
      assign diff[f] = DiffW'(rec_i[Off+:Width] - ref_q[Off+:Width]);
    end else begin : gen_repeat
      assign diff[f] = '0;
    end
  end

  // The reference is control-like: it must be known for the first sync token after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q     <= '0;
      c_valid_q <= 1'b0;
      c_trig_q  <= 1'b0;
    end else begin
      c_valid_q <= valid_i;
      c_trig_q  <= trig_i;
      if (valid_i) begin
        ref_q <= rec_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    c_time_q <= time_i;
    c_rec_q  <= rec_i;
    c_full_q <= valid_i ? rec_i : ref_q;
    c_eq_q   <= eq;
    c_diff_q <= diff;
  end

  // -------------------------------------------------------------------------------------------
  // Stage L
  // -------------------------------------------------------------------------------------------
  logic [NUM_FIELDS-1:0]                   changed;
  logic [NUM_FIELDS-1:0][    TC_SEG_W-1:0] code;
  logic [NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] len;

  for (genvar f = 0; f < NUM_FIELDS; f++) begin : gen_code
    localparam int unsigned Off = tc_field_off(FIELDS, f);
    localparam int unsigned Width = int'(FIELDS[f].width);
    localparam int unsigned DWidth = int'(FIELDS[f].dwidth);

    assign changed[f] = c_valid_q && !c_eq_q[f];

    if (FIELDS[f].delta) begin : gen_delta
      logic [     Width-1:0] delta;
      logic                  short_fits;
      logic [Width-DWidth:0] upper;

      assign delta = c_diff_q[f][Width-1:0];
      // Short when the bits from D-1 up are a sign extension: all zeros or all ones.
      assign upper = delta[Width-1:DWidth-1];
      assign short_fits = (upper == '0) || (upper == '1);

      always_comb begin
        code[f] = '0;
        len[f]  = '0;
        if (changed[f]) begin
          if (short_fits) begin
            code[f] = TC_SEG_W'({delta[DWidth-1:0], 1'b0});
            len[f]  = TC_SEG_LEN_W'(1 + DWidth);
          end else begin
            code[f] = TC_SEG_W'({c_rec_q[Off+:Width], 1'b1});
            len[f]  = TC_SEG_LEN_W'(1 + Width);
          end
        end
      end
    end else begin : gen_repeat
      always_comb begin
        code[f] = '0;
        len[f]  = '0;
        if (changed[f]) begin
          code[f] = TC_SEG_W'(c_rec_q[Off+:Width]);
          len[f]  = TC_SEG_LEN_W'(Width);
        end
      end
    end
  end

  // Record token length: a balanced tree of the field lengths, not a chain of adds.
  logic [TC_LEN_W-1:0] sum_l1  [SumLeaves/2];
  logic [TC_LEN_W-1:0] sum_l2  [SumLeaves/4];
  logic [TC_LEN_W-1:0] sum_l3  [SumLeaves/8];
  logic [TC_LEN_W-1:0] rec_len;

  function automatic logic [TC_LEN_W-1:0] leaf(logic [NUM_FIELDS-1:0][TC_SEG_LEN_W-1:0] lens,
                                               int unsigned idx);
    return (idx < NUM_FIELDS) ? TC_LEN_W'(lens[idx]) : '0;
  endfunction

  always_comb begin
    for (int unsigned idx = 0; idx < SumLeaves / 2; idx++) begin
      sum_l1[idx] = leaf(len, 2 * idx) + leaf(len, 2 * idx + 1);
    end
    for (int unsigned idx = 0; idx < SumLeaves / 4; idx++) begin
      sum_l2[idx] = sum_l1[2*idx] + sum_l1[2*idx+1];
    end
    for (int unsigned idx = 0; idx < SumLeaves / 8; idx++) begin
      sum_l3[idx] = sum_l2[2*idx] + sum_l2[2*idx+1];
    end
    rec_len = TC_LEN_W'(1 + NUM_FIELDS) + sum_l3[0] + sum_l3[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_o <= 1'b0;
      l_same_o  <= 1'b0;
      l_trig_o  <= 1'b0;
    end else begin
      l_valid_o <= c_valid_q;
      l_same_o  <= c_valid_q && (&c_eq_q);
      l_trig_o  <= c_trig_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l_time_o    <= c_time_q;
    l_full_o    <= c_full_q;
    l_changed_o <= changed;
    l_code_o    <= code;
    l_len_o     <= len;
    l_rec_len_o <= rec_len;
  end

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

  // A same record changes no field; an invalid cycle changes none; a valid record that is not
  // same changes at least one.
  a_same_no_change :
  assert property (l_same_o |-> l_changed_o == '0);
  a_invalid_no_change :
  assert property (!l_valid_o |-> l_changed_o == '0 && !l_same_o);
  a_change_iff_not_same :
  assert property (l_valid_o |-> (l_changed_o != '0) == !l_same_o);
  // The record token fits its bound.
  a_rec_len_bound :
  assert property (32'(l_rec_len_o) <= tc_rec_max(FIELDS, NUM_FIELDS));
  // The reference follows the valid records.
  a_ref_follows :
  assert property (valid_i |=> ref_q == $past(rec_i));
  a_ref_holds :
  assert property (!valid_i |=> $stable(ref_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
