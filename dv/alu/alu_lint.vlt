`verilator_config
// The shared package holds constants and helpers for every unit, so a unit alone leaves most unused
lint_off -rule UNUSEDPARAM -file "*/imd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/imd_pkg.sv"
