// snap_status: fault status of the snapshot chain on the common status bank. Takes the fault
// events of the cycle (registered by the controller one cycle after they are decided) with
// their record and the enables registered with them, and drives trig_o after each enabled
// fault cycle and each software trigger.

module snap_status
  import cmn_pkg::*;
  import snap_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic       [SNAP_NUM_FAULTS-1:0]                fault_i,
    input  snap_viol_t                                      rec_i,
    // evt_en_i: the enables registered with the faults, those of the cycle that decided them;
    // pin_en_i: the enables of the active configuration of this cycle, for the pin.
    input  logic       [SNAP_NUM_FAULTS-1:0]                evt_en_i,
    input  logic       [SNAP_NUM_FAULTS-1:0]                pin_en_i,
    input  logic       [     CMN_TIME_W-1:0]                time_i,
    input  logic                                            clear_i,
    input  logic       [SNAP_NUM_FAULTS-1:0]                sticky_clr_i,
    input  logic                                            sw_trig_i,
    output logic                                            any_o,
    output logic       [SNAP_NUM_FAULTS-1:0]                sticky_o,
    output logic       [SNAP_NUM_FAULTS-1:0][CMN_EVT_W-1:0] count_o,
    output logic                                            first_valid_o,
    output snap_viol_t                                      first_rec_o,
    output logic       [     CMN_TIME_W-1:0]                first_time_o,
    output logic                                            fault_pin_o,
    output logic                                            trig_o
);

  // The enabled vector is in the bank; this unit does not use it.
  // verilator lint_off UNUSEDSIGNAL
  logic [SNAP_NUM_FAULTS-1:0] fault_enabled;
  // verilator lint_on UNUSEDSIGNAL

  cmn_status_bank #(
      .NUM_CODES(SNAP_NUM_FAULTS),
      .rec_t    (snap_viol_t)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_i),
      .evt_en_i     (evt_en_i),
      .pin_en_i     (pin_en_i),
      .rec_i        (rec_i),
      .time_i       (time_i),
      .clear_i      (clear_i),
      .sticky_clr_i (sticky_clr_i),
      .fault_o      (fault_enabled),
      .any_o        (any_o),
      .sticky_o     (sticky_o),
      .count_o      (count_o),
      .first_valid_o(first_valid_o),
      .first_rec_o  (first_rec_o),
      .first_time_o (first_time_o),
      .fault_pin_o  (fault_pin_o)
  );

  logic trig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= 1'b0;
    end else begin
      trig_q <= any_o || sw_trig_i;
    end
  end

  assign trig_o = trig_q;

endmodule
