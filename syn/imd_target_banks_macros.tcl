# Bank macro placement of the target banks

# Place the 32 banks in two rows of eight pairs. The pins of a macro are on its left edge, so
# the left macro of each pair is mirrored and both face a 14 um channel that holds their
# drivers and hold buffers. The backs of neighbouring pairs share one halo.
set pair_pitch 58.644
set pin_pitch 34.344
set row_y {12.15 208.71}

for {set bank 0} {$bank < 32} {incr bank} {
  set position [expr {$bank % 16}]
  set x [expr {12.15 + ($position / 2) * $pair_pitch + ($position % 2) * $pin_pitch}]
  set y [lindex $row_y [expr {$bank / 16}]]
  set orientation [expr {$position % 2 ? "R0" : "MY"}]
  set name [format {g_bank\[%d\].u_sram.g_row\[0\].g_column\[0\].u_macro} $bank]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
