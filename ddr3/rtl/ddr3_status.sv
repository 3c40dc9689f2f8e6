// ddr3_status: fault status of the DDR3 command-timing checker on the common status bank:
// sticky bits, counters, the first-violation record with its nCK time, trig_o and the
// fault pin, all registered at the end of the E stage (the W stage).

module ddr3_status
  import cmn_pkg::*;
  import ddr3_pkg::*;
#(
    parameter int unsigned PHASES = DT_PHASES
) (
    input  logic                                          clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic       [DT_NUM_FAULTS-1:0]                fault_i,
    input  ddr3_viol_t                                    viol_i,
    // fault_en_i: the enables registered with the limits in D, the copy the rules gated the
    // cycle's faults with; pin_en_i: the enables of the active configuration of this cycle.
    input  logic       [DT_NUM_FAULTS-1:0]                fault_en_i,
    input  logic       [DT_NUM_FAULTS-1:0]                pin_en_i,
    // The nCK time wraps at 2**64 like the time base, so the top bits of time_i drop out.
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [   CMN_TIME_W-1:0]                time_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                          clear_i,
    input  logic       [DT_NUM_FAULTS-1:0]                sticky_clr_i,
    input  logic                                          sw_trig_i,
    output logic                                          any_o,
    output logic       [DT_NUM_FAULTS-1:0]                sticky_o,
    output logic       [DT_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count_o,
    output logic                                          fv_valid_o,
    output ddr3_viol_t                                    fv_o,
    output logic       [   CMN_TIME_W-1:0]                fv_time_o,
    output logic                                          trig_o,
    output logic                                          fault_o
);

  if (PHASES != 1 && PHASES != 2 && PHASES != 4) begin : gen_bad_phases
    $fatal(1, "ddr3_status: PHASES must be 1, 2 or 4");
  end

  localparam int unsigned PhaseShift = (PHASES == 4) ? 2 : ((PHASES == 2) ? 1 : 0);

  // nCK time of the violating slot: PHASES is a power of two, so time x PHASES + slot is a
  // shift and a concatenation, no adder.
  logic [CMN_TIME_W-1:0] nck_time;

  if (PhaseShift == 0) begin : gen_one_phase
    assign nck_time = time_i;
  end else begin : gen_phases
    assign nck_time = {time_i[CMN_TIME_W-PhaseShift-1:0], viol_i.slot[PhaseShift-1:0]};
  end

  logic [DT_NUM_FAULTS-1:0] fault_enabled;

  cmn_status_bank #(
      .NUM_CODES(DT_NUM_FAULTS),
      .rec_t    (ddr3_viol_t)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_i),
      .evt_en_i     (fault_en_i),
      .pin_en_i     (pin_en_i),
      .rec_i        (viol_i),
      .time_i       (nck_time),
      .clear_i      (clear_i),
      .sticky_clr_i (sticky_clr_i),
      .fault_o      (fault_enabled),
      .any_o        (any_o),
      .sticky_o     (sticky_o),
      .count_o      (count_o),
      .first_valid_o(fv_valid_o),
      .first_rec_o  (fv_o),
      .first_time_o (fv_time_o),
      .fault_pin_o  (fault_o)
  );

  // trig_o: W-stage pulse of every E cycle with an enabled fault, and of a software trigger.
  logic trig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= 1'b0;
    end else begin
      trig_q <= any_o || sw_trig_i;
    end
  end

  assign trig_o = trig_q;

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

  // Only enabled codes leave the bank; the record of a violation cycle carries a code that
  // is set in the cycle's vector, in a slot that exists.
  a_enabled_only :
  assert property ((fault_enabled & ~fault_en_i) == '0);
  a_viol_code_set :
  assert property (any_o |-> fault_i[viol_i.code]);
  a_viol_slot_exists :
  assert property (any_o |-> 32'(viol_i.slot) < PHASES);
  a_trig_follows :
  assert property (any_o || sw_trig_i |=> trig_o);
  a_trig_cause :
  assert property (trig_o |-> $past(any_o || sw_trig_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
