[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL imd_slot_ring.sv imd_slot_ring_check.sv imd_slot_ring_formal.sv --top imd_slot_ring_formal
prep -top imd_slot_ring_formal

[files]
../../rtl/imd_slot_ring.sv
imd_slot_ring_check.sv
imd_slot_ring_formal.sv
