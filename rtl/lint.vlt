`verilator_config

// The synchronizer's stages are one vector, whose last bit resets the design asynchronously
// while the first bit shifts into it
lint_off -rule SYNCASYNCNET -file "*/imd_reset_sync.sv"

// Package helpers read one field of the configuration or address they are given
lint_off -rule UNUSEDSIGNAL -file "*/imd_pkg.sv"

// The response network has one channel, so its channel output is not used
lint_off -rule PINCONNECTEMPTY -file "*/imd_top.sv" -match "*out_channel_o*"
