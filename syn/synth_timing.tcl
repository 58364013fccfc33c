source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed here.
set_false_path -from [get_ports rst_ni]

# WORST SLACK
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $delay]
    puts "synth_timing: $corner $check slack [sta::format_time $slack 1]"
  }
}

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
    -format end
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
    -format end
}
puts "synth_timing: done"
