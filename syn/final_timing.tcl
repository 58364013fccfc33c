source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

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
