# Control unit test

CTRL_BUILD := $(BUILD)/ctrl
# The testbench inlines every task call, so it compiles at -O0 to stay within a minute
CTRL_FLAGS ?= -CFLAGS -O0
CTRL_SOURCES := rtl/imd_pkg.sv rtl/imd_watchdog.sv rtl/imd_exit.sv rtl/imd_ctrl_errlog.sv rtl/imd_ctrl.sv dv/ctrl/imd_ctrl_ref_pkg.sv \
  dv/ctrl/imd_harness_driver.sv dv/ctrl/imd_ctrl_harness.sv dv/ctrl/imd_exit_harness.sv dv/ctrl/imd_ctrl_tb.sv

.PHONY: test-ctrl

# Verilator skips an unchanged build itself, and a changed configuration rebuilds
test-ctrl:
	@echo "test-ctrl: checking the register header"
	@cc -fsyntax-only -Wall -Wextra -Werror -pedantic -std=c11 -Isw dv/ctrl/regs_check.c
	@echo "test-ctrl: building"
	@mkdir -p $(CTRL_BUILD)
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) $(CTRL_FLAGS) $(CONFIG_DEFINES) --timescale 1ns/1ps \
	  --top-module imd_ctrl_tb --Mdir $(CTRL_BUILD) -o Vimd_ctrl_tb $(CTRL_SOURCES) \
	  > $(CTRL_BUILD)/build.log 2>&1 || { tail -40 $(CTRL_BUILD)/build.log; exit 1; }
	@echo "test-ctrl: running"
	@$(CTRL_BUILD)/Vimd_ctrl_tb $(TB_ARGS)
