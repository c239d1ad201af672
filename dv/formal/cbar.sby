[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL imd_pkg.sv imd_cbar.sv imd_cbar_check.sv imd_cbar_formal.sv --top imd_cbar_formal
prep -top imd_cbar_formal

[files]
../../rtl/imd_pkg.sv
../../rtl/imd_cbar.sv
imd_cbar_check.sv
imd_cbar_formal.sv
