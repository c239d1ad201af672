# Imst-DSM clock and port constraints

# ASAP7 libraries are in picoseconds. The flow hands ABC the value of the first line that sets
# clk_period, so the name must stay.
set clk_period 1875.0
# A unit drives its outputs within 20% of the period and may use its inputs from 30%, so a
# crossing between two units leaves a tenth of the period for the wires and skew between them
set input_max [expr {0.3 * $clk_period}]
set output_max [expr {0.8 * $clk_period}]

# Hold at unit boundaries. Every output is held until the least clock-to-output time of an ASAP7
# flop at the fast corner (DFFHQNx1, 32.2 ps at 5 ps slew and 0.72 fF), and every input may change
# from that time less the clock skew between two units, so the two ends of a crossing agree. The
# skew allowance covers the clock latency spread of the unit layouts at the fast corner (up to
# 41.5 ps in the control unit after clock-tree synthesis and 31.8 ps in a routed unit) with room for
# the larger units, and make pnr fails a unit whose spread exceeds it.
# The timer adds only the load-dependent part of the driving cell's delay to an input, so the
# input delay stays the time at which the driver changes.
set flop_clock_to_output 32.0
set unit_skew 50.0
set output_min [expr {-$flop_clock_to_output}]
set input_min [expr {$flop_clock_to_output - $unit_skew}]

# Port drive and load. An input is driven by the platform's BUFx2 at its least slew, and an output
# carries four flop data pins (0.62 fF each at the fast corner) and 20 um of signal wire at
# 0.173 fF/um.
set driver_cell BUFx2_ASAP7_75t_R
set driver_slew 5.0
set port_load [expr {4 * 0.62 + 20 * 0.173}]

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Reference every port delay to the clock pin of a register of this unit. In the chip the
# register on the other side of a port is clocked from the same tree, so after clock-tree
# synthesis both ends of a port path see its insertion delay, while a delay against the ideal
# edge failed hold at every input register by that delay. With an ideal clock the pin sits on
# the edge, so timing before the tree is built does not change.
set io_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Port delays
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $io_reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $io_reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $io_reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $io_reference -min $output_min [all_outputs]
set_driving_cell -lib_cell $driver_cell -pin Y -input_transition_rise $driver_slew \
  -input_transition_fall $driver_slew $data_inputs
set_load $port_load [all_outputs]

# Bank grant loop of the target. The heads' offer registers feed the arbiter, whose grants load
# the bank port registers and clear the granted words in the heads in the same cycle, so the loop
# crosses two unit boundaries in one period and has its own split, with a tenth of the period
# for wires at each crossing. The operation that enters the atomic pipeline only loads registers
# of the core, so it is due later than the grants. The arbiter takes only the write flag of the
# round stage from the atomic unit, under the general rule.
set offer_ready [expr {0.07 * $clk_period}]
set grant_ready [expr {0.63 * $clk_period}]
set enter_ready [expr {0.70 * $clk_period}]
set loop_wires [expr {0.1 * $clk_period}]
set grant_loop {
  imd_target_arb {
    offer_in {op_valid_i op_i plain_banks_i pair_banks_i}
    grant_out {op_grant_o op_read_banks_o plain_grant_o}
    enter_out {enter_o enter_op_o}
  }
  imd_target_flit {
    offer_out {plain_banks_o pair_banks_o plain_write_o row_o write_code_o op_valid_o op_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_target_flit_bulk {
    offer_out {plain_banks_o pair_banks_o plain_write_o row_o write_code_o op_valid_o op_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_target_flit_own {
    offer_out {plain_banks_o pair_banks_o plain_write_o row_o write_code_o op_valid_o op_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_target_warp {
    offer_out {plain_banks_o rows_o plain_write_o write_code_o op_valid_o op_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_target_warp_head {
    offer_out {head_write_o op_valid_o op_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_target_warp_picks {
    offer_out {offer_valid_o offer_row_o offer_code_o}
    grant_in {plain_grant_i op_grant_i}
  }
  imd_txbar {
    offer_out {op_valid_o op_o}
    grant_in {op_grant_i}
  }
  imd_target_core {
    offer_out {scrub_valid_o scrub_op_o}
    offer_in {plain_write_i plain_rows_i plain_code_i}
    grant_in {op_read_banks_i plain_grant_i scrub_grant_i}
    enter_in {op_grant_i op_i}
  }
}

proc loop_ports {names} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      set found [get_ports -quiet "${name}\[*\]"]
    }
    if {[llength $found] == 0} {
      error "grant loop port $name not found"
    }
    lappend ports {*}$found
  }
  return $ports
}

proc loop_output {loop class ready} {
  global clk_period io_reference
  if {[dict exists $loop $class]} {
    set_output_delay -clock clk -reference_pin $io_reference -max [expr {$clk_period - $ready}] \
      [loop_ports [dict get $loop $class]]
  }
}

proc loop_input {loop class ready} {
  global io_reference loop_wires
  if {[dict exists $loop $class]} {
    set_input_delay -clock clk -reference_pin $io_reference -max [expr {$ready + $loop_wires}] \
      [loop_ports [dict get $loop $class]]
  }
}

set design [current_design]
if {[dict exists $grant_loop $design]} {
  set loop [dict get $grant_loop $design]
  loop_output $loop offer_out $offer_ready
  loop_input $loop offer_in $offer_ready
  loop_output $loop grant_out $grant_ready
  loop_input $loop grant_in $grant_ready
  loop_output $loop enter_out $enter_ready
  loop_input $loop enter_in $enter_ready
}

# Handshakes between the request agent's parts. The agent is laid out as its parts, which hand
# each other the selected flit, its tracker, its lane data and the merged completions within the
# cycle, so each handshake has a named split taken from the logic measured on both sides at 16
# SMs. A ready is the time by which the driving part has the signal, and the reading part sees
# it a tenth of the period later. No split covers a path back into the part it started from,
# because the tracker count and the context room that the coalescer reads back are registered
# there, and the reassembler's ready to the completion merge does not wait on the merge's valid.
# The image write starts at the agent's issue port and the merge at the completion ports, both
# under the general input delay, and the merge ready starts at the warp response ready.
set agent_ready {
  select        0.61
  context       0.48
  room          0.16
  tracker_count 0.35
  tag           0.25
  context_room  0.27
  image_write   0.635
  image_read    0.29
  flit          0.66
  note          0.24
  free          0.33
  drained       0.31
  merge_valid   0.48
  merge         0.63
  merge_ready   0.54
}
set agent_wires [expr {0.1 * $clk_period}]
set agent_split {
  imd_req_coalesce {
    out {
      select {select_o select_buf_o select_lanes_o select_last_o select_own_o select_addr_o
        select_dest_o select_cmd_o select_size_o select_offset_o alloc_o alloc_posted_o
        alloc_write_o walk_valid_o walk_lanes_o walk_last_o ctx_op_o ctx_warp_o ctx_size_o
        ctx_last_beat_o ctx_has_flits_o ctx_lane_status_o ctx_lane_offset_o}
      context {ctx_valid_o}
      image_write {image_write_o image_write_buf_o image_positions_o image_data_o}
    }
    in {
      room {flit_room_i}
      tracker_count {alloc_ready_i}
      context_room {ctx_room_i}
      drained {drained_i}
    }
  }
  imd_req_image {
    out {
      image_read {read_image_o}
    }
    in {
      select {select_buf_i}
      image_write {write_i write_buf_i write_position_i write_image_i}
    }
  }
  imd_req_gather {
    out {
      flit {flit_o}
      note {note_o}
    }
    in {
      tag {select_tag_i}
      select {select_i select_buf_i select_lanes_i select_last_i select_own_i select_addr_i
        select_dest_i select_cmd_i select_size_i select_offset_i}
      image_read {image_i}
    }
  }
  imd_req_tracker {
    out {
      tracker_count {alloc_ready_o}
      tag {alloc_tag_o}
    }
    in {
      select {alloc_i alloc_posted_i alloc_write_i}
      note {note_i}
      free {free_i free_tag_i}
    }
  }
  imd_req_reassemble {
    out {
      context_room {ctx_room_o}
      free {free_o free_tag_o}
      merge_ready {side_done_ready_o}
    }
    in {
      select {ctx_op_i ctx_warp_i ctx_size_i ctx_last_beat_i ctx_has_flits_i ctx_lane_status_i
        ctx_lane_offset_i walk_valid_i walk_lanes_i walk_last_i}
      context {ctx_valid_i}
      tag {walk_tag_i}
      merge_valid {side_done_valid_i}
      merge {side_done_i}
    }
  }
  imd_req_send {
    out {
      room {room_o}
      drained {drained_o}
    }
    in {
      flit {push_flit_i}
    }
  }
  imd_req_done {
    out {
      merge_valid {merged_valid_o}
      merge {merged_o}
    }
    in {
      merge_ready {merged_ready_i}
    }
  }
}

proc agent_ports {names} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      set found [get_ports -quiet "${name}\[*\]"]
    }
    if {[llength $found] == 0} {
      error "request agent split port $name not found"
    }
    lappend ports {*}$found
  }
  return $ports
}

set agent_design [current_design]
if {[dict exists $agent_split $agent_design]} {
  dict for {direction classes} [dict get $agent_split $agent_design] {
    dict for {split names} $classes {
      set ready [expr {[dict get $agent_ready $split] * $clk_period}]
      if {$direction eq "out"} {
        set_output_delay -clock clk -reference_pin $io_reference -max \
          [expr {$clk_period - $ready}] [agent_ports $names]
      } else {
        set_input_delay -clock clk -reference_pin $io_reference -max \
          [expr {$ready + $agent_wires}] [agent_ports $names]
      }
    }
  }
}

# Check the port ends
# Refuse the constraints unless every data input has a driving cell and every output a load, and
# unless the earliest change that any input may see, plus the skew allowance, is no later than the
# earliest change that every output is held to. The constraints are read back from the timer, so
# a later command that overrides a port is checked as well.
proc check_port_ends {inputs outputs} {
  global unit_skew
  set channel [file tempfile written .sdc]
  close $channel
  write_sdc -no_timestamp $written
  set channel [open $written]
  set lines [split [read $channel] "\n"]
  close $channel
  file delete $written

  # Collect the written port settings
  set driven {}
  set loaded {}
  set input_min {}
  set output_min {}
  foreach line $lines {
    if {![regexp {\[get_ports \{([^\}]*)\}\]$} $line -> port]} {
      continue
    }
    regexp {^set_\w+ (-?[0-9.]+) } $line -> value
    switch -glob -- $line {
      "set_driving_cell *" { dict set driven $port 1 }
      "set_load *" { dict set loaded $port 1 }
      "set_input_delay *" {
        if {[string match "* -max *" $line]} {
          continue
        }
        if {![dict exists $input_min $port] || $value > [dict get $input_min $port]} {
          dict set input_min $port $value
        }
      }
      "set_output_delay *" {
        if {[string match "* -max *" $line]} {
          continue
        }
        if {![dict exists $output_min $port] || $value < [dict get $output_min $port]} {
          dict set output_min $port $value
        }
      }
    }
  }

  # Find the latest input change and the earliest output hold
  set faults {}
  set latest_change {}
  foreach port $inputs {
    set name [get_full_name $port]
    if {![dict exists $driven $name]} {
      lappend faults "input $name has no driving cell"
    }
    if {![dict exists $input_min $name]} {
      lappend faults "input $name has no minimum delay"
    } elseif {$latest_change eq {} || [dict get $input_min $name] > $latest_change} {
      set latest_change [dict get $input_min $name]
    }
  }
  set earliest_hold {}
  foreach port $outputs {
    set name [get_full_name $port]
    if {![dict exists $loaded $name]} {
      lappend faults "output $name has no load"
    }
    if {![dict exists $output_min $name]} {
      lappend faults "output $name has no minimum delay"
    } elseif {$earliest_hold eq {} || -[dict get $output_min $name] < $earliest_hold} {
      set earliest_hold [expr {0.0 - [dict get $output_min $name]}]
    }
  }

  # Compare the two ends of a crossing
  if {$latest_change ne {} && $earliest_hold ne {} &&
      $latest_change + $unit_skew > $earliest_hold + 0.05} {
    set faults [linsert $faults 0 [format "inputs may change from %.1f ps with %.1f ps of skew,\
      but outputs are held only until %.1f ps" $latest_change $unit_skew $earliest_hold]]
  }
  if {[llength $faults] > 0} {
    set shown [join [lrange $faults 0 3] {, }]
    error "port constraints of [current_design] refused with [llength $faults] faults: $shown"
  }
  puts "sdc: port ends of [current_design] agree on [llength $inputs] inputs and\
    [llength $outputs] outputs"
}

check_port_ends $data_inputs [all_outputs]
