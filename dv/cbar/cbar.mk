# Cluster barrier unit test

CBAR_BUILD := $(BUILD)/cbar
CBAR_SOURCES := rtl/imd_pkg.sv rtl/imd_cbar.sv dv/formal/imd_cbar_check.sv dv/ctrl/imd_harness_driver.sv \
  dv/cbar/imd_cbar_harness.sv \
  dv/cbar/imd_cbar_tb.sv
# The run takes well under a second, so the C++ compiles without optimization
CBAR_CFLAGS ?= -O0

.PHONY: test-cbar

test-cbar: $(CBAR_BUILD)/Vimd_cbar_tb
	@echo "test-cbar: running 16, 7 and 2 SMs"
	@$(CBAR_BUILD)/Vimd_cbar_tb

$(CBAR_BUILD)/Vimd_cbar_tb: $(CBAR_SOURCES)
	@echo "test-cbar: building"
	@mkdir -p $(CBAR_BUILD)
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) -CFLAGS "$(CBAR_CFLAGS)" --timescale 1ns/1ps \
	  --top-module imd_cbar_tb \
	  --Mdir $(CBAR_BUILD) -o Vimd_cbar_tb $(CBAR_SOURCES) > $(CBAR_BUILD)/build.log 2>&1 || \
	  { tail -40 $(CBAR_BUILD)/build.log; echo "FAIL test-cbar (build)"; exit 1; }
