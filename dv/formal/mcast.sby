[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL imd_pkg.sv imd_mcast.sv imd_mcast_check.sv imd_mcast_formal.sv --top imd_mcast_formal
prep -top imd_mcast_formal

[files]
../../rtl/imd_pkg.sv
../../rtl/imd_mcast.sv
imd_mcast_check.sv
imd_mcast_formal.sv
