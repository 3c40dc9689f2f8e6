// xtrig_status: status of the cross-trigger matrix: the common status bank for its four fault
// codes, the per-port event and merge counters, the per-output fired and merged counters, and
// the time of each port's first event since CLEAR.

module xtrig_status
  import cmn_pkg::*;
  import xtrig_pkg::*;
#(
    parameter int unsigned PORTS   = XT_PORTS,
    parameter int unsigned EXT_OUT = XT_EXT_OUT
) (
    input  logic                                    clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    clear_i,
    input  logic [XT_NUM_CODES-1:0]                 sticky_clr_i,
    input  logic [XT_NUM_CODES-1:0]                 fault_en_i,
    input  logic [XT_NUM_CODES-1:0]                 fault_i,
    input  logic [  CMN_TIME_W-1:0]                 time_i,
    input  logic [       PORTS-1:0]                 trig_ev_i,
    input  logic [       PORTS-1:0]                 fault_ev_i,
    input  logic [       PORTS-1:0][XT_MERGE_W-1:0] merged_i,
    input  logic [  XT_NUM_OUT-1:0]                 fired_i,
    // Slots of outputs that do not exist are not counted.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  XT_NUM_OUT-1:0][           1:0] out_merged_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [XT_NUM_CODES-1:0]                 sticky_o,
    output logic [XT_NUM_CODES-1:0][ CMN_EVT_W-1:0] fault_count_o,
    output logic                                    fv_valid_o,
    output logic [XT_NUM_CODES-1:0]                 fv_rec_o,
    output logic [  CMN_TIME_W-1:0]                 fv_time_o,
    output logic                                    fault_pin_o,
    output logic                                    any_o,
    output logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_trig_o,
    output logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_fault_o,
    output logic [       PORTS-1:0][ CMN_EVT_W-1:0] in_merged_o,
    output logic [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_fired_o,
    output logic [  XT_NUM_OUT-1:0][ CMN_EVT_W-1:0] out_merged_o,
    output logic [       PORTS-1:0]                 first_valid_o,
    output logic [       PORTS-1:0][CMN_TIME_W-1:0] first_time_o
);

  localparam int unsigned SumW = CMN_EVT_W + 1;
  localparam logic [CMN_EVT_W-1:0] CountMax = '1;

  // A 16-bit counter that saturates; CLEAR restarts it at this cycle's increment.
  function automatic logic [CMN_EVT_W-1:0] count_next(logic [CMN_EVT_W-1:0] count,
                                                      logic [XT_MERGE_W-1:0] incr, logic clear);
    logic [SumW-1:0] sum;
    sum = (clear ? '0 : SumW'(count)) + SumW'(incr);
    return sum[CMN_EVT_W] ? CountMax : sum[CMN_EVT_W-1:0];
  endfunction

  // -----------------------------------------------------------------------------------------
  // Fault codes: the common bank; the record of the first cycle is its fault vector.
  // -----------------------------------------------------------------------------------------
  logic [XT_NUM_CODES-1:0] fault_enabled;

  cmn_status_bank #(
      .NUM_CODES(XT_NUM_CODES),
      .rec_t    (logic [XT_NUM_CODES-1:0])
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fault_i      (fault_i),
      .evt_en_i     (fault_en_i),
      .pin_en_i     (fault_en_i),
      .rec_i        (fault_i & fault_en_i),
      .time_i       (time_i),
      .clear_i      (clear_i),
      .sticky_clr_i (sticky_clr_i),
      .fault_o      (fault_enabled),
      .any_o        (any_o),
      .sticky_o     (sticky_o),
      .count_o      (fault_count_o),
      .first_valid_o(fv_valid_o),
      .first_rec_o  (fv_rec_o),
      .first_time_o (fv_time_o),
      .fault_pin_o  (fault_pin_o)
  );

  // -----------------------------------------------------------------------------------------
  // Per-port counters and first-event times
  // -----------------------------------------------------------------------------------------
  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    logic [ CMN_EVT_W-1:0] trig_q;
    logic [ CMN_EVT_W-1:0] fault_q;
    logic [ CMN_EVT_W-1:0] merged_q;
    logic                  first_valid_q;
    logic [CMN_TIME_W-1:0] first_time_q;
    logic                  delivered;

    assign delivered = trig_ev_i[port] || fault_ev_i[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trig_q        <= '0;
        fault_q       <= '0;
        merged_q      <= '0;
        first_valid_q <= 1'b0;
        first_time_q  <= '0;
      end else begin
        trig_q   <= count_next(trig_q, XT_MERGE_W'(trig_ev_i[port]), clear_i);
        fault_q  <= count_next(fault_q, XT_MERGE_W'(fault_ev_i[port]), clear_i);
        merged_q <= count_next(merged_q, merged_i[port], clear_i);
        // An event in the cycle of a CLEAR is the first after it.
        if (delivered && (clear_i || !first_valid_q)) begin
          first_valid_q <= 1'b1;
          first_time_q  <= time_i;
        end else if (clear_i) begin
          first_valid_q <= 1'b0;
          first_time_q  <= '0;
        end
      end
    end

    assign in_trig_o[port]     = trig_q;
    assign in_fault_o[port]    = fault_q;
    assign in_merged_o[port]   = merged_q;
    assign first_valid_o[port] = first_valid_q;
    assign first_time_o[port]  = first_time_q;
  end

  // -----------------------------------------------------------------------------------------
  // Per-output counters, only for the outputs that exist
  // -----------------------------------------------------------------------------------------
  for (genvar out = 0; out < XT_NUM_OUT; out++) begin : gen_out
    if ((out < PORTS) || ((out >= XT_EXT_OUT_BASE) && (out < XT_EXT_OUT_BASE + EXT_OUT)))
    begin : gen_counters
      logic [CMN_EVT_W-1:0] fired_q;
      logic [CMN_EVT_W-1:0] merged_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fired_q  <= '0;
          merged_q <= '0;
        end else begin
          fired_q  <= count_next(fired_q, XT_MERGE_W'(fired_i[out]), clear_i);
          merged_q <= count_next(merged_q, XT_MERGE_W'(out_merged_i[out]), clear_i);
        end
      end

      assign out_fired_o[out]  = fired_q;
      assign out_merged_o[out] = merged_q;
    end else begin : gen_none
      assign out_fired_o[out]  = '0;
      assign out_merged_o[out] = '0;
    end
  end

  // The enabled vector is the bank's; the block reads only the sticky bits and the pin.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_enabled;
  assign unused_enabled = ^fault_enabled;
  // verilator lint_on UNUSEDSIGNAL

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

  // A first-event time is held until CLEAR; it is set by a delivered event.
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_asserts
    a_first_held :
    assert property (first_valid_o[port] && !clear_i |=> $stable(first_time_o[port]));
    a_first_set :
    assert property (trig_ev_i[port] || fault_ev_i[port] |=> first_valid_o[port]);
  end
  a_known :
  assert property (!$isunknown({clear_i, fault_i, trig_ev_i, fault_ev_i, fired_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
