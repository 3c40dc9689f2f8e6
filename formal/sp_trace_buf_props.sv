// sp_trace_buf_props: sp_trace_buf against a reference of its bookkeeping (records written
// since ARM, the pre-trigger count taken at the first fire, post-trigger records written) and
// of its RAM port: a capture write and a readout read never meet on it. Bound into the unit.

// The history flops and some ports serve one of the two forms only (immediate in the proof,
// concurrent in simulation).
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module sp_trace_buf_props
  import survey_probe_pkg::*;
#(
    parameter int unsigned TRACE_DEPTH = SP_TRACE_DEPTH,
    parameter bit          AUTO_ARM    = SP_AUTO_ARM
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input tap_t                                  tap_i,
    input logic        [      SP_NUM_FAULTS-1:0] fault_i,
    input logic                                  fire_i,
    input cfg_t                                  cfg_i,
    input logic                                  arm_i,
    input logic                                  disarm_i,
    input logic                                  eval_o,
    input buf_status_t                           status_o,
    input logic                                  rd_req_i,
    input logic        [           SP_POS_W-1:0] rd_index_i,
    // state of the unit: post-trigger records to go, and the RAM input flops
    input logic        [$clog2(TRACE_DEPTH)-1:0] post_left_q,
    input logic                                  ram_en_q,
    input logic                                  ram_we_q,
    input logic        [$clog2(TRACE_DEPTH)-1:0] ram_addr_q
);

  localparam int unsigned PtrW = $clog2(TRACE_DEPTH);
  localparam int unsigned CntW = PtrW + 1;  // counts reach TRACE_DEPTH itself
  localparam logic [CntW-1:0] Depth = CntW'(TRACE_DEPTH);

  // -------------------------------------------------------------------------------------------
  // Reference of which cycles are written, from the specification's capture table
  // -------------------------------------------------------------------------------------------
  logic armed;
  logic eval;
  logic qualify;
  logic ref_cap;  // this E cycle's record is written
  logic ref_first;  // the first fire since ARM
  logic [CntW-1:0] ref_pre;  // P = max(pre_count, 1), at most TRACE_DEPTH

  assign armed = (status_o.state == CAP_PRE) || (status_o.state == CAP_POST);
  assign eval  = armed && !arm_i && !disarm_i;

  always_comb begin
    case (cfg_i.capture_mode)
      CAPMODE_ACTIVE: qualify = tap_i.req || tap_i.rvalid || (fault_i != '0);
      CAPMODE_WINDOW: qualify = tap_i.win || (fault_i != '0);
      default: qualify = 1'b1;
    endcase
  end

  assign ref_cap   = eval && (qualify || fire_i);
  assign ref_first = eval && fire_i && (status_o.state == CAP_PRE);

  always_comb begin
    if (cfg_i.pre_count == '0) begin
      ref_pre = CntW'(1);
    end else if (32'(cfg_i.pre_count) >= TRACE_DEPTH) begin
      ref_pre = Depth;
    end else begin
      ref_pre = CntW'(cfg_i.pre_count);
    end
  end

  // Records written since ARM (saturating at the depth), the next position, the trigger, P of
  // the first fire and the post-trigger records written since.
  logic [CntW-1:0] ref_count_q;
  logic [PtrW-1:0] ref_wptr_q;
  logic            ref_trig_q;
  logic [CntW-1:0] ref_p_q;
  logic [CntW-1:0] ref_post_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      ref_wptr_q  <= '0;
      ref_trig_q  <= 1'b0;
      ref_p_q     <= CntW'(1);
      ref_post_q  <= '0;
    end else if (arm_i) begin
      ref_count_q <= '0;
      ref_wptr_q  <= '0;
      ref_trig_q  <= 1'b0;
      ref_post_q  <= '0;
    end else begin
      if (ref_cap) begin
        ref_count_q <= (ref_count_q == Depth) ? Depth : ref_count_q + 1'b1;
        ref_wptr_q  <= ref_wptr_q + 1'b1;
      end
      if (ref_first) begin
        ref_trig_q <= 1'b1;
        ref_p_q    <= ref_pre;
        ref_post_q <= '0;
      end else if (ref_cap && status_o.state == CAP_POST) begin
        ref_post_q <= ref_post_q + 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------------------------
  logic [PtrW-1:0] rd_pos;
  logic [CntW-1:0] valid_count;
  logic [CntW-1:0] trig_index;

  assign rd_pos      = PtrW'(status_o.oldest) + rd_index_i[PtrW-1:0];
  assign valid_count = CntW'(status_o.valid_count);
  assign trig_index  = CntW'(status_o.trig_index);

  logic p_no_meet;  // no read request in a cycle that writes a record
  logic p_counts;  // valid count, write pointer and oldest position follow the records written
  logic p_trig_ref;  // the trigger is placed by the first fire since ARM
  logic p_trig_below_valid;  // the trigger index stays below the valid count
  logic p_trig_position;  // the trigger record is the newest but the post-trigger ones
  logic p_post_fits;  // post-trigger records written and still to go make TRACE_DEPTH - P
  logic p_post_bounded;  // the trigger record is never overwritten
  logic p_post_left;  // POST always has a record to go
  logic p_pre_untriggered;  // before the first fire there is no trigger

  assign p_no_meet = !(rd_req_i && ref_cap);
  assign p_counts = (valid_count == ref_count_q) && (status_o.wptr == SP_POS_W'(ref_wptr_q))
      && (status_o.oldest == ((ref_count_q == Depth) ? SP_POS_W'(ref_wptr_q) : '0))
      && (status_o.valid_count <= SP_POS_W'(TRACE_DEPTH));
  assign p_trig_ref = status_o.triggered == ref_trig_q;
  assign p_trig_below_valid = !status_o.triggered || (trig_index < valid_count);
  // Sums in 32 bits, so that no term wraps.
  assign p_trig_position = !status_o.triggered
      || (32'(trig_index) + 32'(ref_post_q) + 1 == 32'(valid_count));
  assign p_post_fits = (status_o.state != CAP_POST)
      || (32'(ref_post_q) + 32'(post_left_q) + 32'(ref_p_q) == TRACE_DEPTH);
  assign p_post_bounded = status_o.triggered
      ? (32'(ref_post_q) + 32'(ref_p_q) <= TRACE_DEPTH) && (ref_p_q != '0) : (ref_post_q == '0);
  assign p_post_left = (status_o.state != CAP_POST) || (status_o.triggered && post_left_q != '0);
  assign p_pre_untriggered = !((status_o.state == CAP_PRE) || (status_o.state == CAP_IDLE))
      || !status_o.triggered;

  // One-cycle history for the RAM port.
  logic            past_valid_q;
  logic            past_cap_q;
  logic            past_rd_q;
  logic [PtrW-1:0] past_wptr_q;
  logic [PtrW-1:0] past_rd_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    past_cap_q    <= ref_cap;
    past_rd_q     <= rd_req_i;
    past_wptr_q   <= PtrW'(status_o.wptr);
    past_rd_pos_q <= rd_pos;
  end

  // The RAM port after a cycle: a write of the written record at the write pointer, a read of
  // the requested record at its position, or nothing.
  logic p_ram_access;
  logic p_ram_write_addr;
  logic p_ram_read_addr;

  assign p_ram_access = (ram_en_q == (past_cap_q || past_rd_q)) && (ram_we_q == past_cap_q);
  assign p_ram_write_addr = !past_cap_q || (ram_addr_q == past_wptr_q);
  assign p_ram_read_addr = !past_rd_q || (ram_addr_q == past_rd_pos_q);

  // Reset leaves the buffer in PRE with AUTO_ARM, else in IDLE.
  localparam capture_state_e ResetState = AUTO_ARM ? CAP_PRE : CAP_IDLE;

`ifdef FORMAL
  logic f_started = 1'b0;
  always_ff @(posedge clk_i) f_started <= 1'b1;
  always_comb begin
    if (!f_started) begin
      assume (!rst_ni);
    end
    // The slave's contract (proved on sp_slave): no trace read while capture runs.
    if (rst_ni) begin
      assume (!rd_req_i || !armed);
    end
  end

  always_comb begin
    if (!rst_ni) begin
      assert (status_o.state == ResetState);
    end
    if (rst_ni) begin
      assert (eval_o == eval);
      assert (p_no_meet);
      assert (p_counts);
      assert (p_trig_ref);
      assert (p_trig_below_valid);
      assert (p_trig_position);
      assert (p_post_fits);
      assert (p_post_bounded);
      assert (p_post_left);
      assert (p_pre_untriggered);
    end
    if (rst_ni && past_valid_q) begin
      assert (p_ram_access);
      assert (p_ram_write_addr);
      assert (p_ram_read_addr);
    end
  end
  // Reachability, for the cover run: a window completed in a full ring, a post-trigger write
  // into a full ring, and a read of the stopped ring.
  always_comb begin
    if (rst_ni) begin
      cover ((status_o.state == CAP_DONE) && status_o.triggered && (ref_count_q == Depth)
             && (ref_post_q != '0) && (32'(ref_p_q) > 1));
      cover ((status_o.state == CAP_POST) && (ref_count_q == Depth) && ref_cap);
      cover (rd_req_i && (status_o.state == CAP_DONE));
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Random initial state may meet the first edge before the bench drives the reset: state
  // invariants are checked from the second edge of each attempt on.
  // In reset, so not disabled by it: the state flop is reset by the first edge in reset.
  a_buf_reset_state :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> status_o.state == ResetState);
  a_buf_eval :
  assert property (##1 eval_o == eval);
  a_buf_no_meet :
  assert property (##1 p_no_meet);
  a_buf_read_when_stopped :
  assert property (rd_req_i |-> !armed);
  a_buf_counts :
  assert property (##1 p_counts);
  a_buf_trig_ref :
  assert property (##1 p_trig_ref);
  a_buf_trig_below_valid :
  assert property (##1 p_trig_below_valid);
  a_buf_trig_position :
  assert property (##1 p_trig_position);
  a_buf_post_fits :
  assert property (##1 p_post_fits);
  a_buf_post_bounded :
  assert property (##1 p_post_bounded);
  a_buf_post_left :
  assert property (##1 p_post_left);
  a_buf_pre_untriggered :
  assert property (##1 p_pre_untriggered);
  a_buf_ram_write :
  assert property (ref_cap |=> ram_en_q && ram_we_q && ram_addr_q == $past(
      status_o.wptr[PtrW-1:0]
  ));
  a_buf_ram_read :
  assert property (rd_req_i |=> ram_en_q && !ram_we_q && ram_addr_q == $past(rd_pos));
  a_buf_ram_idle :
  assert property (!ref_cap && !rd_req_i |=> !ram_en_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
