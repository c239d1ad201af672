# Glue of the 4-SM block on ASAP7

yosys -import

set lib_dir $::env(GATE_LIB_DIR)
set out_dir $::env(GATE_WORK)
set dff_lib [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set libs {}
foreach group {AO INVBUF OA SIMPLE SEQ} {
  lappend libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $libs {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
  lappend lib_args -liberty $lib
}

# Read the RTL and keep every unit as a black box with its ports
read_slang -D SYNTHESIS -D IMD_CLUSTER_SMS=4 -D IMD_SMEM_KIB=64 -D IMD_BANKS=32 \
  -D IMD_TRACKERS=64 --keep-hierarchy --ignore-assertions -f rtl/imd.f --top imd_top
set units {}
foreach unit {imd_req_agent imd_target imd_bulk imd_scope imd_router imd_ctrl imd_cbar} {
  lappend units "$unit\$*"
}
blackbox {*}$units
hierarchy -check -top imd_top

# Map the rest as the flow does, keeping one module per node
setattr -mod -set keep_hierarchy 1 imd_node\$*
synth -top imd_top -flatten
dfflibmap -liberty $dff_lib {*}$dont_use
opt
setundef -zero
abc {*}$lib_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
check -assert -mapped
tee -o $out_dir/glue_stat.txt stat {*}$lib_args

write_verilog -noattr -nohex -nodec $out_dir/glue.v
# Boxed modules need the = prefix to be selected
select {*}[lmap unit $units { string cat = $unit }]
write_verilog -noattr -blackboxes -selected $out_dir/glue_units.v
select -clear
