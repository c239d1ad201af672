[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL imd_fifo.sv imd_fifo_check.sv imd_fifo_formal.sv --top imd_fifo_formal
prep -top imd_fifo_formal
memory_map

[files]
../../rtl/imd_fifo.sv
imd_fifo_check.sv
imd_fifo_formal.sv
