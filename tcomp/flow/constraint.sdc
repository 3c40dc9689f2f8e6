# trace_comp timing constraints: one 500 MHz clock, the clock of the record stream.
# Every input lands in a flop and every output leaves a flop, so the ports carry 40 % of the
# period as external delay on both sides.
current_design trace_comp

set clk_period 2000
set io_delay [expr {$clk_period * 0.4}]

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay $io_delay -clock core_clock $non_clock_inputs
set_output_delay $io_delay -clock core_clock [all_outputs]
