# Target agent unit test

TARGET_BUILD := $(BUILD)/target
TARGET_RTL := rtl/imd_pkg.sv rtl/imd_fp_pkg.sv rtl/imd_target_pkg.sv rtl/imd_fifo.sv rtl/imd_rr_arb.sv \
  rtl/imd_sram_1rw.sv rtl/imd_secded_enc.sv rtl/imd_secded_dec.sv rtl/imd_amo_int.sv \
  rtl/imd_fp_align.sv rtl/imd_fp_sum.sv rtl/imd_fp_round.sv rtl/imd_atomic.sv \
  rtl/imd_target_flit.sv rtl/imd_target_warp_load.sv rtl/imd_target_warp_bank.sv \
  rtl/imd_target_warp_picks.sv rtl/imd_target_warp_head.sv \
  rtl/imd_target_warp.sv rtl/imd_slot_ring.sv rtl/imd_target_rsp.sv \
  rtl/imd_target_lrsp_slots.sv rtl/imd_target_lrsp_lanes.sv \
  rtl/imd_target_lrsp.sv rtl/imd_txbar.sv \
  rtl/imd_target_bulk.sv rtl/imd_target_arb.sv rtl/imd_target_core.sv rtl/imd_target_banks.sv \
  rtl/imd_target_ingress.sv rtl/imd_target_merge.sv rtl/imd_target.sv
TARGET_TB := dv/target/imd_target_ref_pkg.sv dv/target/imd_target_tb.sv dv/formal/imd_slot_ring_check.sv dv/formal/imd_txbar_check.sv dv/formal/imd_target_bind.sv
TARGET_DEPS := $(TARGET_RTL) $(TARGET_TB) dv/target/imd_target_tests.svh dv/target/imd_target_fp.c
TARGET_DEPS += dv/target/imd_target_tests_model.svh

# The default build and a 16-bank, 96 KiB build without ECC, or the configuration given
target_comma := ,
TARGET_GIVEN := given_c$(CLUSTER_SMS)_k$(SMEM_KIB)_b$(BANKS)_t$(TRACKERS)$(subst -,_,$(subst $(target_comma),,$(FEATURES)))
TARGET_DEFINES_default := $(CONFIG_DEFINES)
TARGET_DEFINES_banks16_noecc := +define+IMD_CLUSTER_SMS=4 +define+IMD_SMEM_KIB=96 \
  +define+IMD_BANKS=16 +define+IMD_NO_ECC
TARGET_DEFINES_$(TARGET_GIVEN) := $(CONFIG_DEFINES)
TARGET_RUN := $(if $(CONFIG_GIVEN),$(TARGET_GIVEN),default banks16_noecc)

# Verilated code is compiled without optimization: the run is short and the build dominates
TARGET_CFLAGS := -O0 -msse2 -mfpmath=sse
# Verilator inlines each task at every call site and unrolls the lane and word loops in every
# copy, which made each test megabytes of C++; the unroll limit keeps those loops rolled
TARGET_VERILATOR_FLAGS := --unroll-count 4

.PHONY: test-target

test-target: $(foreach c,$(TARGET_RUN),$(TARGET_BUILD)/$(c)/Vimd_target_tb)
	@failed=0; for c in $(TARGET_RUN); do \
	  echo "test-target: running $$c"; \
	  $(TARGET_BUILD)/$$c/Vimd_target_tb +seed=1 $(TB_ARGS) || failed=1; \
	done; exit $$failed

$(TARGET_BUILD)/%/Vimd_target_tb: $(TARGET_DEPS)
	@echo "test-target: building $*"
	@mkdir -p $(TARGET_BUILD)/$*
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) $(TARGET_VERILATOR_FLAGS) --timescale 1ns/1ps --top-module imd_target_tb \
	  -Idv/target $(TARGET_DEFINES_$*) --Mdir $(TARGET_BUILD)/$* -o Vimd_target_tb \
	  -CFLAGS "$(TARGET_CFLAGS)" $(TARGET_RTL) $(TARGET_TB) \
	  $(ROOT)/dv/target/imd_target_fp.c > $(TARGET_BUILD)/$*/build.log 2>&1 || \
	  { tail -40 $(TARGET_BUILD)/$*/build.log; echo "FAIL test-target (build $*)"; exit 1; }
