# Layout figures per corner

# Count routed nets
set nets 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] ne "NULL" } {
    incr routed
  }
}

# Write slack at each corner in picoseconds
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "nets $nets routed $routed"
foreach name $::env(CORNERS) {
  set scene [sta::find_scene $name]
  puts $report [format "corner %s setup_ws %s setup_tns %s hold_ws %s" $name \
    [sta::format_time [sta::worst_slack_scene $scene max] 1] \
    [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1] \
    [sta::format_time [sta::worst_slack_scene $scene min] 1]]
}

# Write the clock latency spread at the fast corner, which the port delays allow for
sta::redirect_string_begin
report_clock_latency -scenes BC -digits 1
set latency [sta::redirect_string_end]
if { [regexp {rise -> rise.*?\n\s*(-?[0-9.]+) skew} $latency -> skew] } {
  puts $report "clock_skew BC $skew"
}
close $report
puts "pnr: corner figures in $::env(REPORTS_DIR)/6_corners.rpt"
