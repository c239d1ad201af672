# Top-level tests on the 4-SM, 64 KiB netlists

# Run outside CI. The whole block's netlist is GATE_NETLIST, and the unit netlists come from the
# synthesis step of make pnr unless GATE_UNIT_RESULTS names a folder that holds them already.
GATE_WORK = $(BUILD)/gate_test
GATE_NETLIST ?= $(BUILD)/gate/imd_top.v
GATE_UNIT_RESULTS ?= $(PNR_WORK)/results/asap7/imd
GATE_UNIT_GIVEN := $(filter command line environment,$(origin GATE_UNIT_RESULTS))
GATE_TESTS ?= sizes
GATE_TIMEOUT ?= 7200
GATE_JOBS ?= 2
GATE_BLOCK_CELLS ?= 20000
GATE_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIB_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_RTL_FILES := $(shell grep -v '^\s*$$' $(RTL_F))
GATE_PACKAGES := $(filter %_pkg.sv,$(GATE_RTL_FILES))
GATE_DEPS = dv/gate/imd_macros.v dv/gate/imd_gate_netlist.py $(TOP_TB_DEPS) $(TOP_RTL_DEPS)

# The scope properties are bound into the RTL scope unit and read its internal counters
GATE_SCOPE_BIND := dv/formal/imd_scope_check.sv dv/formal/imd_scope_bind.sv
gate_tb_sources = $(if $(filter imd_scope imd_top,$(1)),$(filter-out $(GATE_SCOPE_BIND),$(TOP_TB_SOURCES)),\
  $(TOP_TB_SOURCES))

# The node's assertions read the scope unit's counters. With that unit a netlist, the node is read
# with SYNTHESIS defined, which leaves its assertions out and every other file's in.
GATE_PROBES_scope := rtl/imd_node.sv
gate_rtl_files = $(foreach file,$(filter-out rtl/imd_$(1).sv,$(GATE_RTL_FILES)),\
  $(if $(filter $(file),$(GATE_PROBES_$(1))),$(GATE_WORK)/synthesis_on.sv $(file) $(GATE_WORK)/synthesis_off.sv,$(file)))

.PHONY: gate-test gate-cxx

gate-test: TOP_TIMEOUT = $(GATE_TIMEOUT)
gate-test-%: TOP_TIMEOUT = $(GATE_TIMEOUT)

# Whole block
gate-test: $(GATE_WORK)/top/Vimd_tb_top
	@$(call gate_run,top,4sm_64k_gate)

$(GATE_WORK)/top/Vimd_tb_top: $(GATE_NETLIST) $(GATE_DEPS)
	$(call gate_build,$(GATE_WORK)/top,rtl/imd_top.sv,imd_top,$(GATE_NETLIST),$(GATE_PACKAGES))

$(GATE_NETLIST):
	@echo "FAIL gate-test: no netlist $@"; exit 1

# RTL with one unit replaced by its netlist
gate-test-%:
	@[ -f rtl/imd_$*.sv ] || { echo "FAIL gate-test-$*: no RTL file rtl/imd_$*.sv for the unit"; exit 1; }
	@$(if $(GATE_UNIT_GIVEN),true,$(MAKE) --no-print-directory pnr-synth-$*)
	@$(MAKE) --no-print-directory $(GATE_WORK)/unit_$*/Vimd_tb_top
	@$(call gate_run,unit_$*,4sm_64k_gate_$*)

$(GATE_WORK)/unit_%/Vimd_tb_top: $(GATE_UNIT_RESULTS)/%/1_2_yosys.v $(GATE_DEPS) \
  $(GATE_WORK)/synthesis_on.sv $(GATE_WORK)/synthesis_off.sv
	$(call gate_build,$(GATE_WORK)/unit_$*,rtl/imd_$*.sv,imd_$*,$<,$(call gate_rtl_files,$*))

$(GATE_UNIT_RESULTS)/%/1_2_yosys.v:
	@echo "FAIL gate-test-$*: no netlist $@"; exit 1

$(GATE_WORK)/synthesis_on.sv $(GATE_WORK)/synthesis_off.sv:
	@mkdir -p $(GATE_WORK)
	@echo '`$(if $(findstring _on,$(notdir $@)),define,undef) SYNTHESIS' > $@

# Build the testbench on a netlist: folder, RTL file and module, netlists, RTL files kept. Every
# cell is written as its Liberty function, and the RAM macros keep their models. The Verilator run
# and the C++ compile are measured apart, because the compile runs GATE_JOBS at once.
define gate_build
@rm -f $(1)/Vimd_tb_top
@mkdir -p $(1)
@command -v $(VERILATOR) > /dev/null || { echo "FAIL gate-test: $(VERILATOR) is not on PATH"; exit 1; }
@[ -x /usr/bin/time ] || { echo "FAIL gate-test: no /usr/bin/time"; exit 1; }
@[ -n "$(FLOW_HOME)" ] || { echo "FAIL gate-test: FLOW_HOME is not set"; exit 1; }
@libs=""; for group in $(GATE_LIB_GROUPS); do \
  file=$$(ls $(GATE_LIBS)/asap7sc7p5t_$${group}_RVT_TT_nldm_*.lib* 2> /dev/null); \
  [ $$(echo "$$file" | wc -w) -eq 1 ] \
    || { echo "FAIL gate-test: no single $$group Liberty file in $(GATE_LIBS)"; exit 1; }; \
  libs="$$libs $$file"; done; \
python3 dv/gate/imd_gate_netlist.py --rtl $(2) --module $(3) --netlist $(4) --liberty $$libs \
  --out-netlist $(1)/netlist.v --out-wrapper $(1)/wrapper.sv --out-config $(1)/blocks.vlt \
  --block-cells $(GATE_BLOCK_CELLS)
@echo "gate-test: verilate $(3) from its netlist, log in $(1)/build.log"
@/usr/bin/time -v -o $(1)/verilate.time $(VERILATOR) $(TOP_VERILATOR_FLAGS) -Werror-USERERROR --main --exe \
  --hierarchical $(1)/blocks.vlt $(TOP_DEFINES_4sm_64k) $(5) $(1)/wrapper.sv $(1)/netlist.v \
  dv/gate/imd_macros.v $(call gate_tb_sources,$(3)) -Mdir $(1)/obj -o ../Vimd_tb_top > $(1)/build.log 2>&1 \
  || { tail -30 $(1)/build.log; echo "FAIL gate-test: Verilator on $(3)"; exit 1; }
@$(call gate_time,$(1)/verilate.time,verilated)
@echo "gate-test: compile the C++ with $(GATE_JOBS) jobs"
@/usr/bin/time -v -o $(1)/compile.time $(MAKE) --no-print-directory gate-cxx GATE_OBJ=$(1)/obj \
  >> $(1)/build.log 2>&1 || { tail -30 $(1)/build.log; echo "FAIL gate-test: C++ compile of $(3)"; exit 1; }
@$(call gate_time,$(1)/compile.time,compiled)
endef

# Print the wall time, CPU time and largest process of a /usr/bin/time -v report
gate_time = awk -F': ' '/User time/ {cpu += $$2} /System time/ {cpu += $$2} \
  /Elapsed/ {n = split($$2, t, ":"); wall = 0; for (i = 1; i <= n; i++) wall = wall * 60 + t[i]} \
  /Maximum resident/ {rss = $$2 / 1048576} \
  END {printf "gate-test: $(2) in %.0f s (%.0f s CPU), largest process %.2f GB\n", wall, cpu, rss}' $(1)

# Compile the hierarchical blocks first, because the class lists that top_cxx_make gives its make
# call would reach their make calls too
gate-cxx:
	+@cd $(GATE_OBJ) && libs=$$(sed -n '/^VM_HIER_LIBS/,/^$$/p' Vimd_tb_top_hier.mk | grep -o '[^ ]*\.a') && \
	echo "C++: $$(echo $$libs | wc -w) hierarchical blocks" && \
	$(MAKE) --no-print-directory -f Vimd_tb_top.mk $(TOP_CXX_OPT) OBJCACHE= -j$(GATE_JOBS) $$libs
	+@$(call top_cxx_make,$(GATE_OBJ),$(TOP_CXX_OPT) OBJCACHE= -j$(GATE_JOBS))

# Run each test of GATE_TESTS in a folder: folder, configuration name
define gate_run
status=0; \
$(foreach t,$(GATE_TESTS),\
  if [ -z "$(call top_case_field,$(t),$(t),2)" ]; then echo "FAIL $(t) $(2): no test $(t) in $(TOP_CASES)"; \
    status=1; else ( $(call top_run,$(2),$(t),$(GATE_WORK)/$(1),/usr/bin/time -v -o $(t).time \
    ./Vimd_tb_top,$(GATE_WORK)/$(1)/build.failed) ) || status=1; \
    $(call gate_time,$(GATE_WORK)/$(1)/$(t).time,ran $(t)); \
    grep -q '^PASS' $(GATE_WORK)/$(1)/$(t).result || status=1; fi; ) \
[ $$status -eq 0 ] && echo "PASS gate-test $(2)" || { echo "FAIL gate-test $(2)"; exit 1; }
endef
