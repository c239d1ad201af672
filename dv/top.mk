# Top-level testbench: one Verilator binary per build configuration

TOP_TB_SOURCES := dv/model/imd_ref_pkg.sv dv/tb/imd_tb_pkg.sv dv/model/imd_order_pkg.sv dv/tb/imd_tb_issue.sv \
  dv/tb/imd_tb_lmem.sv dv/tb/imd_tb_l1.sv dv/tb/imd_tb_apb.sv dv/tb/imd_tb_top.sv dv/formal/imd_scope_check.sv dv/formal/imd_scope_bind.sv
TOP_TB_DEPS := $(TOP_TB_SOURCES) $(wildcard dv/tb/*.svh) dv/tests/cases/top_tests.txt
TOP_RTL ?= -f $(RTL_F)
TOP_RTL_DEPS ?= $(wildcard rtl/*.sv rtl/*.f)
# Verilator inlines every task and function at each call site and unrolls short loops, which
# turns the lane loops of the tests into megabytes of C++; the unroll limit keeps the build short.
# Code that runs once (constructors, random initial values) is a third of the C++ and compiles
# at -O0, which halves its compile time and costs nothing at run time.
TOP_VERILATOR_FLAGS := $(VERILATOR_CORE_FLAGS) -Wno-lint -Wno-style -Wno-TIMESCALEMOD --unroll-count 4 \
  --top-module imd_tb_top +incdir+dv/tb
TOP_CXX_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0

# Compile the C++ of a Verilator output folder. Files that define nothing but coroutines hold the
# test tasks, inlined at every call, about 24 MB of C++ in every configuration. They are moved to
# the slow classes, because at OPT_SLOW they compile in 40% of the time and the runs spend their
# time in the RTL. Verilator puts the tasks in the root class or, when it keeps the testbench
# module apart, in that module's class, so every class file is searched.
define top_cxx_make
cd $(1) && \
tests=$$(awk '/^[A-Za-z][^ ]* [A-Za-z].*\(.*\{$$/ {n[FILENAME] += ($$1 == "VlCoroutine") ? 1 : 1000000} \
  END {for (f in n) if (n[f] < 1000000) {sub(/\.cpp$$/, "", f); print f}}' Vimd_tb_top_*[0-9].cpp \
  | sort) && \
fast=$$(sed -n '/^VM_CLASSES_FAST += /,/^$$/p' Vimd_tb_top_classes.mk | sed '1d;s/[ \\]//g' | grep . \
  | grep -vxF "$$tests") && \
slow=$$(sed -n '/^VM_CLASSES_SLOW += /,/^$$/p' Vimd_tb_top_classes.mk | sed '1d;s/[ \\]//g' | grep .) && \
echo "C++: $$(echo $$tests | wc -w) test files at OPT_SLOW" && \
$(MAKE) --no-print-directory -f Vimd_tb_top.mk $(2) VM_CLASSES_FAST="$$(echo $$fast)" \
  VM_CLASSES_SLOW="$$(echo $$slow $$tests)"
endef

TOP_TIMEOUT ?= 600

# Build configurations of the matrix
TOP_CONFIGS := 16sm_256k 4sm_64k 7sm_96k 2sm_128k 8sm_nofeat
TOP_DEFINES_16sm_256k := +define+IMD_CLUSTER_SMS=16 +define+IMD_SMEM_KIB=256 \
  +define+IMD_BANKS=32 +define+IMD_TRACKERS=64
TOP_DEFINES_4sm_64k := +define+IMD_CLUSTER_SMS=4 +define+IMD_SMEM_KIB=64 \
  +define+IMD_BANKS=32 +define+IMD_TRACKERS=64
TOP_DEFINES_7sm_96k := +define+IMD_CLUSTER_SMS=7 +define+IMD_SMEM_KIB=96 \
  +define+IMD_BANKS=16 +define+IMD_TRACKERS=32
TOP_DEFINES_2sm_128k := +define+IMD_CLUSTER_SMS=2 +define+IMD_SMEM_KIB=128 \
  +define+IMD_BANKS=32 +define+IMD_TRACKERS=128
TOP_DEFINES_8sm_nofeat := +define+IMD_CLUSTER_SMS=8 +define+IMD_SMEM_KIB=256 \
  +define+IMD_BANKS=32 +define+IMD_TRACKERS=64 +define+IMD_NO_MCAST +define+IMD_NO_FPAMO \
  +define+IMD_NO_ECC

# A configuration given on the command line replaces the matrix
comma := ,
ifneq ($(CONFIG_GIVEN),)
TOP_GIVEN := $(CLUSTER_SMS)sm_$(SMEM_KIB)k_$(BANKS)b_$(TRACKERS)t$(subst $(comma),,$(subst -,_no,$(FEATURES)))
TOP_CONFIGS := $(TOP_GIVEN)
TOP_DEFINES_$(TOP_GIVEN) := $(CONFIG_DEFINES)
endif

# Test list: label, test, seed, configuration group, extra plusargs. Tests of the group "all"
# run on every build of the matrix. In test-top the 16-SM build runs only the group "full" (the
# throughput measurements) and the tests of TOP_FULL_ALSO, because the rest of "all" would add
# a sixth to the CPU time of make ci. test-full runs every test of the list on the 16-SM build,
# outside CI. TOP_ONLY picks labels out of the list.
TOP_CASES := dv/tests/cases/top_tests.txt
TOP_FULL_CONFIG := 16sm_256k
TOP_FULL_ALSO := latency random order_mp order_sb order_iriw order_cbar order_txbar cbar_latency mcast16k copy_bandwidth copy_tile \
  own_order l1_reset local_release
TOP_ONLY ?=
top_cases = $(shell awk -v c=$(1) '!/^\#/ && NF >= 4 && $$4 == c {print $$1}' $(TOP_CASES))
top_every_case = $(shell awk '!/^\#/ && NF >= 4 {print $$1}' $(TOP_CASES))
top_case_field = $(shell awk -v l=$(2) -v n=$(3) '!/^\#/ && $$1 == l {print $$n; exit}' $(TOP_CASES))
top_full = $(filter $(TOP_FULL_CONFIG),$(1))
top_list = $(if $(call top_full,$(1)),$(call top_cases,full) $(filter $(TOP_FULL_ALSO),$(call top_cases,all)),\
  $(call top_cases,all))
top_select = $(if $(TOP_ONLY),$(filter $(subst $(comma), ,$(TOP_ONLY)),$(1)),$(1))

TOP_RESULTS := $(foreach c,$(TOP_CONFIGS),$(foreach t,$(call top_select,$(call top_list,$(c))),\
  $(BUILD)/top_$(c)/$(t).result))
TOP_FULL_RESULTS := $(foreach t,$(call top_select,$(call top_every_case)),\
  $(BUILD)/top_$(TOP_FULL_CONFIG)/$(t).result)

.PHONY: test-top test-full top-build top-force
.SECONDARY:

test-top: $(TOP_RESULTS)
	@$(if $(TOP_RESULTS),,echo "FAIL test-top: no test in $(TOP_CASES) matches '$(TOP_ONLY)'"; exit 1)
	@cat $(TOP_RESULTS) > $(BUILD)/top-summary.txt
	@echo "top: $$(grep -c '^PASS' $(BUILD)/top-summary.txt) passed, $$(grep -c '^FAIL' $(BUILD)/top-summary.txt) failed, summary in build/top-summary.txt"
	@! grep -q '^FAIL' $(BUILD)/top-summary.txt

# Run every test of the list on the 16-SM build and give the CPU time of the runs
test-full: $(TOP_FULL_RESULTS)
	@$(if $(TOP_FULL_RESULTS),,echo "FAIL test-full: no test in $(TOP_CASES) matches '$(TOP_ONLY)'"; exit 1)
	@cat $(TOP_FULL_RESULTS) > $(BUILD)/full-summary.txt
	@echo "full: $$(grep -c '^PASS' $(BUILD)/full-summary.txt) passed, $$(grep -c '^FAIL' $(BUILD)/full-summary.txt) failed," \
	  "$$(sed -n 's/.*(cpu \([0-9.]*\) s)$$/\1/p' $(BUILD)/full-summary.txt | awk '{s += $$1} END {printf "%.0f", s}') s CPU" \
	  "on $(TOP_FULL_CONFIG), summary in build/full-summary.txt"
	@known=$$(grep -v '^#' dv/known_failures.txt | awk 'NF {print $$1}'); unknown=0; \
	while read -r result label build rest; do \
	  if echo "$$known" | grep -qx -e "$$label" -e "$$label@$${build%:}"; then \
	    echo "full: known issue: $$label on $${build%:}"; else unknown=$$((unknown + 1)); fi; \
	done < <(grep '^FAIL ' $(BUILD)/full-summary.txt); [ $$unknown -eq 0 ]

top-build: $(foreach c,$(TOP_CONFIGS),$(BUILD)/top_$(c)/Vimd_tb_top)

# Build one configuration; a failed build leaves a marker so its tests fail instead of vanishing.
# The C++ compile is a sub-make of this one, so its jobs share the caller's job slots.
$(BUILD)/top_%/Vimd_tb_top: $(TOP_TB_DEPS) $(TOP_RTL_DEPS)
	@mkdir -p $(BUILD)/top_$*
	@echo "top: building $*"
	@rm -f $@ $(BUILD)/top_$*/build.failed
	+@TIMEFORMAT='%U %S'; \
	{ time { $(VERILATOR) $(TOP_VERILATOR_FLAGS) --main --exe $(TOP_DEFINES_$*) $(TOP_RTL) \
	      $(TOP_TB_SOURCES) -Mdir $(BUILD)/top_$*/obj -o ../Vimd_tb_top && \
	    $(call top_cxx_make,$(BUILD)/top_$*/obj,$(TOP_CXX_OPT)); } \
	  > $(BUILD)/top_$*/build.log 2>&1; } 2> $(BUILD)/top_$*/build.time; status=$$?; \
	cpu=$$(awk '{printf "%.0f", $$1 + $$2}' $(BUILD)/top_$*/build.time); \
	if [ $$status -eq 0 ]; then echo "top: built $* in $$cpu s CPU"; else \
	  echo "top: build of $* failed after $$cpu s CPU, see build/top_$*/build.log"; \
	  tail -20 $(BUILD)/top_$*/build.log; \
	  touch $(BUILD)/top_$*/build.failed; printf '#!/bin/sh\nexit 1\n' > $@; chmod +x $@; fi

# Run one test in a folder: configuration, label, folder, simulator, build-failed marker. No
# result line, a crash or a timeout counts as a failure. Each result line ends with the CPU time
# of its run.
define top_run
config=$(1); label=$(2); \
test=$(call top_case_field,$(2),$(2),2); seed=$(call top_case_field,$(2),$(2),3); \
extra="$(subst ;, ,$(call top_case_field,$(2),$(2),5))"; \
mkdir -p $(3) && cd $(3) || exit 1; \
echo "top: running $$label on $$config (seed $$seed)"; rm -f coverage.dat; \
TIMEFORMAT='%U %S'; \
{ time timeout $(TOP_TIMEOUT) $(4) +test=$$test +label=$$label +seed=$$seed \
    +config=$$config $$extra > $$label.log 2>&1; } 2> $$label.cpu; status=$$?; \
cpu=$$(awk '{printf "%.1f", $$1 + $$2}' $$label.cpu); \
grep '^MEASURE' $$label.log; \
line=$$(grep -E '^(PASS|FAIL) ' $$label.log | tail -1); \
if [ -f $(5) ]; then line="FAIL $$label $$config: build failed"; \
elif [ -z "$$line" ]; then line="FAIL $$label $$config: no result line (exit $$status)"; \
elif [ $$status -ne 0 ] && echo "$$line" | grep -q '^PASS'; then \
  line="FAIL $$label $$config: exit $$status after PASS"; fi; \
echo "$$line (cpu $$cpu s)" | tee $$label.result
endef

# Results are never reused, so every call of test-top runs every test again
define top_config_rules
$(BUILD)/top_$(1)/%.result: $(BUILD)/top_$(1)/Vimd_tb_top top-force
	@$$(call top_run,$(1),$$*,$(BUILD)/top_$(1),./Vimd_tb_top,$(BUILD)/top_$(1)/build.failed)
endef
$(foreach c,$(sort $(TOP_CONFIGS) $(TOP_FULL_CONFIG)),$(eval $(call top_config_rules,$(c))))
