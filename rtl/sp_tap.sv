// sp_tap: registers the watched port and trig_i with no logic in front of the flops, and adds the
// address-window bits of the tap record. A read's window bit is kept per id from its grant, so
// its response inherits it even out of order or across a commit.

module sp_tap
  import survey_probe_pkg::*;
#(
    parameter type mon_req_t = survey_probe_pkg::mon_req_t,
    parameter type mon_rsp_t = survey_probe_pkg::mon_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  mon_req_t mon_req_i,
    input  logic     mon_gnt_i,
    input  mon_rsp_t mon_rsp_i,
    input  logic     trig_i,
    // verilator lint_off UNUSEDSIGNAL
    // The tap reads only the window fields of the one configuration struct.
    input  cfg_t     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output tap_t     tap_o
);

  localparam int unsigned NumIds = 2 ** SP_ID_W;

  // The port structs may be replaced, but the tap record is sized by the package widths.
  if ($bits(mon_req_i.addr) != SP_ADDR_W) begin : gen_bad_addr_w
    $fatal(1, "sp_tap: mon_req_t.addr must be SP_ADDR_W bits");
  end
  if ($bits(mon_req_i.wdata) != SP_DATA_W) begin : gen_bad_wdata_w
    $fatal(1, "sp_tap: mon_req_t.wdata must be SP_DATA_W bits");
  end
  if ($bits(mon_req_i.id) != SP_ID_W) begin : gen_bad_req_id_w
    $fatal(1, "sp_tap: mon_req_t.id must be SP_ID_W bits");
  end
  if ($bits(mon_rsp_i.rdata) != SP_DATA_W) begin : gen_bad_rdata_w
    $fatal(1, "sp_tap: mon_rsp_t.rdata must be SP_DATA_W bits");
  end
  if ($bits(mon_rsp_i.id) != SP_ID_W) begin : gen_bad_rsp_id_w
    $fatal(1, "sp_tap: mon_rsp_t.id must be SP_ID_W bits");
  end

  // Port flops: control bits reset, data bits not.
  logic                 req_q;
  logic                 gnt_q;
  logic                 rvalid_q;
  logic                 ext_trig_q;
  logic                 we_q;
  logic [SP_ADDR_W-1:0] addr_q;
  logic [SP_DATA_W-1:0] wdata_q;
  logic [  SP_ID_W-1:0] id_q;
  logic [SP_DATA_W-1:0] rdata_q;
  logic [  SP_ID_W-1:0] rsp_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q      <= 1'b0;
      gnt_q      <= 1'b0;
      rvalid_q   <= 1'b0;
      ext_trig_q <= 1'b0;
    end else begin
      req_q      <= mon_req_i.req;
      gnt_q      <= mon_gnt_i;
      rvalid_q   <= mon_rsp_i.rvalid;
      ext_trig_q <= trig_i;
    end
  end

  always_ff @(posedge clk_i) begin
    we_q     <= mon_req_i.we;
    addr_q   <= mon_req_i.addr;
    wdata_q  <= mon_req_i.wdata;
    id_q     <= mon_req_i.id;
    rdata_q  <= mon_rsp_i.rdata;
    rsp_id_q <= mon_rsp_i.id;
  end

  // Window of the tapped address, and the per-id window bit of reads in flight.
  logic              win_req;
  logic              win_rsp;
  logic              rd_grant;
  logic [NumIds-1:0] id_win_q;
  logic [NumIds-1:0] id_win_d;

  assign win_req  = (cfg_i.win_lo <= addr_q) && (addr_q <= cfg_i.win_hi);
  assign win_rsp  = id_win_q[rsp_id_q];
  assign rd_grant = req_q && gnt_q && !we_q;

  always_comb begin
    id_win_d = id_win_q;
    if (rd_grant) begin
      id_win_d[id_q] = win_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_win_q <= '0;
    end else begin
      id_win_q <= id_win_d;
    end
  end

  always_comb begin
    tap_o          = '0;
    tap_o.req      = req_q;
    tap_o.we       = we_q;
    tap_o.gnt      = gnt_q;
    tap_o.rvalid   = rvalid_q;
    tap_o.addr     = addr_q;
    tap_o.wdata    = wdata_q;
    tap_o.id       = id_q;
    tap_o.rdata    = rdata_q;
    tap_o.rsp_id   = rsp_id_q;
    tap_o.ext_trig = ext_trig_q;
    tap_o.win_req  = win_req;
    tap_o.win_rsp  = win_rsp;
    tap_o.win      = (req_q && win_req) || (rvalid_q && win_rsp);
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Assertions sample rst_ni at the clock for disable iff; that is no synchronous reset logic.
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Every port flop follows its pin one cycle late, with nothing in front of it.
  localparam int unsigned PortW = 5 + SP_ADDR_W + 2 * SP_DATA_W + 2 * SP_ID_W;
  logic [PortW-1:0] port_pins;
  logic [PortW-1:0] port_flops;
  assign port_pins = {
    mon_req_i.req,
    mon_gnt_i,
    mon_rsp_i.rvalid,
    trig_i,
    mon_req_i.we,
    mon_req_i.addr,
    mon_req_i.wdata,
    mon_req_i.id,
    mon_rsp_i.rdata,
    mon_rsp_i.id
  };
  assign port_flops = {
    req_q, gnt_q, rvalid_q, ext_trig_q, we_q, addr_q, wdata_q, id_q, rdata_q, rsp_id_q
  };
  a_port_follows_pins :
  assert property (1'b1 |=> port_flops == $past(port_pins));

  // A read's grant writes its id's window bit with the cycle's window hit.
  a_win_bit_written :
  assert property (rd_grant |=> id_win_q[$past(id_q)] == $past(win_req));

  // Window bits change only at a read's grant, and only the bit of that read's id.
  for (genvar id_idx = 0; id_idx < NumIds; id_idx++) begin : gen_win_bit_asserts
    a_win_bit_stable :
    assert property (!(rd_grant && (id_q == SP_ID_W'(id_idx))) |=> $stable(id_win_q[id_idx]));
  end

  // The activity window bit needs activity.
  a_win_needs_activity :
  assert property (tap_o.win |-> (req_q || rvalid_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
