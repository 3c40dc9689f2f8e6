# trace_comp timing constraints: one 500 MHz clock, the clock of the record stream.
# Every input lands in a flop and every output leaves a flop, so the ports carry 40 % of the
# period as external delay on both sides (setup), with realistic minima for hold.
current_design trace_comp

set clk_period 2000
set io_delay [expr {$clk_period * 0.4}]
# Hold: an input may change right at the clock edge (the source's clock-to-output taken as 0,
# no credit for it), and a receiver of an output flop needs up to 50 ps of hold (an ASAP7 flop
# or a fakeram macro's pins).
set in_min_delay 0
set receiver_hold 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max $io_delay -clock core_clock $non_clock_inputs
set_input_delay -min $in_min_delay -clock core_clock $non_clock_inputs
set_output_delay -max $io_delay -clock core_clock [all_outputs]
set_output_delay -min [expr {-$receiver_hold}] -clock core_clock [all_outputs]
