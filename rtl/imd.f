rtl/imd_pkg.sv
rtl/imd_fp_pkg.sv
rtl/imd_fifo.sv
rtl/imd_credit.sv
rtl/imd_reset_sync.sv
rtl/imd_sram_1rw.sv
rtl/imd_sram_1r1w.sv
rtl/imd_secded_enc.sv
rtl/imd_secded_dec.sv
rtl/imd_amo_int.sv
rtl/imd_fp_align.sv
rtl/imd_fp_sum.sv
rtl/imd_fp_round.sv
