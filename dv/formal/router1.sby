[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL imd_pkg.sv imd_fifo.sv imd_credit.sv imd_age_arb.sv imd_sram_1r1w.sv imd_router_queue.sv imd_router_output.sv imd_mcast.sv imd_router.sv imd_router_check.sv imd_router_formal.sv --top imd_router_formal -G Channels=1
prep -top imd_router_formal

[files]
../../rtl/imd_pkg.sv
../../rtl/imd_fifo.sv
../../rtl/imd_credit.sv
../../rtl/imd_age_arb.sv
../../rtl/imd_sram_1r1w.sv
../../rtl/imd_router_queue.sv
../../rtl/imd_router_output.sv
../../rtl/imd_mcast.sv
../../rtl/imd_router.sv
imd_router_check.sv
imd_router_formal.sv
