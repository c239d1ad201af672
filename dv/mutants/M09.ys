# Staging buffer picked after reset
# setup_buf is read only in the cycle after a command beat, and that beat always loads it, so
# its reset value is never seen. The proof leaves setup_buf and setup_go of the mutated copy
# unmatched and shows every other net of the coalescer equal by induction.

# Read the original
read_slang -D SYNTHESIS --dir-prefix gold/ -f gold/rtl/imd.f --top imd_req_coalesce
prep -top imd_req_coalesce
flatten
rename imd_req_coalesce gold
design -stash gold

# Read the mutated copy
read_slang -D SYNTHESIS --dir-prefix gate/ -f gate/rtl/imd.f --top imd_req_coalesce
prep -top imd_req_coalesce
flatten
rename imd_req_coalesce gate
cd gate
rename setup_buf setup_buf_mutated
rename setup_go setup_go_mutated
cd ..
design -stash gate

# Prove the two equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
