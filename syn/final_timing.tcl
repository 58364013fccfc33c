source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# ROUTING
# A net that the router left open still has a wire, so design_is_routed passes
# it. Extraction then leaves some of its loads out of the driver's parasitic
# network, which report_parasitic_annotation counts as partially unannotated.
puts "final_timing: routed [design_is_routed -verbose]"
report_parasitic_annotation

# CONSTRAINTS
# The SDC and the port list as read here go to the log folder, where
# scripts/check_pnr.py checks the clock, the port delays and the exceptions.
write_sdc -no_timestamp $::env(LOG_DIR)/6_timing.sdc
set port_file [open $::env(LOG_DIR)/6_timing_ports.txt w]
foreach port [get_ports *] {
  puts $port_file "[get_property $port direction] [get_full_name $port]"
}
close $port_file
set constrained [check_setup -verbose -no_clock -unconstrained_endpoints -multiple_clock \
  -loops -generated_clocks -no_input_delay -no_output_delay]
puts "final_timing: setup check [expr {$constrained ? "clean" : "warnings"}]"

# WORST SLACK
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
    puts "final_timing: $corner $check slack [sta::format_time $slack 1]"
  }
}

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
puts "final_timing: done"
