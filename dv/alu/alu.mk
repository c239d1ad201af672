# Atomic ALU and SECDED unit tests

ALU_BUILD := $(BUILD)/alu
ALU_SEED ?= 1
ALU_RTL := rtl/imd_pkg.sv rtl/imd_fp_pkg.sv rtl/imd_secded_enc.sv rtl/imd_secded_dec.sv \
  rtl/imd_amo_int.sv rtl/imd_fp_align.sv rtl/imd_fp_sum.sv rtl/imd_fp_round.sv
ALU_TESTS := secded amo_int fp

# The float reference must round in single precision with subnormals kept
ALU_C_FLAGS := -O2 -fno-fast-math $(if $(filter x86_64 i686 i386,$(shell uname -m)),-msse2 -mfpmath=sse)

.PHONY: test-alu lint-alu

# Lint the ALU modules alone
lint-alu:
	@echo "lint-alu: verilator"
	@$(VERILATOR) --lint-only -Wall dv/alu/alu_lint.vlt $(ALU_RTL) -Wno-MULTITOP
	@echo "lint-alu: slang"
	@slang -q $(ALU_RTL)
	@echo "PASS lint-alu"

# Build and run each testbench; any failure or missing PASS line fails the target
test-alu:
	@mkdir -p $(ALU_BUILD)
	@set -e; for t in $(ALU_TESTS); do \
	  echo "test-alu: building tb_$$t"; \
	  $(VERILATOR) --binary $(VERILATOR_FLAGS) -CFLAGS "$(ALU_C_FLAGS)" -MAKEFLAGS "OPT_FAST=-O2" \
	    -Mdir $(ALU_BUILD)/$$t dv/alu/alu_lint.vlt $(ALU_RTL) dv/alu/tb_$$t.sv \
	    $$( [ $$t = fp ] && echo dv/alu/fp_reference.c ) \
	    --top-module tb_$$t -o tb_$$t > $(ALU_BUILD)/build_$$t.log 2>&1 || \
	    { tail -30 $(ALU_BUILD)/build_$$t.log; echo "FAIL test-alu (tb_$$t did not build)"; exit 1; }; \
	done
	@set -e -o pipefail; for t in $(ALU_TESTS); do \
	  echo "test-alu: running tb_$$t"; \
	  $(ALU_BUILD)/$$t/tb_$$t +seed=$(ALU_SEED) 2>&1 | tee $(ALU_BUILD)/run_$$t.log || \
	    { echo "FAIL test-alu (tb_$$t)"; exit 1; }; \
	  grep -q "^PASS tb_$$t" $(ALU_BUILD)/run_$$t.log || { echo "FAIL test-alu (tb_$$t gave no PASS)"; exit 1; }; \
	done
	@echo "PASS test-alu"
