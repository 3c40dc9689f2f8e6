// cmn_status_bank: the fault status an instrument keeps for software: sticky bits (W1C),
// 16-bit saturating counters, the first-violation record with its 64-bit time, and the pin.
// Two enable inputs: evt_en_i gates the faults (the enables of the cycle that decided them),
// pin_en_i masks the sticky bits onto fault_pin_o (the block's active configuration).

module cmn_status_bank
  import cmn_pkg::*;
#(
    parameter int unsigned NUM_CODES = 8,
    parameter type rec_t = logic [7:0]
) (
    input  logic                                 clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [ NUM_CODES-1:0]                fault_i,
    input  logic [ NUM_CODES-1:0]                evt_en_i,
    input  logic [ NUM_CODES-1:0]                pin_en_i,
    input  rec_t                                 rec_i,
    input  logic [CMN_TIME_W-1:0]                time_i,
    input  logic                                 clear_i,
    input  logic [ NUM_CODES-1:0]                sticky_clr_i,
    output logic [ NUM_CODES-1:0]                fault_o,
    output logic                                 any_o,
    output logic [ NUM_CODES-1:0]                sticky_o,
    output logic [ NUM_CODES-1:0][CMN_EVT_W-1:0] count_o,
    output logic                                 first_valid_o,
    output rec_t                                 first_rec_o,
    output logic [CMN_TIME_W-1:0]                first_time_o,
    output logic                                 fault_pin_o
);

  if (NUM_CODES < 1) begin : gen_bad_codes
    $fatal(1, "cmn_status_bank: NUM_CODES must be at least 1");
  end

  localparam logic [CMN_EVT_W-1:0] CountMax = '1;

  // A fault of a code disabled in evt_en_i keeps nothing: it sets no bit, counts nothing and
  // records nothing. evt_en_i is the copy of the enables the fault was decided under
  // (registered with it when the fault comes from an earlier stage), so that a COMMIT landing
  // between the two stages cannot drop a fault that was enabled when it was decided.
  assign fault_o = fault_i & evt_en_i;
  assign any_o   = |fault_o;

  // -----------------------------------------------------------------------------------------
  // Sticky bits and counters: a fault in the cycle of a clear is kept (set wins over clear).
  // -----------------------------------------------------------------------------------------
  logic [NUM_CODES-1:0]                sticky_q;
  logic [NUM_CODES-1:0]                sticky_d;
  logic [NUM_CODES-1:0]                sticky_clr;
  logic [NUM_CODES-1:0][CMN_EVT_W-1:0] count_q;
  logic [NUM_CODES-1:0][CMN_EVT_W-1:0] count_d;

  assign sticky_clr = clear_i ? '1 : sticky_clr_i;
  assign sticky_d   = (sticky_q & ~sticky_clr) | fault_o;

  // The increment runs in parallel with the checks; the fault bit only selects it.
  always_comb begin
    for (int code = 0; code < NUM_CODES; code++) begin
      count_d[code] = clear_i ? '0 : count_q[code];
      if (fault_o[code] && (clear_i || (count_q[code] != CountMax))) begin
        count_d[code] = clear_i ? CMN_EVT_W'(1) : count_q[code] + CMN_EVT_W'(1);
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // First-violation record: the record and time of this cycle are ready before the fault
  // vector; the vector only enables the load.
  // -----------------------------------------------------------------------------------------
  logic                  first_valid_q;
  rec_t                  first_rec_q;
  logic [CMN_TIME_W-1:0] first_time_q;
  logic                  first_load;

  assign first_load = any_o && (clear_i || !first_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q      <= '0;
      count_q       <= '0;
      first_valid_q <= 1'b0;
      first_rec_q   <= '0;
      first_time_q  <= '0;
      fault_pin_o   <= 1'b0;
    end else begin
      sticky_q    <= sticky_d;
      count_q     <= count_d;
      fault_pin_o <= |(sticky_d & pin_en_i);
      if (first_load) begin
        first_valid_q <= 1'b1;
        first_rec_q   <= rec_i;
        first_time_q  <= time_i;
      end else if (clear_i) begin
        first_valid_q <= 1'b0;
        first_rec_q   <= '0;
        first_time_q  <= '0;
      end
    end
  end

  assign sticky_o      = sticky_q;
  assign count_o       = count_q;
  assign first_valid_o = first_valid_q;
  assign first_rec_o   = first_rec_q;
  assign first_time_o  = first_time_q;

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

  // Sticky bits: a fault sets its bit; a bit rises only by a fault; it falls only by a clear.
  a_sticky_set :
  assert property (1'b1 |=> (($past(fault_o) & ~sticky_q) == '0));
  a_sticky_rise_needs_fault :
  assert property (1'b1 |=> ((sticky_q & ~$past(sticky_q) & ~$past(fault_o)) == '0));
  a_sticky_fall_needs_clear :
  assert property (1'b1 |=> ((~sticky_q & $past(sticky_q) & ~$past(sticky_clr)) == '0));

  for (genvar code = 0; code < NUM_CODES; code++) begin : gen_count_asserts
    a_count_no_wrap :
    assert property (!clear_i && (count_q[code] == CountMax) |=> count_q[code] == CountMax);
    a_count_hold :
    assert property (!clear_i && !fault_o[code] |=> $stable(count_q[code]));
    a_count_up :
    assert property (!clear_i && fault_o[code] && (count_q[code] != CountMax) |=>
                     count_q[code] == $past(
        count_q[code]
    ) + CMN_EVT_W'(1));
    a_count_clear :
    assert property (clear_i |=> count_q[code] == CMN_EVT_W'($past(fault_o[code])));
  end

  // The record: valid once a fault has been seen, held until a clear, taken from its cycle.
  a_first_valid_after_fault :
  assert property (any_o |=> first_valid_q);
  a_first_held :
  assert property (first_valid_q && !clear_i |=> $stable(first_rec_q) && $stable(first_time_q));
  a_first_captures :
  assert property (first_load |=> first_rec_q == $past(rec_i) && first_time_q == $past(time_i));
  a_first_empty_zero :
  assert property (!first_valid_q |-> first_time_q == '0);
  a_pin_matches :
  assert property (1'b1 |=> fault_pin_o == |(sticky_q & $past(pin_en_i)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
