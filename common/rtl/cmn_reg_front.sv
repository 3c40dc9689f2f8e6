// cmn_reg_front: register port front end of an instrument. Request flops and a grant flop
// (S0), the S1 hand-off to the block's decode, the read pipeline with a RAM path (S2, S3)
// and fixed read latency 4, the slave error log and the interrupt enable/pending registers.

module cmn_reg_front
  import cmn_pkg::*;
#(
    parameter int unsigned ADDR_W = CMN_ADDR_W,
    parameter int unsigned DATA_W = CMN_DATA_W,
    parameter int unsigned ID_W = CMN_ID_W,
    parameter int unsigned NUM_IRQ = 5,
    parameter int unsigned IRQ_SLAVE_ERROR = 4,
    parameter int unsigned RAM_WORDS = 4,
    localparam int unsigned WordW = (RAM_WORDS > 1) ? $clog2(RAM_WORDS) : 1,
    parameter type slv_req_t = cmn_pkg::cmn_slv_req_t,
    parameter type slv_rsp_t = cmn_pkg::cmn_slv_rsp_t
) (
    input  logic                             clk_i,
    // The assertions sample rst_ni in their disable iff; that is no synchronous use in logic.
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  slv_req_t                         slv_req_i,
    output logic                             slv_gnt_o,
    output slv_rsp_t                         slv_rsp_o,
    output logic                             s1_read_o,
    output logic                             s1_write_o,
    output logic      [          ADDR_W-1:0] s1_addr_o,
    output logic      [          DATA_W-1:0] s1_wdata_o,
    input  logic      [          DATA_W-1:0] rd_value_a_i,
    input  logic      [          DATA_W-1:0] rd_value_b_i,
    input  logic                             rd_sel_b_i,
    input  cmn_serr_e                        rd_cause_i,
    input  logic                             rd_ram_i,
    input  logic      [           WordW-1:0] rd_word_i,
    input  logic      [RAM_WORDS*DATA_W-1:0] ram_rdata_i,
    input  cmn_serr_e                        wr_cause_i,
    input  logic      [      CMN_TIME_W-1:0] time_i,
    input  logic                             clear_i,
    input  logic      [         NUM_IRQ-1:0] irq_event_i,
    input  logic                             irq_enable_we_i,
    input  logic                             irq_pending_we_i,
    output logic                             serr_event_o,
    output cmn_serr_e                        serr_cause_o,
    output logic      [          ADDR_W-1:0] serr_addr_o,
    output logic      [      CMN_TIME_W-1:0] serr_time_o,
    output logic      [       CMN_EVT_W-1:0] serr_count_o,
    output logic      [         NUM_IRQ-1:0] irq_enable_o,
    output logic      [         NUM_IRQ-1:0] irq_pending_o,
    output logic                             irq_o
);

  // -----------------------------------------------------------------------------------------
  // Elaboration checks
  // -----------------------------------------------------------------------------------------
  if ($bits(slv_req_i.addr) != ADDR_W || ADDR_W > 32 || ADDR_W < 2) begin : gen_bad_addr
    $fatal(1, "cmn_reg_front: slv_req_t addr must be ADDR_W bits, 2 to 32");
  end
  if ($bits(slv_req_i.wdata) != DATA_W || $bits(slv_rsp_o.rdata) != DATA_W) begin : gen_bad_data
    $fatal(1, "cmn_reg_front: slv_req_t wdata and slv_rsp_t rdata must be DATA_W bits");
  end
  if ($bits(slv_req_i.id) != ID_W || $bits(slv_rsp_o.id) != ID_W) begin : gen_bad_id
    $fatal(1, "cmn_reg_front: slv_req_t and slv_rsp_t id must be ID_W bits");
  end
  if (NUM_IRQ < 1 || NUM_IRQ > DATA_W || IRQ_SLAVE_ERROR >= NUM_IRQ) begin : gen_bad_irq
    $fatal(1, "cmn_reg_front: NUM_IRQ must be 1 to DATA_W and IRQ_SLAVE_ERROR below it");
  end
  if (RAM_WORDS < 1 || (RAM_WORDS & (RAM_WORDS - 1)) != 0) begin : gen_bad_ram_words
    $fatal(1, "cmn_reg_front: RAM_WORDS must be a power of two");
  end

  localparam logic [CMN_EVT_W-1:0] CountMax = '1;

  // -----------------------------------------------------------------------------------------
  // S0: grant and request flops. The grant only masks the cycles of reset: the front end
  // takes one request per cycle and never back-pressures.
  // -----------------------------------------------------------------------------------------
  logic              gnt_q;
  logic              s1_valid_q;
  logic              s1_we_q;
  logic [ADDR_W-1:0] s1_addr_q;
  logic [DATA_W-1:0] s1_wdata_q;
  logic [  ID_W-1:0] s1_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q      <= 1'b0;
      s1_valid_q <= 1'b0;
    end else begin
      gnt_q      <= 1'b1;
      s1_valid_q <= slv_req_i.req & gnt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_we_q    <= slv_req_i.we;
    s1_addr_q  <= slv_req_i.addr;
    s1_wdata_q <= slv_req_i.wdata;
    s1_id_q    <= slv_req_i.id;
  end

  assign slv_gnt_o  = gnt_q;
  assign s1_read_o  = s1_valid_q & ~s1_we_q;
  assign s1_write_o = s1_valid_q & s1_we_q;
  assign s1_addr_o  = s1_addr_q;
  assign s1_wdata_o = s1_wdata_q;

  // -----------------------------------------------------------------------------------------
  // S1: the block's decode comes back; one error cause at most per request
  // -----------------------------------------------------------------------------------------
  cmn_serr_e s1_cause;
  logic      s1_error;
  logic      rd_err;

  assign rd_err = rd_cause_i != CMN_SERR_NONE;
  assign s1_cause = s1_read_o ? rd_cause_i : (s1_write_o ? wr_cause_i : CMN_SERR_NONE);
  assign s1_error = s1_cause != CMN_SERR_NONE;
  assign serr_event_o = s1_error;

  // Slave error log: first cause, address and time since reset or CLEAR; an error in the
  // cycle of a CLEAR is logged after it.
  cmn_serr_e                  serr_cause_q;
  logic      [    ADDR_W-1:0] serr_addr_q;
  logic      [CMN_TIME_W-1:0] serr_time_q;
  logic      [ CMN_EVT_W-1:0] serr_count_q;
  logic                       serr_first;

  assign serr_first = s1_error && (clear_i || serr_cause_q == CMN_SERR_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serr_cause_q <= CMN_SERR_NONE;
      serr_addr_q  <= '0;
      serr_time_q  <= '0;
      serr_count_q <= '0;
    end else begin
      if (serr_first) begin
        serr_cause_q <= s1_cause;
        serr_addr_q  <= s1_addr_q;
        serr_time_q  <= time_i;
      end else if (clear_i) begin
        serr_cause_q <= CMN_SERR_NONE;
        serr_addr_q  <= '0;
        serr_time_q  <= '0;
      end
      if (clear_i) begin
        serr_count_q <= CMN_EVT_W'(s1_error);
      end else if (s1_error && serr_count_q != CountMax) begin
        serr_count_q <= serr_count_q + CMN_EVT_W'(1);
      end
    end
  end

  assign serr_cause_o = serr_cause_q;
  assign serr_addr_o  = serr_addr_q;
  assign serr_time_o  = serr_time_q;
  assign serr_count_o = serr_count_q;

  // -----------------------------------------------------------------------------------------
  // Interrupts: an event in the cycle of a W1C keeps its pending bit set
  // -----------------------------------------------------------------------------------------
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_pending_clr;
  logic [NUM_IRQ-1:0] irq_pending_d;
  logic [NUM_IRQ-1:0] irq_enable_d;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_IRQ-1:0] irq_pending_q;
  logic               irq_q;

  always_comb begin
    irq_event = irq_event_i;
    irq_event[IRQ_SLAVE_ERROR] = irq_event_i[IRQ_SLAVE_ERROR] | s1_error;
  end

  assign irq_pending_clr = (s1_write_o && irq_pending_we_i) ? s1_wdata_q[NUM_IRQ-1:0] : '0;
  assign irq_pending_d = (irq_pending_q & ~irq_pending_clr) | irq_event;
  assign irq_enable_d = (s1_write_o && irq_enable_we_i) ? s1_wdata_q[NUM_IRQ-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q  <= '0;
      irq_pending_q <= '0;
      irq_q         <= 1'b0;
    end else begin
      irq_enable_q  <= irq_enable_d;
      irq_pending_q <= irq_pending_d;
      irq_q         <= |(irq_pending_d & irq_enable_d);
    end
  end

  assign irq_enable_o  = irq_enable_q;
  assign irq_pending_o = irq_pending_q;
  assign irq_o         = irq_q;

  // -----------------------------------------------------------------------------------------
  // S2 and S3: the value halves are selected in S2, the RAM word in S3
  // -----------------------------------------------------------------------------------------
  logic              s2_valid_q;
  logic [  ID_W-1:0] s2_id_q;
  logic              s2_err_q;
  logic              s2_ram_q;
  logic [ WordW-1:0] s2_word_q;
  logic              s2_sel_b_q;
  logic [DATA_W-1:0] s2_value_a_q;
  logic [DATA_W-1:0] s2_value_b_q;
  logic [DATA_W-1:0] s2_value;
  logic              s3_valid_q;
  logic [  ID_W-1:0] s3_id_q;
  logic              s3_err_q;
  logic              s3_ram_q;
  logic [ WordW-1:0] s3_word_q;
  logic [DATA_W-1:0] s3_value_q;

  // A reset drops reads in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_read_o;
      s3_valid_q <= s2_valid_q;
    end
  end

  // An error read carries neither a value nor a RAM word.
  always_ff @(posedge clk_i) begin
    s2_id_q      <= s1_id_q;
    s2_err_q     <= rd_err;
    s2_ram_q     <= rd_ram_i && !rd_err;
    s2_word_q    <= rd_word_i;
    s2_sel_b_q   <= rd_sel_b_i;
    s2_value_a_q <= rd_err ? '0 : rd_value_a_i;
    s2_value_b_q <= rd_err ? '0 : rd_value_b_i;
    s3_id_q      <= s2_id_q;
    s3_err_q     <= s2_err_q;
    s3_ram_q     <= s2_ram_q;
    s3_word_q    <= s2_word_q;
    s3_value_q   <= s2_value;
  end

  assign s2_value = s2_sel_b_q ? s2_value_b_q : s2_value_a_q;

  logic     [RAM_WORDS-1:0][DATA_W-1:0] ram_words;
  slv_rsp_t                             rsp_d;
  slv_rsp_t                             rsp_q;

  assign ram_words = ram_rdata_i;

  // Response fields are zero whenever rvalid is low, and rdata is zero on an error.
  always_comb begin
    rsp_d = '0;
    if (s3_valid_q) begin
      rsp_d.rvalid = 1'b1;
      rsp_d.id     = s3_id_q;
      rsp_d.err    = s3_err_q;
      if (s3_ram_q) begin
        rsp_d.rdata = ram_words[s3_word_q];
      end else begin
        rsp_d.rdata = s3_err_q ? '0 : s3_value_q;
      end
    end
  end

  // The response is an output: reset so that it is known and zero out of reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign slv_rsp_o = rsp_q;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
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

  logic read_accept;
  assign read_accept = slv_req_i.req && slv_gnt_o && !slv_req_i.we;

  // The grant is high from the first cycle after reset on, and low in that first cycle.
  a_gnt_after_reset :
  assert property (1'b1 |=> slv_gnt_o);
  a_gnt_low_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !slv_gnt_o);

  // Every accepted read is answered in the fourth cycle after its handshake, with its id,
  // and nothing else is answered: responses stay in request order.
  a_rsp_latency :
  assert property (read_accept |-> ##4 (slv_rsp_o.rvalid && slv_rsp_o.id == $past(
      slv_req_i.id, 4
  )));
  a_rsp_has_read :
  assert property (slv_rsp_o.rvalid |-> $past(read_accept, 4));

  a_rsp_idle_zero :
  assert property (!slv_rsp_o.rvalid |-> slv_rsp_o == '0);
  a_rsp_err_zero :
  assert property (slv_rsp_o.err |-> slv_rsp_o.rdata == '0);
  a_rsp_err_matches :
  assert property (s1_read_o |-> ##3 (slv_rsp_o.err == $past(rd_err, 3)));

  // Every error is logged: the log holds a cause and the count is not zero.
  a_error_logged :
  assert property (s1_error |=> (serr_cause_q != CMN_SERR_NONE) && (serr_count_q != '0));
  a_log_first_held :
  assert property (serr_cause_q != CMN_SERR_NONE && !clear_i |=> $stable(
      serr_cause_q
  ) && $stable(
      serr_addr_q
  ) && $stable(
      serr_time_q
  ));
  a_count_saturates :
  assert property (!clear_i && serr_count_q == CountMax |=> serr_count_q == CountMax);

  // irq_o is the enabled pending causes, and an event in the cycle of its W1C stays pending.
  a_irq_matches :
  assert property (irq_o == |(irq_pending_q & irq_enable_q));
  a_irq_event_pending :
  assert property (irq_event != '0 |=> (irq_pending_q & $past(irq_event)) == $past(irq_event));

  a_decode_known :
  assert property (s1_valid_q |-> !$isunknown({rd_cause_i, wr_cause_i, rd_ram_i}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
