// sp_trace_buf: capture control of the trace ring (IDLE/PRE/POST/DONE), pre-trigger window,
// capture modes, record timestamps from the time base, and readout. One record per E cycle, no back-pressure:
// the record is assembled in E, captured straight into the RAM input flops and written in W.

module sp_trace_buf
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter bit          AUTO_ARM    = SP_AUTO_ARM
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The record keeps the combined window bit only: not its request and response halves, nor
    // ext_trig, which reaches the record through the fire mark.
    input  tap_t                            tap_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [SP_NUM_FAULTS-1:0] fault_i,
    input  logic                            fire_i,
    input  logic        [   SP_STAGE_W-1:0] stage_i,
    // verilator lint_off UNUSEDSIGNAL
    // A record keeps the low SP_TS_W bits of the time; software rebuilds the rest.
    input  logic        [    SP_TIME_W-1:0] ts_i,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // The buffer reads only the pre-trigger count and the capture mode of the configuration.
    input  cfg_t                            cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            arm_i,
    input  logic                            disarm_i,
    output logic                            eval_o,
    output buf_status_t                     status_o,
    output logic                            done_o,
    input  logic                            rd_req_i,
    // verilator lint_off UNUSEDSIGNAL
    // Record indices are below TRACE_DEPTH; the upper bits of the 16-bit index are not needed.
    input  logic        [     SP_POS_W-1:0] rd_index_i,
    // verilator lint_on UNUSEDSIGNAL
    output rec_t                            rd_data_o
);

  localparam int unsigned PtrW = $clog2(TRACE_DEPTH);
  localparam int unsigned CountW = SP_POS_W;  // counts reach TRACE_DEPTH itself
  localparam logic [CountW-1:0] DepthCount = CountW'(TRACE_DEPTH);
  localparam logic [PtrW-1:0] LastPos = PtrW'(TRACE_DEPTH - 1);

  localparam bit DepthLegal = (TRACE_DEPTH >= 16) && (TRACE_DEPTH <= 32768)
                              && ((TRACE_DEPTH & (TRACE_DEPTH - 1)) == 0);

  if (!DepthLegal) begin : gen_bad_depth
    $fatal(1, "sp_trace_buf: TRACE_DEPTH must be a power of two from 16 to 32768");
  end
  if ($bits(rec_t) != SP_REC_W) begin : gen_bad_record
    $fatal(1, "sp_trace_buf: rec_t must be SP_REC_W bits");
  end

  // -------------------------------------------------------------------------------------------
  // Capture state
  // -------------------------------------------------------------------------------------------
  capture_state_e state_q;
  capture_state_e state_d;
  logic           armed;  // PRE or POST: the ring is being written
  logic           eval;
  logic           qualify;
  logic           cap_we;  // this E cycle's record is written
  logic           first_fire;
  logic           post_write;
  logic           post_last;

  assign armed  = (state_q == CAP_PRE) || (state_q == CAP_POST);
  // The command cycle of ARM or DISARM is neither captured nor evaluated.
  assign eval   = armed && !arm_i && !disarm_i;
  assign eval_o = eval;

  // Capture-mode qualification uses the tap flops and the fault vector only; the late fire
  // joins at the final OR, because a fire cycle is written whatever the mode.
  always_comb begin
    unique case (cfg_i.capture_mode)
      CAPMODE_ACTIVE: qualify = tap_i.req || tap_i.rvalid || (|fault_i);
      CAPMODE_WINDOW: qualify = tap_i.win || (|fault_i);
      // Reserved is rejected at commit; should it appear, nothing is lost.
      CAPMODE_ALL, CAPMODE_RSVD: qualify = 1'b1;
    endcase
  end

  // The fire arrives last in the E cycle (after the comparators), so every control term is
  // formed from flops and early inputs first and the fire only joins at the final gate.
  logic cap_early;  // written whatever the fire: the cycle qualifies
  logic done_early;  // DONE is entered whatever the fire
  logic done_on_fire;  // DONE is entered if this cycle fires

  assign cap_early  = eval && qualify;
  assign cap_we     = cap_early || (eval && fire_i);
  assign first_fire = eval && fire_i && (state_q == CAP_PRE);
  assign post_write = cap_we && (state_q == CAP_POST);

  // -------------------------------------------------------------------------------------------
  // Ring position and status. Every candidate next value is computed from flops in parallel;
  // cap_we and first_fire (which carry fire_i) only select among them in front of the flops.
  // -------------------------------------------------------------------------------------------
  logic [    PtrW-1:0] wptr_q;
  logic [    PtrW-1:0] wptr_d;
  logic [    PtrW-1:0] wptr_inc;
  logic                wptr_last;
  logic                full_q;  // TRACE_DEPTH records or more written since ARM
  logic                full_d;
  logic [  CountW-1:0] valid_count;  // records in the ring since ARM
  logic [    PtrW-1:0] oldest;  // position of the oldest of them
  logic                triggered_q;
  logic                triggered_d;
  logic [    PtrW-1:0] trig_index_q;
  logic [    PtrW-1:0] trig_index_d;
  logic [    PtrW-1:0] post_left_q;  // post-trigger records still to write in POST
  logic [    PtrW-1:0] post_left_d;
  logic [SP_POS_W-1:0] pre_records;  // P = max(pre_count, 1), at most TRACE_DEPTH
  logic [    PtrW-1:0] post_records;  // TRACE_DEPTH - P
  logic                post_none;  // P = TRACE_DEPTH: the trigger record is the newest

  assign wptr_inc    = wptr_q + 1'b1;
  assign wptr_last   = (wptr_q == LastPos);
  assign post_last   = (post_left_q == PtrW'(1));

  // The ring fills from position 0, so the count and the oldest position follow from the write
  // pointer: before the ring is full, wptr_q records from position 0; once full, all of them,
  // the oldest being the next one to be overwritten.
  assign valid_count = full_q ? DepthCount : CountW'(wptr_q);
  assign oldest      = full_q ? wptr_q : '0;

  always_comb begin
    if (cfg_i.pre_count == '0) begin
      pre_records = SP_POS_W'(1);
    end else if (32'(cfg_i.pre_count) >= TRACE_DEPTH) begin
      pre_records = SP_POS_W'(TRACE_DEPTH);
    end else begin
      pre_records = cfg_i.pre_count;
    end
  end
  assign post_records = PtrW'(SP_POS_W'(TRACE_DEPTH) - pre_records);
  assign post_none = (32'(pre_records) == TRACE_DEPTH);

  // DISARM stops an armed buffer; the last post-trigger record and a first fire with
  // P = TRACE_DEPTH stop it by themselves. DISARM in IDLE or DONE signals nothing.
  assign done_early = (!arm_i && disarm_i && armed)
                      || (cap_early && (state_q == CAP_POST) && post_last);
  assign done_on_fire = eval && (((state_q == CAP_POST) && post_last)
                                 || ((state_q == CAP_PRE) && post_none));
  assign done_o = done_early || (fire_i && done_on_fire);

  always_comb begin
    state_d      = state_q;
    wptr_d       = wptr_q;
    full_d       = full_q;
    triggered_d  = triggered_q;
    trig_index_d = trig_index_q;
    post_left_d  = post_left_q;

    if (arm_i) begin
      // ARM from any state restarts the window; it wins over a DISARM in the same cycle.
      state_d      = CAP_PRE;
      wptr_d       = '0;
      full_d       = 1'b0;
      triggered_d  = 1'b0;
      trig_index_d = '0;
    end else if (disarm_i) begin
      if (armed) begin
        state_d = CAP_DONE;
      end
    end else begin
      if (cap_we) begin
        wptr_d = wptr_inc;
        full_d = full_q || wptr_last;
      end
      if (first_fire) begin
        triggered_d  = 1'b1;
        // The trigger record's index: its position while the ring is not full, else the
        // newest of a full ring.
        trig_index_d = full_q ? LastPos : wptr_q;
        post_left_d  = post_records;
        if (post_none) begin
          state_d = CAP_DONE;
        end else begin
          state_d = CAP_POST;
        end
      end
      if (post_write) begin
        post_left_d = post_left_q - 1'b1;
        // A write into a full ring drops the oldest record, so the trigger moves one closer.
        if (full_q) begin
          trig_index_d = trig_index_q - 1'b1;
        end
        if (post_last) begin
          state_d = CAP_DONE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= AUTO_ARM ? CAP_PRE : CAP_IDLE;
      wptr_q       <= '0;
      full_q       <= 1'b0;
      triggered_q  <= 1'b0;
      trig_index_q <= '0;
      post_left_q  <= '0;
    end else begin
      state_q      <= state_d;
      wptr_q       <= wptr_d;
      full_q       <= full_d;
      triggered_q  <= triggered_d;
      trig_index_q <= trig_index_d;
      post_left_q  <= post_left_d;
    end
  end

  always_comb begin
    status_o             = '0;
    status_o.state       = state_q;
    status_o.valid_count = valid_count;
    status_o.oldest      = SP_POS_W'(oldest);
    status_o.wptr        = SP_POS_W'(wptr_q);
    status_o.trig_index  = SP_POS_W'(trig_index_q);
    status_o.triggered   = triggered_q;
  end

  // -------------------------------------------------------------------------------------------
  // Record assembly and the RAM input flops
  // -------------------------------------------------------------------------------------------
  rec_t rec;

  always_comb begin
    rec        = '0;
    // The time of the E cycle, from the block's time base: ARM does not clear it, so records of
    // successive captures stay comparable.
    rec.ts     = ts_i[SP_TS_W-1:0];
    rec.win    = tap_i.win;
    rec.stage  = stage_i;
    rec.trig   = fire_i;
    rec.fault  = fault_i;
    rec.rsp_id = tap_i.rsp_id;
    rec.rdata  = tap_i.rdata;
    rec.id     = tap_i.id;
    rec.wdata  = tap_i.wdata;
    rec.addr   = tap_i.addr;
    rec.rvalid = tap_i.rvalid;
    rec.gnt    = tap_i.gnt;
    rec.we     = tap_i.we;
    rec.req    = tap_i.req;
  end

  // Capture writes and readout reads share one RAM port and never meet on it. A write needs
  // eval, so PRE or POST; a read is taken only in IDLE or DONE. The slave refuses a trace read
  // whose S1 cycle sees PRE or POST, and ARM acts in its own S1 cycle with eval low. So a read
  // accepted before ARM reaches the RAM input flops at the end of its S1 cycle, at the
  // latest the cycle before ARM, and clocks the macro at the latest at the end of ARM's command
  // cycle; the first capture write reaches the input flops at the end of the first E cycle
  // after ARM and clocks the macro one cycle later. A read request in PRE or POST breaks that
  // contract: it is dropped, so capture loses nothing, and an assertion flags it.
  logic                rd_en;
  logic [    PtrW-1:0] rd_pos;
  logic                ram_en_q;
  logic                ram_we_q;
  logic [    PtrW-1:0] ram_addr_q;
  logic [SP_REC_W-1:0] ram_wdata_q;
  logic [SP_REC_W-1:0] ram_rdata;

  assign rd_en  = rd_req_i && !armed;
  assign rd_pos = oldest + rd_index_i[PtrW-1:0];

  // The RAM's inputs are flops: the access enables are control state, address and record are
  // loaded every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= cap_we || rd_en;
      ram_we_q <= cap_we;
    end
  end

  // The address follows the state, not the late write enable: PRE and POST address the write
  // pointer, IDLE and DONE the readout position.
  always_ff @(posedge clk_i) begin
    ram_addr_q  <= armed ? wptr_q : rd_pos;
    ram_wdata_q <= rec;
  end

  sp_trace_ram #(
      .WIDTH(SP_REC_W),
      .DEPTH(TRACE_DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // Read data is valid two cycles after rd_req_i (input flops, then the RAM's one cycle) and
  // holds until the next read.
  assign rd_data_o = rec_t'(ram_rdata);

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q));
  // IDLE is left by ARM only and never re-entered.
  a_idle_not_reentered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != CAP_IDLE) |=>
      (state_q != CAP_IDLE));
  if (AUTO_ARM) begin : gen_auto_arm_asserts
    a_no_idle_with_auto_arm :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != CAP_IDLE);
  end
  // ARM from any state restarts an empty window in PRE.
  a_arm_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_i |=>
      (state_q == CAP_PRE) && (wptr_q == '0) && (valid_count == '0) && !triggered_q && !full_q);
  // A fire outside evaluation changes nothing of the window.
  a_fire_outside_eval_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fire_i && !eval && !arm_i) |=> $stable(
      triggered_q
  ) && $stable(
      wptr_q
  ) && $stable(
      trig_index_q
  ));

  // The ring is full only once the write pointer has wrapped: a full ring was last written at
  // its last position or later, so a full flag right after ARM would be a stale one.
  a_full_after_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!full_q && !arm_i && cap_we
      && !wptr_last) |=> !full_q);
  // One record per written cycle, none otherwise.
  a_wptr_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !arm_i |=> (wptr_q == ($past(
      cap_we
  ) ? $past(
      wptr_inc
  ) : $past(
      wptr_q
  ))));
  a_trig_index_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      triggered_q |-> (CountW'(trig_index_q) < valid_count));
  // Right after the first fire its record is the newest valid one.
  a_trigger_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_fire |=>
      triggered_q && (CountW'(trig_index_q) + 1'b1 == valid_count));
  a_post_has_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == CAP_POST) |-> triggered_q);

  // In POST at least one post-trigger record remains, and the trigger record, the records
  // after it and those still to go fit the ring (the window keeps P >= 1 before the trigger).
  a_post_left_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == CAP_POST) |->
      (post_left_q != '0));
  a_post_left_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == CAP_POST) |->
      ((32'(valid_count) - 32'(trig_index_q) + 32'(post_left_q)) <= TRACE_DEPTH));

  // The slave never asks for a trace read while capture runs (it refuses them), so a read and
  // a capture write never want the single port in the same cycle.
  a_no_read_when_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> !armed);
  // The record carries the low bits of its E cycle's time, and the RAM input flops take the
  // record of that cycle.
  a_record_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec.ts == ts_i[SP_TS_W-1:0]);
  a_record_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> ram_wdata_q == $past(rec));

  // done_o marks exactly the entries into DONE.
  a_done_is_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o == ((state_d == CAP_DONE) && (state_q != CAP_DONE)));
  a_done_enters_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> (state_q == CAP_DONE));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
