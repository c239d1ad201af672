# Top-level tests on the 4-SM, 64 KiB netlists

# Run outside CI. The whole block's netlist is GATE_TEST_NETLIST, and the unit netlists come from the
# synthesis step of make pnr unless GATE_TEST_RESULTS names a folder that holds them already.
GATE_TEST_WORK = $(BUILD)/gate_test
GATE_TEST_NETLIST ?= $(BUILD)/gate/imd_top.v
GATE_TEST_RESULTS ?= $(PNR_WORK)/results/asap7/imd
GATE_TEST_GIVEN := $(filter command line environment,$(origin GATE_TEST_RESULTS))
GATE_TESTS ?= sizes
GATE_TEST_TIMEOUT ?= 7200
GATE_TEST_JOBS ?= 2
GATE_TEST_BLOCK_CELLS ?= 20000
GATE_TEST_RTL_FILES := $(shell grep -v '^\s*$$' $(RTL_F))
GATE_TEST_PACKAGES := $(filter %_pkg.sv,$(GATE_TEST_RTL_FILES))
GATE_TEST_DEPS = dv/gate/imd_macros.v dv/gate/imd_gate_netlist.py $(TOP_TB_DEPS) $(TOP_RTL_DEPS)

# The scope properties are bound into the RTL scope unit and read its internal counters
GATE_TEST_SCOPE_BIND := dv/formal/imd_scope_check.sv dv/formal/imd_scope_bind.sv
gate_tb_sources = $(if $(filter imd_scope imd_top,$(1)),$(filter-out $(GATE_TEST_SCOPE_BIND),$(TOP_TB_SOURCES)),\
  $(TOP_TB_SOURCES))

# The node's assertions read the scope unit's counters. With that unit a netlist, the node is read
# with SYNTHESIS defined, which leaves its assertions out and every other file's in.
GATE_TEST_PROBES_scope := rtl/imd_node.sv
gate_probes = $(foreach unit,$(1),$(GATE_TEST_PROBES_$(unit)))
gate_rtl_files = $(foreach file,$(filter-out $(patsubst %,rtl/imd_%.sv,$(1)),$(GATE_TEST_RTL_FILES)),\
  $(if $(filter $(file),$(call gate_probes,$(1))),$(GATE_TEST_WORK)/synthesis_on.sv $(file) $(GATE_TEST_WORK)/synthesis_off.sv,$(file)))

# Units whose netlists make gate-test-units takes together. The routers are left out, because
# both are the one RTL module imd_router, and so is the multicast stage, whose netlist carries
# whole flits where the router passes it row numbers. The target is left out, and its transaction
# barriers are taken instead, so that a run need not wait for the target's hour of synthesis.
GATE_TEST_UNITS ?= req_agent bulk scope txbar ctrl cbar

.PHONY: gate-test gate-test-units gate-cxx

gate-test: TOP_TIMEOUT = $(GATE_TEST_TIMEOUT)
gate-test-%: TOP_TIMEOUT = $(GATE_TEST_TIMEOUT)

# Whole block
gate-test: $(GATE_TEST_WORK)/top/Vimd_tb_top
	@$(call gate_run,top,4sm_64k_gate)

$(GATE_TEST_WORK)/top/Vimd_tb_top: $(GATE_TEST_NETLIST) $(GATE_TEST_DEPS)
	$(call gate_build,$(GATE_TEST_WORK)/top,imd_top,$(GATE_TEST_NETLIST),$(GATE_TEST_PACKAGES))

# The netlist is made by make gate-netlist
%/imd_top.v:
	@echo "FAIL gate-test: no netlist $@, run make gate-netlist"; exit 1

# RTL with one unit, or the units of GATE_TEST_UNITS, replaced by their netlists
gate-test-units:
	@$(call gate_units,$(GATE_TEST_UNITS),units,4sm_64k_gate_units)

gate-test-%:
	@$(call gate_units,$*,unit_$*,4sm_64k_gate_$*)

# Check the unit files, build and run: units, folder, configuration name
define gate_units
for unit in $(1); do [ -f rtl/imd_$$unit.sv ] \
  || { echo "FAIL gate-test: no RTL file rtl/imd_$$unit.sv for the unit $$unit"; exit 1; }; done
$(if $(GATE_TEST_GIVEN),,@$(MAKE) --no-print-directory $(addprefix pnr-synth-,$(1)))
@for unit in $(1); do [ -f $(GATE_TEST_RESULTS)/$$unit/1_2_yosys.v ] \
  || { echo "FAIL gate-test: no netlist $(GATE_TEST_RESULTS)/$$unit/1_2_yosys.v"; exit 1; }; done
@$(MAKE) --no-print-directory $(GATE_TEST_WORK)/$(2)/Vimd_tb_top GATE_TEST_BUILD_UNITS="$(1)"
@$(call gate_run,$(2),$(3))
endef

$(GATE_TEST_WORK)/unit%/Vimd_tb_top: $(foreach unit,$(GATE_TEST_BUILD_UNITS),$(GATE_TEST_RESULTS)/$(unit)/1_2_yosys.v) \
  $(GATE_TEST_DEPS) $(GATE_TEST_WORK)/synthesis_on.sv $(GATE_TEST_WORK)/synthesis_off.sv
	$(call gate_build,$(GATE_TEST_WORK)/unit$*,$(addprefix imd_,$(GATE_TEST_BUILD_UNITS)),\
	  $(foreach unit,$(GATE_TEST_BUILD_UNITS),$(GATE_TEST_RESULTS)/$(unit)/1_2_yosys.v),\
	  $(call gate_rtl_files,$(GATE_TEST_BUILD_UNITS)))

$(GATE_TEST_WORK)/synthesis_on.sv $(GATE_TEST_WORK)/synthesis_off.sv:
	@mkdir -p $(GATE_TEST_WORK)
	@echo '`$(if $(findstring _on,$(notdir $@)),define,undef) SYNTHESIS' > $@

# Build the testbench on netlists: folder, modules, their netlists, RTL files kept. Every cell is
# written as its Liberty function, and the RAM macros keep their models. The Verilator run and the
# C++ compile are measured apart, because the compile runs GATE_TEST_JOBS at once.
define gate_build
@rm -f $(1)/Vimd_tb_top
@mkdir -p $(1)
@command -v $(VERILATOR) > /dev/null || { echo "FAIL gate-test: $(VERILATOR) is not on PATH"; exit 1; }
@[ -x /usr/bin/time ] || { echo "FAIL gate-test: no /usr/bin/time"; exit 1; }
@[ -n "$(FLOW_HOME)" ] || { echo "FAIL gate-test: FLOW_HOME is not set"; exit 1; }
@libs=""; for group in $(GATE_CELL_GROUPS); do \
  file=$$(ls $(GATE_LIB_DIR)/asap7sc7p5t_$${group}_RVT_TT_nldm_*.lib* 2> /dev/null); \
  [ $$(echo "$$file" | wc -w) -eq 1 ] \
    || { echo "FAIL gate-test: no single $$group Liberty file in $(GATE_LIB_DIR)"; exit 1; }; \
  libs="$$libs $$file"; done; \
for pair in $(join $(addsuffix =,$(2)),$(3)); do module=$${pair%%=*}; \
  python3 dv/gate/imd_gate_netlist.py --rtl rtl/$$module.sv --module $$module --netlist $${pair#*=} \
    --liberty $$libs --out-netlist $(1)/$${module}_netlist.v --out-wrapper $(1)/$${module}_wrapper.sv \
    --out-config $(1)/$${module}_blocks.vlt --block-cells $(GATE_TEST_BLOCK_CELLS) || exit 1; done
@echo "gate-test: verilate $(2) from the netlists, log in $(1)/build.log"
@/usr/bin/time -v -o $(1)/verilate.time $(VERILATOR) $(TOP_VERILATOR_FLAGS) -Werror-USERERROR --main --exe \
  --hierarchical $(foreach module,$(2),$(1)/$(module)_blocks.vlt) $(TOP_DEFINES_4sm_64k) $(4) \
  $(foreach module,$(2),$(1)/$(module)_wrapper.sv $(1)/$(module)_netlist.v) dv/gate/imd_macros.v \
  $(call gate_tb_sources,$(2)) -Mdir $(1)/obj -o ../Vimd_tb_top > $(1)/build.log 2>&1 \
  || { tail -30 $(1)/build.log; echo "FAIL gate-test: Verilator on $(2)"; exit 1; }
@$(call gate_time,$(1)/verilate.time,verilated)
@echo "gate-test: compile the C++ with $(GATE_TEST_JOBS) jobs"
@/usr/bin/time -v -o $(1)/compile.time $(MAKE) --no-print-directory gate-cxx GATE_TEST_OBJ=$(1)/obj \
  >> $(1)/build.log 2>&1 || { tail -30 $(1)/build.log; echo "FAIL gate-test: C++ compile of $(2)"; exit 1; }
@$(call gate_time,$(1)/compile.time,compiled)
endef

# Print the wall time, CPU time and largest process of a /usr/bin/time -v report
gate_time = awk -F': ' '/User time/ {cpu += $$2} /System time/ {cpu += $$2} \
  /Elapsed/ {n = split($$2, t, ":"); wall = 0; for (i = 1; i <= n; i++) wall = wall * 60 + t[i]} \
  /Maximum resident/ {rss = $$2 / 1048576} \
  END {printf "gate-test: $(2) in %.0f s (%.0f s CPU), largest process %.2f GB\n", wall, cpu, rss}' $(1)

# Compile the hierarchical blocks first, because the class lists that top_cxx_make gives its make
# call would reach their make calls too. The netlists compile at -O0, which took two thirds of the
# time of -O1 on the request agent's address check. A test runs only a few thousand cycles, so the
# slower model costs little.
GATE_TEST_BLOCK_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0
gate-cxx:
	+@cd $(GATE_TEST_OBJ) && libs=$$(sed -n '/^VM_HIER_LIBS/,/^$$/p' Vimd_tb_top_hier.mk | grep -o '[^ ]*\.a') && \
	echo "C++: $$(echo $$libs | wc -w) hierarchical blocks" && \
	$(MAKE) --no-print-directory -f Vimd_tb_top.mk $(GATE_TEST_BLOCK_OPT) OBJCACHE= -j$(GATE_TEST_JOBS) $$libs
	+@$(call top_cxx_make,$(GATE_TEST_OBJ),$(TOP_CXX_OPT) OBJCACHE= -j$(GATE_TEST_JOBS))

# Run each test of GATE_TESTS in a folder: folder, configuration name
define gate_run
status=0; \
$(foreach t,$(GATE_TESTS),\
  if [ -z "$(call top_case_field,$(t),$(t),2)" ]; then echo "FAIL $(t) $(2): no test $(t) in $(TOP_CASES)"; \
    status=1; else ( $(call top_run,$(2),$(t),$(GATE_TEST_WORK)/$(1),/usr/bin/time -v -o $(t).time \
    ./Vimd_tb_top,$(GATE_TEST_WORK)/$(1)/build.failed) ) || status=1; \
    $(call gate_time,$(GATE_TEST_WORK)/$(1)/$(t).time,ran $(t)); \
    grep -q '^PASS' $(GATE_TEST_WORK)/$(1)/$(t).result || status=1; fi; ) \
[ $$status -eq 0 ] && echo "PASS gate-test $(2)" || { echo "FAIL gate-test $(2)"; exit 1; }
endef
