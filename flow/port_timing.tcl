# make pnr: worst setup and hold slack of the port paths (every input but the clock into the
# block, every output out of it) at each corner, on the routed design with its extracted
# parasitics, as the finish step times it. Run by the flow's `run` target after the flow.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report_file $::env(REPORTS_DIR)/6_port_timing.rpt
set out [open $report_file w]
set groups [list inputs [all_inputs -no_clocks] outputs [all_outputs]]
# The worst path over the path groups (data checks and the reset's recovery and removal).
foreach scene [sta::scenes] {
  set corner_name $scene
  foreach {kind delay} {setup max hold min} {
    foreach {group ports} $groups {
      if { $group == "inputs" } {
        set ends [find_timing_paths -path_delay $delay -corner $corner_name -from $ports]
      } else {
        set ends [find_timing_paths -path_delay $delay -corner $corner_name -to $ports]
      }
      set worst {}
      foreach end $ends {
        set slack [get_property $end slack]
        if { $worst == {} || $slack < [lindex $worst 0] } {
          set worst [list $slack [get_full_name [get_property $end endpoint]]]
        }
      }
      if { $worst == {} } {
        puts $out "port_timing $corner_name $kind $group no_path"
      } else {
        puts $out "port_timing $corner_name $kind $group [join $worst { }]"
      }
    }
  }
}
close $out
puts "port timing written to $report_file"
