[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL imd_pkg.sv imd_req_pkg.sv imd_scope_count.sv imd_scope.sv imd_scope_check.sv imd_scope_formal.sv --top imd_scope_formal
prep -top imd_scope_formal

[files]
../../rtl/imd_pkg.sv
../../rtl/imd_req_pkg.sv
../../rtl/imd_scope_count.sv
../../rtl/imd_scope.sv
imd_scope_check.sv
imd_scope_formal.sv
