# Code and functional coverage of the 4-SM top-level tests

COV_CONFIG := 4sm_64k
COV_BUILD := $(BUILD)/coverage
COV_TB := $(COV_BUILD)/Vimd_tb_top
COV_TESTS := $(call top_cases,all)
COV_TARGET ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_SOURCES := $(TOP_TB_SOURCES) dv/tb/imd_tb_cover.sv
COV_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COV_CXX_OPT ?= $(TOP_CXX_OPT)

# Unit testbenches with their own sources, top module, flags and run arguments. They double the
# compile time of the target, so they join only with COV_WITH_UNITS=1.
COV_WITH_UNITS ?= 0
COV_UNITS ?= $(if $(filter 1,$(COV_WITH_UNITS)),router cbar ctrl secded amo_int fp)
COV_UNIT_SOURCES_router := $(ROUTER_SOURCES)
COV_UNIT_SOURCES_cbar := $(CBAR_SOURCES)
COV_UNIT_SOURCES_ctrl := $(CTRL_SOURCES)
COV_UNIT_SOURCES_secded := dv/alu/alu_lint.vlt $(ALU_RTL) dv/alu/tb_secded.sv
COV_UNIT_SOURCES_amo_int := dv/alu/alu_lint.vlt $(ALU_RTL) dv/alu/tb_amo_int.sv
COV_UNIT_SOURCES_fp := dv/alu/alu_lint.vlt $(ALU_RTL) dv/alu/tb_fp.sv $(ROOT)/dv/alu/fp_reference.c
COV_UNIT_TOP_router := imd_router_tb
COV_UNIT_TOP_cbar := imd_cbar_tb
COV_UNIT_TOP_ctrl := imd_ctrl_tb
COV_UNIT_TOP_secded := tb_secded
COV_UNIT_TOP_amo_int := tb_amo_int
COV_UNIT_TOP_fp := tb_fp
COV_UNIT_FLAGS_ctrl := $(CTRL_FLAGS) $(CONFIG_DEFINES)
COV_UNIT_FLAGS_secded := -CFLAGS "$(ALU_C_FLAGS)"
COV_UNIT_FLAGS_amo_int := -CFLAGS "$(ALU_C_FLAGS)"
COV_UNIT_FLAGS_fp := -CFLAGS "$(ALU_C_FLAGS)"
COV_UNIT_ARGS_secded := +seed=$(ALU_SEED)
COV_UNIT_ARGS_amo_int := +seed=$(ALU_SEED)
COV_UNIT_ARGS_fp := +seed=$(ALU_SEED)

COV_RUNS := $(COV_TESTS) $(addprefix unit_,$(COV_UNITS))
COV_TOP_RESULTS := $(foreach t,$(COV_TESTS),$(COV_BUILD)/run/$(t)/$(t).result)
COV_UNIT_RESULTS := $(patsubst %,$(COV_BUILD)/run/unit_%/result,$(COV_UNITS))
COV_UNIT_TBS := $(patsubst %,$(COV_BUILD)/unit_%/Vtb,$(COV_UNITS))

.PHONY: coverage

# The top-level results count as the tests of the coverage configuration, so a failed test
# fails the target after the report. Tests that fail stop at $$fatal and write no data, so only
# passing tests count toward the figures.
coverage: $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS)
	@rm -f $(COV_BUILD)/merged.dat
	@dats=$$(ls $(COV_BUILD)/run/*/coverage.dat 2>/dev/null); \
	  echo "coverage: merging $$(echo $$dats | wc -w) data files"; \
	  [ -z "$$dats" ] || verilator_coverage --write $(COV_BUILD)/merged.dat $$dats > /dev/null
	@python3 dv/coverage/report.py --data $(COV_BUILD)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --runs $(COV_BUILD)/run --tests "$(COV_RUNS)" --target $(COV_TARGET) \
	  --misses $(COV_BUILD)/misses.txt
	@cat $(COV_TOP_RESULTS) $(COV_UNIT_RESULTS) > $(COV_BUILD)/summary.txt
	@echo "coverage: $$(grep -c '^PASS' $(COV_BUILD)/summary.txt) tests passed, $$(grep -c '^FAIL' $(COV_BUILD)/summary.txt) failed"
	@! grep -q '^FAIL' $(COV_BUILD)/summary.txt

# Only the RTL is instrumented, so the testbench compiles as in the plain build. A failed build
# leaves a marker, so every test of the configuration fails by name.
$(COV_TB): $(TOP_TB_DEPS) $(TOP_RTL_DEPS) dv/tb/imd_tb_cover.sv dv/coverage/coverage.vlt
	@mkdir -p $(COV_BUILD)
	@echo "coverage: building the $(COV_CONFIG) testbench"
	@rm -f $@ $(COV_BUILD)/build.failed
	+@TIMEFORMAT='%U %S'; \
	{ time { $(VERILATOR) $(TOP_VERILATOR_FLAGS) $(COV_FLAGS) --main --exe $(TOP_DEFINES_$(COV_CONFIG)) \
	      $(TOP_RTL) $(COV_SOURCES) -Mdir $(COV_BUILD)/obj -o ../Vimd_tb_top && \
	    $(call top_cxx_make,$(COV_BUILD)/obj,$(COV_CXX_OPT)); } \
	  > $(COV_BUILD)/build.log 2>&1; } 2> $(COV_BUILD)/build.time; status=$$?; \
	cpu=$$(awk '{printf "%.0f", $$1 + $$2}' $(COV_BUILD)/build.time); \
	if [ $$status -eq 0 ]; then echo "coverage: built the $(COV_CONFIG) testbench in $$cpu s CPU"; else \
	  tail -20 $(COV_BUILD)/build.log; \
	  echo "coverage: build failed after $$cpu s CPU, see build/coverage/build.log"; \
	  touch $(COV_BUILD)/build.failed; printf '#!/bin/sh\nexit 1\n' > $@; chmod +x $@; fi

$(COV_UNIT_TBS): $(COV_BUILD)/unit_%/Vtb: dv/coverage/coverage.vlt $(TOP_RTL_DEPS) \
  $(wildcard dv/router/* dv/cbar/* dv/ctrl/* dv/alu/* dv/formal/*)
	@mkdir -p $(@D)
	@echo "coverage: building the $* unit testbench"
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) $(COV_FLAGS) --timescale 1ns/1ps $(COV_UNIT_FLAGS_$*) \
	  --top-module $(COV_UNIT_TOP_$*) -Mdir $(@D)/obj -o ../Vtb $(COV_UNIT_SOURCES_$*) \
	  > $(@D)/build.log 2>&1 || \
	  { tail -20 $(@D)/build.log; echo "coverage: build of $* failed, see $(@D)/build.log"; exit 1; }

# Run each top-level test in its own folder, where the simulator leaves coverage.dat. Results are
# never reused.
define cov_run_rule
$(COV_BUILD)/run/$(1)/$(1).result: $(COV_TB) top-force
	@$$(call top_run,$(COV_CONFIG),$(1),$(COV_BUILD)/run/$(1),$(COV_TB),$(COV_BUILD)/build.failed)
endef
$(foreach t,$(COV_TESTS),$(eval $(call cov_run_rule,$(t))))

$(COV_UNIT_RESULTS): $(COV_BUILD)/run/unit_%/result: $(COV_BUILD)/unit_%/Vtb top-force
	@mkdir -p $(@D)
	@echo "coverage: running the $* unit testbench"
	@cd $(@D) && rm -f coverage.dat && timeout $(TOP_TIMEOUT) $(COV_BUILD)/unit_$*/Vtb $(COV_UNIT_ARGS_$*) > run.log 2>&1 \
	  && echo "PASS unit_$*" | tee result || echo "FAIL unit_$*: exit $$?, see $(@D)/run.log" | tee result
