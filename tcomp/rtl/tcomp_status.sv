// tcomp_status: status events of the trace compressor on the common status bank (ROOM_STOP,
// PACK_OVERFLOW): enables, sticky bits, counters, the first-event record, the fault pin and
// the trig_o pulse.

module tcomp_status
  import cmn_pkg::*;
  import tcomp_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic          [TC_NUM_EVENTS-1:0]                event_i,
    input  logic          [TC_NUM_EVENTS-1:0]                en_i,
    input  logic          [     TC_CNT_W-1:0]                words_i,
    input  logic          [   CMN_TIME_W-1:0]                time_i,
    input  logic                                             clear_i,
    input  logic          [TC_NUM_EVENTS-1:0]                sticky_clr_i,
    input  logic                                             sw_trig_i,
    output logic          [TC_NUM_EVENTS-1:0]                sticky_o,
    output logic          [TC_NUM_EVENTS-1:0][CMN_EVT_W-1:0] count_o,
    output logic                                             first_valid_o,
    output tc_event_rec_t                                    first_rec_o,
    output logic          [   CMN_TIME_W-1:0]                first_time_o,
    output logic                                             any_o,
    output logic                                             fault_pin_o,
    output logic                                             trig_o
);

  logic          [TC_NUM_EVENTS-1:0] enabled;
  tc_event_rec_t                     rec;

  always_comb begin
    rec.events = event_i & en_i;
    rec.words  = words_i;
  end

  cmn_status_bank #(
      .NUM_CODES(TC_NUM_EVENTS),
      .rec_t    (tc_event_rec_t)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (event_i),
      .evt_en_i     (en_i),
      .pin_en_i     (en_i),
      .rec_i        (rec),
      .time_i       (time_i),
      .clear_i      (clear_i),
      .sticky_clr_i (sticky_clr_i),
      .fault_o      (enabled),
      .any_o        (any_o),
      .sticky_o     (sticky_o),
      .count_o      (count_o),
      .first_valid_o(first_valid_o),
      .first_rec_o  (first_rec_o),
      .first_time_o (first_time_o),
      .fault_pin_o  (fault_pin_o)
  );

  // trig_o: the cycle after an enabled event, and after a SW_TRIGGER command.
  logic trig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= 1'b0;
    end else begin
      trig_q <= (|enabled) || sw_trig_i;
    end
  end

  assign trig_o = trig_q;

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
  default disable iff (!rst_ni || !rst_seen); a_trig_pulse :
  assert property (((|enabled) || sw_trig_i) |=> trig_o);
  a_trig_cause :
  assert property (trig_o |-> $past((|enabled) || sw_trig_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
