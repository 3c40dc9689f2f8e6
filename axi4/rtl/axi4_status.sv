// axi4_status: W stage of the AXI4 checker bank. Registers the E-stage fault vector, the
// contexts and the capacity events, pulses trig_o, and keeps the fault status (sticky bits,
// counters, first-violation record with its time) and the capacity status on two common
// status banks.

module axi4_status
  import cmn_pkg::*;
  import axi4_pkg::*;
(
    input  logic                                          clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [AX_NUM_FAULTS-1:0]                fault_i,
    input  axi4_ctx_t  [   AX_NUM_CTX-1:0]                ctx_i,
    input  logic       [   AX_NUM_CAP-1:0]                cap_i,
    input  logic       [AX_NUM_FAULTS-1:0]                fault_en_i,
    input  logic       [   CMN_TIME_W-1:0]                time_i,
    input  logic                                          clear_i,
    input  logic       [AX_NUM_FAULTS-1:0]                sticky_clr_i,
    input  logic       [   AX_NUM_CAP-1:0]                cap_sticky_clr_i,
    input  logic                                          sw_trig_i,
    output logic                                          any_e_o,
    output logic                                          any_w_o,
    output logic                                          cap_any_w_o,
    output logic       [AX_NUM_FAULTS-1:0]                sticky_o,
    output logic       [AX_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count_o,
    output logic       [   AX_NUM_CAP-1:0]                cap_sticky_o,
    output logic       [   AX_NUM_CAP-1:0][CMN_EVT_W-1:0] cap_count_o,
    output logic                                          fv_valid_o,
    output axi4_viol_t                                    fv_o,
    output logic       [   CMN_TIME_W-1:0]                fv_time_o,
    output logic                                          trig_o,
    output logic                                          fault_o
);

  // -------------------------------------------------------------------------------------------
  // E/W registers: the enabled faults, the enables and the time of the E cycle travel together
  // -------------------------------------------------------------------------------------------
  logic      [AX_NUM_FAULTS-1:0] fault_e;
  logic      [AX_NUM_FAULTS-1:0] fault_w_q;
  logic      [AX_NUM_FAULTS-1:0] fault_en_w_q;
  logic      [   AX_NUM_CAP-1:0] cap_w_q;
  axi4_ctx_t [   AX_NUM_CTX-1:0] ctx_w_q;
  logic      [   CMN_TIME_W-1:0] time_w_q;
  logic                          trig_q;

  assign fault_e = fault_i & fault_en_i;
  assign any_e_o = |fault_e;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_w_q    <= '0;
      fault_en_w_q <= '0;
      cap_w_q      <= '0;
      trig_q       <= 1'b0;
    end else begin
      fault_w_q    <= fault_e;
      fault_en_w_q <= fault_en_i;
      cap_w_q      <= cap_i;
      trig_q       <= any_e_o || sw_trig_i;
    end
  end

  // Contexts and the time are data, used only with a fault bit.
  always_ff @(posedge clk_i) begin
    ctx_w_q  <= ctx_i;
    time_w_q <= time_i;
  end

  assign trig_o = trig_q;

  // -------------------------------------------------------------------------------------------
  // W: the cycle's lowest enabled code gives the record
  // -------------------------------------------------------------------------------------------
  axi4_viol_t rec;

  always_comb begin
    int unsigned code_sel;
    int unsigned ctx_sel;
    code_sel = 0;
    for (int code = AX_NUM_FAULTS - 1; code >= 0; code--) begin
      if (fault_w_q[code]) begin
        code_sel = code;
      end
    end
    ctx_sel     = axi4_code_ctx(code_sel);
    rec.code    = AX_CODE_W'(code_sel);
    rec.channel = 3'(axi4_code_channel(code_sel));
    rec.id      = ctx_w_q[ctx_sel].id;
    rec.addr    = ctx_w_q[ctx_sel].addr;
    rec.beat    = ctx_w_q[ctx_sel].beat;
  end

  logic [AX_NUM_FAULTS-1:0] fault_bank;

  cmn_status_bank #(
      .NUM_CODES(AX_NUM_FAULTS),
      .rec_t    (axi4_viol_t)
  ) u_fault_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_w_q),
      .evt_en_i     (fault_en_w_q),
      .pin_en_i     (fault_en_w_q),
      .rec_i        (rec),
      .time_i       (time_w_q),
      .clear_i      (clear_i),
      .sticky_clr_i (sticky_clr_i),
      .fault_o      (fault_bank),
      .any_o        (any_w_o),
      .sticky_o     (sticky_o),
      .count_o      (count_o),
      .first_valid_o(fv_valid_o),
      .first_rec_o  (fv_o),
      .first_time_o (fv_time_o),
      .fault_pin_o  (fault_o)
  );

  // Capacity events: always enabled, no record, no pin.
  logic [AX_NUM_CAP-1:0] cap_bank;
  logic                  cap_first_valid;
  logic                  cap_first_rec;
  logic [CMN_TIME_W-1:0] cap_first_time;
  logic                  cap_pin;

  cmn_status_bank #(
      .NUM_CODES(AX_NUM_CAP),
      .rec_t    (logic)
  ) u_cap_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (cap_w_q),
      .evt_en_i     ('1),
      .pin_en_i     ('1),
      .rec_i        (1'b0),
      .time_i       (time_w_q),
      .clear_i      (clear_i),
      .sticky_clr_i (cap_sticky_clr_i),
      .fault_o      (cap_bank),
      .any_o        (cap_any_w_o),
      .sticky_o     (cap_sticky_o),
      .count_o      (cap_count_o),
      .first_valid_o(cap_first_valid),
      .first_rec_o  (cap_first_rec),
      .first_time_o (cap_first_time),
      .fault_pin_o  (cap_pin)
  );

  // The capacity bank's record and pin are not used: a capacity event is not a fault.
  logic unused_cap;
  assign unused_cap = ^{cap_bank, cap_first_valid, cap_first_rec, cap_first_time, cap_pin,
                        fault_bank};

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

  // trig_o follows every E cycle with an enabled fault and every software trigger, and
  // nothing else; the record's code is set in its cycle's vector.
  a_trig_follows :
  assert property (any_e_o || sw_trig_i |=> trig_o);
  a_trig_cause :
  assert property (trig_o |-> $past(any_e_o || sw_trig_i));
  a_rec_code_set :
  assert property (any_w_o |-> fault_w_q[rec.code]);
  a_enabled_only :
  assert property ((fault_e & ~fault_en_i) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
