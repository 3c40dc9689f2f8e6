// Start-from-X check of survey_probe's synthesized netlist (Icarus, no initial values): reset with
// the ports idle, then every control output must be known in reset and in each cycle after it.
`timescale 1ns / 1ps

module tb_reset_x;

  // Default widths of the specification; the port structs are flat vectors in the netlist.
  localparam int unsigned AddrW = 16;
  localparam int unsigned DataW = 32;
  localparam int unsigned IdW = 3;
  localparam int unsigned ReqW = 2 + AddrW + DataW + IdW;  // req, we, addr, wdata, id
  localparam int unsigned MonRspW = 1 + DataW + IdW;  // rvalid, rdata, id
  localparam int unsigned SlvRspW = 1 + DataW + IdW + 1;  // rvalid, rdata, id, err
  localparam int unsigned SlvRvalidBit = SlvRspW - 1;
  localparam int unsigned SlvErrBit = 0;

  localparam realtime HalfPeriod = 1.0ns;  // 500 MHz
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned WatchdogCycles = ResetCycles + CheckCycles + 20;
  localparam int unsigned MaxReports = 20;

  logic                      clk;
  logic                      rst_n;
  logic        [   ReqW-1:0] mon_req;
  logic                      mon_gnt;
  logic        [MonRspW-1:0] mon_rsp;
  logic        [   ReqW-1:0] slv_req;
  logic                      trig_in;
  wire                       slv_gnt;
  wire         [SlvRspW-1:0] slv_rsp;
  wire                       trig_out;
  wire                       fault;
  wire                       irq;

  int unsigned               unknown_count;
  int unsigned               checked_cycles;

  survey_probe u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mon_req_i(mon_req),
      .mon_gnt_i(mon_gnt),
      .mon_rsp_i(mon_rsp),
      .slv_req_i(slv_req),
      .slv_gnt_o(slv_gnt),
      .slv_rsp_o(slv_rsp),
      .trig_i   (trig_in),
      .trig_o   (trig_out),
      .fault_o  (fault),
      .irq_o    (irq)
  );

  always #(HalfPeriod) clk = ~clk;

  task automatic check_width(input string name, input int unsigned got,
                             input int unsigned expected);
    if (got != expected) begin
      $fatal(1, "FAIL netlist port %s has %0d bits, the specification's default is %0d", name, got,
             expected);
    end
  endtask

  // An X or Z on one control output counts once, with the time and the phase.
  task automatic check_known(input string name, input logic value, input string phase);
    if ($isunknown(value)) begin
      if (unknown_count < MaxReports) begin
        $display("FAIL %s is %b at %t (%s)", name, value, $realtime, phase);
      end
      unknown_count++;
    end
  endtask

  task automatic check_outputs(input string phase);
    check_known("slv_gnt_o", slv_gnt, phase);
    check_known("slv_rsp_o.rvalid", slv_rsp[SlvRvalidBit], phase);
    check_known("slv_rsp_o.err", slv_rsp[SlvErrBit], phase);
    check_known("trig_o", trig_out, phase);
    check_known("fault_o", fault, phase);
    check_known("irq_o", irq, phase);
    checked_cycles++;
  endtask

  initial begin
    // Port widths of the netlist against the specification's: a mismatch would check the
    // wrong bits.
    check_width("mon_req_i", $bits(u_dut.mon_req_i), ReqW);
    check_width("mon_rsp_i", $bits(u_dut.mon_rsp_i), MonRspW);
    check_width("slv_req_i", $bits(u_dut.slv_req_i), ReqW);
    check_width("slv_rsp_o", $bits(u_dut.slv_rsp_o), SlvRspW);
    $timeformat(-9, 0, " ns", 0);
    unknown_count = 0;
    checked_cycles = 0;
    // Every flop and the ring start unknown; the ports are idle and reset is asserted.
    clk = 1'b0;
    rst_n = 1'b0;
    mon_req = '0;
    mon_gnt = 1'b0;
    mon_rsp = '0;
    slv_req = '0;
    trig_in = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_outputs("in reset");
    // Synchronous release, mid-cycle, as the integrator does it.
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(negedge clk);
      check_outputs("after reset");
    end
    if (unknown_count != 0) begin
      $fatal(1, "FAIL %0d unknown control outputs over %0d checked cycles", unknown_count,
             checked_cycles);
    end
    $display("PASS every control output known in reset and in %0d cycles after it",
             checked_cycles - 1);
    $finish;
  end

  initial begin
    #(2 * HalfPeriod * WatchdogCycles);
    $fatal(1, "FAIL watchdog: %0d cycles elapsed", WatchdogCycles);
  end

endmodule
