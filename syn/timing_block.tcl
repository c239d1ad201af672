# Timing of the stitched 4-SM block

source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl

# Keep the hierarchy, so that every unit port stays a pin that paths can be selected through
puts "timing-block: read $::env(BLOCK_NETLIST)"
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(BLOCK_NETLIST)
link_design -hier $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set_dont_use $::env(DONT_USE_CELLS)

# Check data pins only, because the reset nets inside the units stay unbuffered until placement
set sta_recovery_removal_checks_enabled 0

# Freeze the nets inside the units, so that the repair buffers the nets of the glue alone. The
# unit cells stay free, because the repair leaves out every dont-touch load of a net it buffers.
set unit_names [join [lmap unit $::env(BLOCK_UNITS) { file tail $unit }] |]
set unit_path "(^|/)($unit_names)/"
set frozen 0
foreach net [[ord::get_db_block] getNets] {
  if { [regexp $unit_path [$net getName]] } {
    $net setDoNotTouch 1
    incr frozen
  }
}
puts "timing-block: $frozen unit nets frozen, repair the glue"
repair_design -pre_placement

# Put every path through a port of a unit instance into a group of its own
set unit_pins {}
foreach name $::env(BLOCK_UNITS) {
  lappend unit_pins {*}[get_pins $name/*]
}
puts "timing-block: [llength $unit_pins] unit port pins"
group_path -name crossing -through $unit_pins

# Summarize the worst path of the whole block and of the crossings at each corner
proc worst_path { label args } {
  set path [lindex [find_timing_paths {*}$args -sort_by_slack] 0]
  return [format "%s: %.1f ps from %s to %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
set report $::env(BLOCK_REPORT)
set summary [open $report w]
puts $summary "nodes emptied: [expr { $::env(BLOCK_EMPTY) eq {} ? {none} : $::env(BLOCK_EMPTY) }]"
foreach line [list [worst_path "block setup WC" -path_delay max -corner WC] \
  [worst_path "block hold BC" -path_delay min -corner BC] \
  [worst_path "crossing setup WC" -path_delay max -corner WC -path_group crossing] \
  [worst_path "crossing hold BC" -path_delay min -corner BC -path_group crossing]] {
  puts $summary $line
  puts "timing-block: $line"
}
close $summary

# Report the same paths in full, then the worst crossing into each endpoint
report_tns -digits 1 >> $report
report_checks -path_delay max -corner WC -format full -fields {fanout} -digits 1 >> $report
report_checks -path_delay min -corner BC -format full -digits 1 >> $report
foreach {delay corner} {max WC min BC} {
  report_checks -path_delay $delay -corner $corner -path_group crossing -format full \
    -fields {fanout} -digits 1 >> $report
  report_checks -path_delay $delay -corner $corner -path_group crossing -group_path_count 200 \
    -format summary -digits 1 >> $report
}
