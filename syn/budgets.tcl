# Port budgets of the units and of the stitched block

proc fail {message} {
  puts "FAIL budgets-$::name: $message"
  exit 1
}

proc need_env {variable} {
  if {![info exists ::env($variable)] || [string trim $::env($variable)] eq ""} {
    fail "$variable is not set"
  }
  return [string trim $::env($variable)]
}

proc ps {value} {
  return [format %.0f $value]
}

# Strip the bit index, so that every bit of a bus falls into one group
proc port_group {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

set name [need_env BUDGETS_NAME]
set mode [need_env BUDGETS_MODE]
set top [need_env BUDGETS_TOP]
set report_file [need_env BUDGETS_REPORT]

if {[info exists env(BUDGETS_THREADS)]} { sta::set_thread_count $env(BUDGETS_THREADS) }

# Read the libraries, the netlists and the constraints
suppress_msg 1212
foreach lib [need_env BUDGETS_LIBS] {
  if {![file readable $lib]} { fail "no library $lib" }
  if {[catch {read_liberty $lib} message]} { fail "reading $lib: $message" }
}
set stubs 0
foreach netlist [need_env BUDGETS_NETLISTS] {
  if {![file readable $netlist]} { fail "no netlist $netlist" }

  # Empty the modules named by BUDGETS_STUBS, keeping their ports, to fit the memory at hand
  if {[info exists env(BUDGETS_STUBS)] && $env(BUDGETS_STUBS) ne ""} {
    set stubbed [file join [file dirname $report_file] "$name.[file tail $netlist]"]
    set in [open $netlist]
    set copy [open $stubbed w]
    set empty 0
    set header 0
    set count 0
    while {[gets $in line] >= 0} {
      if {[regexp {^module\s+\\?(\S+)} $line -> module]} {
        set empty [regexp -- $env(BUDGETS_STUBS) $module]
        incr count $empty
        set header 1
      }
      if {$empty && !$header && ![regexp {^\s*(input|output|inout)\s} $line] \
          && ![regexp {^endmodule} $line]} {
        continue
      }
      if {[string first ");" $line] >= 0} { set header 0 }
      puts $copy $line
    }
    close $in
    close $copy
    incr stubs $count
    puts "budgets-$name: emptied $count modules of $netlist"
    set netlist $stubbed
  }
  puts "budgets-$name: read $netlist"
  if {[catch {read_verilog $netlist} message]} { fail "reading $netlist: $message" }
}
if {[info exists env(BUDGETS_STUBS)] && $env(BUDGETS_STUBS) ne "" && $stubs == 0} {
  fail "no module matches $env(BUDGETS_STUBS)"
}
if {[catch {link_design $top} message] || ![sta::network_is_linked]} {
  fail "linking $top: $message"
}
set sdc [need_env BUDGETS_SDC]
if {![file readable $sdc]} { fail "no constraints $sdc" }
source $sdc
set period [expr {double($clk_period)}]
set outside $input_max

# Check data pins only, as the synthesis timing does, because the reset net is unbuffered
set sta_recovery_removal_checks_enabled 0

set report [open $report_file w]
proc out {line} { puts $::report $line }

# Unit alone --------------------------------------------------------------------------------------

# Follow a net back through buffers and inverters and name what drives it
proc driver_kind {net} {
  while 1 {
    set drivers [sta::net_driver_pins $net]
    if {[llength $drivers] != 1} { return "undriven" }
    set pin [lindex $drivers 0]
    if {[$pin is_top_level_port]} { return "input" }
    set instance [$pin instance]
    set cell [$instance liberty_cell]
    if {$cell eq "NULL"} { return "logic" }
    if {[get_property $instance is_memory] || [get_property $instance is_macro]} { return "macro" }
    if {[dict exists $::register_outputs [get_full_name $pin]]} { return "flop" }
    set function [[$pin liberty_port] function]
    if {$function eq "0" || $function eq "1"} { return "constant" }
    if {![$cell is_buffer] && ![$cell is_inverter]} { return "logic" }
    set input ""
    foreach candidate [get_pins -of_objects $instance -filter "direction == input"] {
      set input $candidate
    }
    if {$input eq ""} { return "logic" }
    set net [$input net]
  }
}

# Arrival at the end of a path
proc arrival {path} {
  return [get_property [lindex [get_property $path points] end] arrival]
}

proc worst_path {args} {
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 {*}$args]
  if {[llength $ends] == 0} { return "" }
  return [lindex $ends 0]
}

proc unit_budgets {} {
  global name period outside

  set ::register_outputs [dict create]
  foreach pin [all_registers -edge_triggered -output_pins] {
    dict set ::register_outputs [get_full_name $pin] 1
  }

  # Group the ports
  set outputs [dict create]
  foreach port [all_outputs] {
    dict lappend outputs [port_group [get_name $port]] $port
  }
  set inputs [dict create]
  foreach port [all_inputs] {
    set port_name [get_name $port]
    if {$port_name eq "clk" || $port_name eq "rst_n"} { continue }
    dict lappend inputs [port_group $port_name] $port
  }
  if {[dict size $outputs] == 0 || [dict size $inputs] == 0} { fail "no ports on $::top" }
  set output_bits [llength [all_outputs]]
  puts "budgets-$name: [dict size $outputs] output ports ($output_bits bits),\
    [dict size $inputs] input ports"

  # Find the internal endpoints, so that input delays leave out the paths to outputs
  set internal {}
  foreach pin [sta::endpoints] {
    if {![$pin is_top_level_port]} { lappend internal $pin }
  }
  if {[llength $internal] == 0} { fail "no internal endpoints" }

  # Classify every output bit by its driver
  out "## Outputs not driven straight from a flop"
  out ""
  out "| Port | Bits | Through logic | Fed through from an input | From a RAM macro | Constant |\
    Worst arrival (ps) | Worst startpoint |"
  out "|---|---|---|---|---|---|---|---|"
  set listed 0
  set direct_bits 0
  set constant_bits 0
  dict for {group ports} $outputs {
    set count [dict create flop 0 logic 0 input 0 macro 0 constant 0 undriven 0]
    set timed {}
    foreach port $ports {
      set net [get_nets -quiet [get_name $port]]
      if {$net eq ""} { fail "no net on output $group" }
      set kind [driver_kind $net]
      dict incr count $kind
      if {$kind in {logic input macro}} { lappend timed $port }
    }
    incr direct_bits [dict get $count flop]
    incr constant_bits [dict get $count constant]
    if {[dict get $count undriven] > 0} { fail "[dict get $count undriven] bits of $group are undriven" }
    if {[llength $timed] == 0} { continue }
    set path [worst_path -to $timed]
    if {$path eq ""} { fail "no timed path to $group" }
    set arrival [ps [arrival $path]]
    set start [get_full_name [get_property $path startpoint]]
    out "| `$group` | [llength $ports] | [dict get $count logic] | [dict get $count input] |\
      [dict get $count macro] | [dict get $count constant] | $arrival | `$start` |"
    incr listed
  }
  if {$listed == 0} { out "| none | | | | | | | |" }
  puts "budgets-$name: $direct_bits of $output_bits output bits driven straight from a flop,\
    $constant_bits constant, $listed ports listed"

  # Worst delay from each input port to a register or macro pin
  out ""
  out "## Inputs"
  out ""
  out "| Port | Bits | Worst internal delay (ps) | Slack (ps) | Endpoint |"
  out "|---|---|---|---|---|"
  dict for {group ports} $inputs {
    set path [worst_path -from $ports -to $internal]
    if {$path eq ""} {
      out "| `$group` | [llength $ports] | none | | |"
      continue
    }
    set slack [get_property $path slack]
    out "| `$group` | [llength $ports] | [ps [expr {$period - $outside - $slack}]] | [ps $slack] |\
      `[get_full_name [get_property $path endpoint]]` |"
  }

  # Every pair of ports joined by logic alone
  out ""
  out "## Combinational paths"
  out ""
  out "| Input | Output | Delay (ps) | Slack (ps) |"
  out "|---|---|---|---|"
  set pairs 0
  dict for {output ports} $outputs {
    set sources [dict create]
    foreach pin [get_fanin -to $ports -flat -startpoints_only] {
      if {[$pin is_top_level_port]} {
        set input [port_group [get_full_name $pin]]
        if {[dict exists $inputs $input]} { dict set sources $input 1 }
      }
    }
    foreach input [lsort [dict keys $sources]] {
      set path [worst_path -from [dict get $inputs $input] -to $ports]
      if {$path eq ""} { continue }
      set slack [get_property $path slack]
      out "| `$input` | `$output` | [ps [expr {[arrival $path] - $outside}]] |\
        [ps $slack] |"
      incr pairs
    }
  }
  if {$pairs == 0} { out "| none | | | |" }
  puts "budgets-$name: $pairs combinational input-to-output pairs"
}

# Stitched block ----------------------------------------------------------------------------------

# Name the unit that holds a leaf instance, or the glue module below the top
proc region {instance} {
  set parent [$instance parent]
  set key [get_full_name $parent]
  if {[dict exists $::region_of $key]} { return [dict get $::region_of $key] }
  set found ""
  set walk $parent
  set below_top $parent
  while {$walk ne "NULL" && [get_full_name $walk] ne ""} {
    if {[dict exists $::unit_of [get_full_name $walk]]} {
      set found [dict get $::unit_of [get_full_name $walk]]
      break
    }
    set below_top $walk
    set walk [$walk parent]
  }
  if {$found eq ""} {
    set module [expr {$below_top eq "NULL" || [get_full_name $below_top] eq "" ? $::top \
      : [get_name [$below_top cell]]}]
    regsub {\$.*} $module {} module
    set found "glue in $module"
  }
  dict set ::region_of $key $found
  return $found
}

proc pin_region {pin} {
  if {[$pin is_top_level_port]} { return "block port" }
  return [region [$pin instance]]
}

# List the units a path runs through, one entry per stretch
proc path_regions {path} {
  set regions {}
  foreach point [get_property $path points] {
    set here [pin_region [get_property $point pin]]
    if {[lindex $regions end] ne $here} { lappend regions $here }
  }
  return [join $regions " > "]
}

# Find the worst path of one query and the failing endpoints behind it, from one search
proc crossing {label args} {
  set ends [find_timing_paths -path_delay max -sort_by_slack -group_path_count 500 \
    -endpoint_path_count 1 -unique_paths_to_endpoint {*}$args]
  if {[llength $ends] == 0} { return }
  set path [lindex $ends 0]
  set slack [get_property $path slack]
  lappend ::crossings [list $label $slack [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [path_regions $path]]
  puts "budgets-$::name: $label worst slack [ps $slack] ps"

  # Keep the worst failing path of each register group, with bit indices left out
  foreach failing $ends {
    if {[get_property $failing slack] >= 0} { break }
    regsub -all {\[[0-9]+\]} [get_full_name [get_property $failing startpoint]] {[*]} start
    regsub -all {\[[0-9]+\]} [get_full_name [get_property $failing endpoint]] {[*]} end
    set key [list $label $start $end]
    if {![dict exists $::failures $key]} {
      dict set ::failures $key [list [get_property $failing slack] 0 [path_regions $failing]]
    }
    dict set ::failures $key [lreplace [dict get $::failures $key] 1 1 \
      [expr {[lindex [dict get $::failures $key] 1] + 1}]]
  }
}

# Trace glue back from pins to the unit outputs, glue registers and block inputs that feed it
proc glue_sources {pins} {
  set sources [dict create]
  set seen [dict create]
  set queue {}
  foreach pin $pins {
    lappend queue {*}[sta::net_driver_pins [$pin net]]
  }
  for {set next 0} {$next < [llength $queue]} {incr next} {
    set driver [lindex $queue $next]
    set key [get_full_name $driver]
    if {[dict exists $seen $key]} { continue }
    dict set seen $key 1
    set region [pin_region $driver]
    if {![string match "glue in *" $region]} {
      dict lappend sources $region $driver
      continue
    }
    set instance [$driver instance]
    if {[dict exists $::glue_registers [get_full_name $instance]]} {
      dict lappend sources $region $instance
      continue
    }
    foreach input [get_pins -of_objects $instance -filter "direction == input"] {
      set net [$input net]
      if {$net ne "NULL"} { lappend queue {*}[sta::net_driver_pins $net] }
    }
  }
  return $sources
}

proc block_budgets {} {
  global name

  # Find the unit instances
  set ::unit_of [dict create]
  set ::region_of [dict create]
  set patterns [need_env BUDGETS_UNITS]
  set stack [list [sta::top_instance]]
  set hierarchical {}
  while {[llength $stack] > 0} {
    set instance [lindex $stack end]
    set stack [lrange $stack 0 end-1]
    set children [$instance child_iterator]
    while {[$children has_next]} {
      set child [$children next]
      if {![$child is_leaf]} {
        lappend hierarchical $child
        lappend stack $child
      }
    }
    $children finish
  }
  set units {}
  foreach entry $patterns {
    lassign [split $entry =] unit pattern
    set matched 0
    foreach instance $hierarchical {
      if {[regexp -- $pattern [get_full_name $instance]]} {
        dict set ::unit_of [get_full_name $instance] $unit
        lappend units $instance
        incr matched
      }
    }
    if {$matched == 0} { fail "no instance of unit $unit matches $pattern" }
    puts "budgets-$name: unit $unit has $matched instances"
  }

  # Sort the units' boundary pins by the regions on their other side
  set entering [dict create]
  set leaving [dict create]
  foreach instance $units {
    set unit [dict get $::unit_of [get_full_name $instance]]
    set parent [region $instance]
    set pins [$instance pin_iterator]
    while {[$pins has_next]} {
      set pin [$pins next]
      if {[$pin port_name] in {clk rst_n}} { continue }
      set net [$pin net]
      if {$net eq "NULL"} { continue }
      if {[sta::pin_direction $pin] eq "input"} {
        foreach driver [sta::net_driver_pins $net] {
          set from [pin_region $driver]
          if {$from ne $unit} { dict lappend entering "$from>$unit" $pin }
        }
        continue
      }
      foreach load [sta::net_load_pins $net] {
        set into [pin_region $load]
        if {$into eq $parent || [string match "glue in *" $into] || $into eq "block port"} {
          dict lappend leaving "$unit>$into" $pin
        }
      }
    }
    $pins finish
  }

  # Sort the endpoints and startpoints by region
  set endpoints [dict create]
  foreach pin [sta::endpoints] {
    dict lappend endpoints [pin_region $pin] $pin
  }
  set startpoints [dict create]
  set ::glue_registers [dict create]
  foreach cell [all_registers -cells] {
    set region [region $cell]
    dict lappend startpoints $region $cell
    if {[string match "glue in *" $region]} { dict set ::glue_registers [get_full_name $cell] 1 }
  }

  set ::crossings {}
  set ::failures [dict create]

  # Paths into a unit from another unit, from glue or from the block ports, which end in that
  # unit. A path that runs on into a third unit is counted at its last crossing.
  dict for {key pins} $entering {
    lassign [split $key >] from unit
    set pins [lsort -unique $pins]
    if {![dict exists $endpoints $unit]} { continue }
    set ends [dict get $endpoints $unit]
    if {![string match "glue in *" $from]} {
      crossing "$from > $unit" -through $pins -to $ends
      continue
    }
    dict for {source drivers} [glue_sources $pins] {
      if {$source eq "block port"} {
        crossing "block port > $from > $unit" -from $drivers -through $pins -to $ends
      } elseif {[string match "glue in *" $source]} {
        crossing "$source > $unit" -from $drivers -through $pins -to $ends
      } else {
        crossing "$source > $from > $unit" -through $drivers -through $pins -to $ends
      }
    }
  }

  # Paths out of a unit into glue, the block ports or its parent's own logic
  dict for {key pins} $leaving {
    lassign [split $key >] unit into
    if {[dict exists $endpoints $into]} {
      crossing "$unit > $into" -through [lsort -unique $pins] -to [dict get $endpoints $into]
    }
  }

  # Paths that stay inside one unit
  set inside {}
  foreach unit [lsort -unique [dict values $::unit_of]] {
    if {![dict exists $startpoints $unit] || ![dict exists $endpoints $unit]} { continue }
    set path [worst_path -from [dict get $startpoints $unit] -to [dict get $endpoints $unit]]
    if {$path eq ""} { continue }
    lappend inside [list $unit [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
      [path_regions $path]]
  }

  # Write the tables
  if {[llength $::crossings] == 0} { fail "no path crosses a unit boundary" }
  out "## Paths across unit boundaries"
  out ""
  out "| Units | Worst slack (ps) | Startpoint | Endpoint | Regions on the path |"
  out "|---|---|---|---|---|"
  foreach row [lsort -real -index 1 $::crossings] {
    lassign $row label slack start end regions
    out "| $label | [ps $slack] | `$start` | `$end` | $regions |"
  }
  out ""
  out "## Failing paths across unit boundaries"
  out ""
  out "| Units | Worst slack (ps) | Endpoints | Startpoint | Endpoint | Regions on the path |"
  out "|---|---|---|---|---|---|"
  set rows {}
  dict for {key value} $::failures {
    lappend rows [concat $key $value]
  }
  foreach row [lsort -real -index 3 $rows] {
    lassign $row label start end slack count regions
    out "| $label | [ps $slack] | $count | `$start` | `$end` | $regions |"
  }
  if {[llength $rows] == 0} { out "| none | | | | | |" }
  out ""
  out "## Paths inside one unit"
  out ""
  out "| Unit | Worst slack (ps) | Startpoint | Endpoint | Regions on the path |"
  out "|---|---|---|---|---|"
  foreach row [lsort -real -index 1 $inside] {
    lassign $row unit slack start end regions
    out "| $unit | [ps $slack] | `$start` | `$end` | $regions |"
  }
  puts "budgets-$name: [llength $::crossings] crossing queries, [llength $rows] failing path groups"
}

if {$mode eq "unit"} {
  out "# Port budgets of $name (`$top`)"
  out ""
  unit_budgets
} elseif {$mode eq "block"} {
  out "# Port budgets across the units of $name (`$top`)"
  out ""
  block_budgets
} else {
  fail "unknown mode $mode"
}

close $report
puts "PASS budgets-$name"
