# Router macro placement

# Every flit column (46 bits) gets a strip of its own, because the crossbar moves bit k of an
# input buffer only to bit k of an output bank. A strip stacks facing pairs: the two banks of
# each output, and the input buffers of two ports. The pins of a macro are on its left edge, so
# the left macro of each pair is mirrored and both face a 14 um channel that holds their
# drivers, hold buffers and tie cells. The backs of neighbouring strips share one halo.
set pin_pitch 20.142
set strip_pitch 30.24
set pair_pitch 17.28
set macro_width 6.08

# Collect the macros by port, bank and column
set block [ord::get_db_block]
set macros [dict create]
set columns 0
set ports 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {g_input\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> port column] } {
    dict set macros input $port $column $name
  } elseif {
    [regexp {g_output\\?\[(\d+)\\?\].*g_bank\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> \
      port bank column]
  } {
    dict set macros output$bank $port $column $name
  } else {
    error "router macros: $name is neither an input buffer nor an output bank"
  }
  set columns [expr {max($columns, $column + 1)}]
  set ports [expr {max($ports, $port + 1)}]
}

# List the pairs of one strip from bottom to top, the outputs of the lower ports first, then
# the input buffers, then the outputs of the upper ports, so each output sits near its edge
proc strip_pairs { macros ports column } {
  set lower [expr {$ports / 2}]
  set pairs {}
  for {set port 0} {$port < $lower} {incr port} {
    lappend pairs [list [dict get $macros output0 $port $column] \
      [dict get $macros output1 $port $column]]
  }
  for {set port 0} {$port < $ports} {incr port 2} {
    set right {}
    if { $port + 1 < $ports } {
      set right [dict get $macros input [expr {$port + 1}] $column]
    }
    lappend pairs [list [dict get $macros input $port $column] $right]
  }
  for {set port $lower} {$port < $ports} {incr port} {
    lappend pairs [list [dict get $macros output0 $port $column] \
      [dict get $macros output1 $port $column]]
  }
  return $pairs
}

# Center the strips in the core on the site grid, with rows of macros on M4 tracks
set rows [expr {$ports + ($ports + 1) / 2}]
set width [expr {($columns - 1) * $strip_pitch + $pin_pitch + $macro_width}]
set height [expr {$rows * $pair_pitch}]
set core [$block getCoreArea]
set core_x [expr {[$block dbuToMicrons [$core xMin]]}]
set core_y [expr {[$block dbuToMicrons [$core yMin]]}]
set core_width [expr {[$block dbuToMicrons [$core dx]]}]
set core_height [expr {[$block dbuToMicrons [$core dy]]}]
set origin_x [expr {0.054 * round(($core_x + ($core_width - $width) / 2) / 0.054)}]
set origin_y [expr {2.16 * round(($core_y + ($core_height - $height) / 2) / 2.16)}]
if { $origin_x < $core_x || $origin_y < $core_y } {
  error "router macros: $columns strips of $rows pairs need $width by $height um"
}

# Place each pair
for {set column 0} {$column < $columns} {incr column} {
  set x [expr {$origin_x + $column * $strip_pitch}]
  set y $origin_y
  foreach pair [strip_pairs $macros $ports $column] {
    lassign $pair left right
    set y_text [format %.3f $y]
    place_macro -macro_name $left -location [list [format %.3f $x] $y_text] -orientation MY
    if { $right ne {} } {
      set x_text [format %.3f [expr {$x + $pin_pitch}]]
      place_macro -macro_name $right -location [list $x_text $y_text] -orientation R0
    }
    set y [expr {$y + $pair_pitch}]
  }
}
puts "router macros: $columns strips of $rows pairs, [format %.2f $width] by\
  [format %.2f $height] um at ([format %.3f $origin_x], [format %.3f $origin_y])"
