`verilator_config

// Assertions sample the asynchronous reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// Package helpers read one field of the configuration or address they are given
lint_off -rule UNUSEDSIGNAL -file "*/imd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/imd_pkg.sv"

// The response network has one channel, so its channel output is not used
lint_off -rule PINCONNECTEMPTY -file "*/imd_top.sv" -match "*out_channel_o*"

// The scope, barrier, bulk and exit units are not built, so their node inputs are not used yet
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*l1_drain_ack_i*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*l1_inv_ack_i*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*hold_dest_i*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*cbar_release_i*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*side_cmd*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*write_sent*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*write_acked*"
lint_off -rule UNUSEDSIGNAL -file "*/imd_node.sv" -match "*_idle*"
