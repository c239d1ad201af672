# Pre-placement timing of one synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Check data pins only, because the reset net stays unbuffered until placement
set sta_recovery_removal_checks_enabled 0

# Write the worst setup path and slack at the slow corner
set report $::env(REPORTS_DIR)/synth_timing.txt
puts "timing: $::env(DESIGN_NAME) at corner WC into $report"
report_worst_slack -max -digits 1 > $report
report_tns -digits 1 >> $report
report_checks -path_delay max -corner WC -group_path_count 1 -format full \
  -fields {fanout} -digits 1 >> $report
report_checks -path_delay min -corner BC -group_path_count 1 -format end -digits 1 >> $report
