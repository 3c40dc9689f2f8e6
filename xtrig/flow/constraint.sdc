# xtrig_matrix timing constraints: the matrix clock and one clock per asynchronous port, all
# 500 MHz and asynchronous to each other. Every input lands in a flop and every output leaves
# a flop, so the ports carry 40 % of the period as external delay, each on its own clock
# (setup), with realistic minima for hold.
current_design xtrig_matrix

set clk_period 2000
set io_delay [expr {$clk_period * 0.4}]
# Hold, on every clock alike: an input may change right at its clock's edge (the source's
# clock-to-output taken as 0, no credit for it), and a receiver of an output flop needs up to
# 50 ps of hold (an ASAP7 flop).
set in_min_delay 0
set receiver_hold 50
# The default parameters: four ports, PORT_ASYNC = 16'h000C.
set num_ports 4
set async_ports {2 3}

create_clock -name core_clock -period $clk_period [get_ports clk_i]
set groups [list -group core_clock]
foreach port $async_ports {
  create_clock -name port_clock_$port -period $clk_period [get_ports "port_clk_i\[$port\]"]
  lappend groups -group port_clock_$port
}
# The clocks are unrelated. -allow_paths keeps the crossing paths in the timing graph so that
# the bounds below apply: in this OpenSTA a plain asynchronous clock group cuts the paths, and
# set_max_delay then bounds nothing (it has no -datapath_only).
set_clock_groups -asynchronous -allow_paths {*}$groups

# Each crossing's data path (request and acknowledge into the first synchronizer flop, the
# payload flops through the valid AND into the map stage, a port reset into its bridge) is
# bounded to one destination period, so the bundled payload settles before the synchronized
# request can read it. A hold check between unrelated clocks has no meaning: the
# synchronizers handle the sampling window.
foreach port $async_ports {
  set_max_delay $clk_period -from [get_clocks port_clock_$port] -to [get_clocks core_clock]
  set_max_delay $clk_period -from [get_clocks core_clock] -to [get_clocks port_clock_$port]
  set_false_path -hold -from [get_clocks port_clock_$port] -to [get_clocks core_clock]
  set_false_path -hold -from [get_clocks core_clock] -to [get_clocks port_clock_$port]
}

# Port pins on their port's clock; everything else on the matrix clock. The clock inputs of
# same-clock ports are unused.
set port_pins {}
for {set port 0} {$port < $num_ports} {incr port} {
  set clock core_clock
  if {[lsearch -exact $async_ports $port] >= 0} {
    set clock port_clock_$port
  } else {
    set_input_delay -max $io_delay -clock core_clock [get_ports "port_clk_i\[$port\]"]
    set_input_delay -min $in_min_delay -clock core_clock [get_ports "port_clk_i\[$port\]"]
  }
  set pins [get_ports "port_trig_i\[$port\] port_fault_i\[$port\] port_rst_ni\[$port\]"]
  set_input_delay -max $io_delay -clock $clock $pins
  set_input_delay -min $in_min_delay -clock $clock $pins
  set_output_delay -max $io_delay -clock $clock [get_ports "port_trig_o\[$port\]"]
  set_output_delay -min [expr {-$receiver_hold}] -clock $clock [get_ports "port_trig_o\[$port\]"]
}

set core_inputs [get_ports {rst_ni ext_i* slv_req_i*}]
set core_outputs [get_ports {ext_o* slv_gnt_o slv_rsp_o* fault_o irq_o}]
set_input_delay -max $io_delay -clock core_clock $core_inputs
set_input_delay -min $in_min_delay -clock core_clock $core_inputs
set_output_delay -max $io_delay -clock core_clock $core_outputs
set_output_delay -min [expr {-$receiver_hold}] -clock core_clock $core_outputs
