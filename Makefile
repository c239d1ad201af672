# Imst-DSM build and test

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)
# Jobs at once for CI: one per core, at most one per 3 GB of memory, because a 16-SM lint or
# elaboration takes 3 GB and a C++ compile of the 16-SM testbench 1.5 GB
MEM_GB := $(shell awk '/^MemTotal/ {print int(($$2 + 524288) / 1048576)}' /proc/meminfo)
CI_JOBS ?= $(shell n=$(JOBS); m=$$(( $(MEM_GB) / 3 )); [ $$m -lt 1 ] && m=1; echo $$(( n < m ? n : m )))

# Build configuration
CLUSTER_SMS ?= 16
SMEM_KIB ?= 256
BANKS ?= 32
TRACKERS ?= 64
FEATURES ?=

CONFIG_DEFINES := +define+IMD_CLUSTER_SMS=$(CLUSTER_SMS) +define+IMD_SMEM_KIB=$(SMEM_KIB) \
  +define+IMD_BANKS=$(BANKS) +define+IMD_TRACKERS=$(TRACKERS) \
  $(if $(findstring -MCAST,$(FEATURES)),+define+IMD_NO_MCAST) \
  $(if $(findstring -FPAMO,$(FEATURES)),+define+IMD_NO_FPAMO) \
  $(if $(findstring -ECC,$(FEATURES)),+define+IMD_NO_ECC)

# A configuration variable given on the command line selects that build alone
CONFIG_GIVEN := $(strip $(foreach v,CLUSTER_SMS SMEM_KIB BANKS TRACKERS FEATURES,\
  $(filter command line,$(origin $(v)))))

RTL_F := rtl/imd.f
SHIPPED_BUILDS := default 4sm_64k 8sm_nofeat 7sm_16b
VERILATOR ?= verilator
BUILD_JOBS ?= 2
VERILATOR_CORE_FLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  -O2 --build-jobs $(BUILD_JOBS)
VERILATOR_FLAGS := $(VERILATOR_CORE_FLAGS) -CFLAGS -O1

export ROOT BUILD CONFIG_DEFINES CONFIG_GIVEN RTL_F VERILATOR VERILATOR_FLAGS VERILATOR_CORE_FLAGS \
  CLUSTER_SMS SMEM_KIB BANKS TRACKERS FEATURES BUILD_JOBS

.PHONY: all lint elab test test-units ci model mutants formal coverage synth pnr clean

all: lint test elab

include dv/router/router.mk
include dv/target/target.mk
include dv/alu/alu.mk
include dv/ctrl/ctrl.mk
include dv/cbar/cbar.mk
include dv/formal/formal.mk
include dv/top.mk
include dv/coverage/coverage.mk
include model/model.mk
include dv/mutants/mutants.mk
include syn/pnr.mk

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(SHIPPED_BUILDS))
	@echo "PASS lint"

lint-%:
	@echo "lint: verilator and slang on build $*"
	@$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/build_$*.f --top-module imd_top \
	  && slang -q -f rtl/build_$*.f --top imd_top \
	  && echo "PASS lint-$*" || { echo "FAIL lint-$*"; exit 1; }

# Elaborate in Yosys and refuse latches, loops, undriven and multiply driven nets. The slang
# frontend makes one module per node instance, and every instance is the same module, so all
# nodes but the first become black boxes before the checks, which cost most of the time.
ELAB_BUILDS := default 4sm_64k
ELAB_SCRIPT = read_slang -D SYNTHESIS --keep-hierarchy -f rtl/build_$(1).f --top imd_top; \
  blackbox imd_node\$$* imd_node\$$imd_top.g_node?0?.u_node %d; \
  hierarchy -check -top imd_top; proc; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab: $(addprefix elab-,$(ELAB_BUILDS))
	@echo "PASS elab"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "$(call ELAB_SCRIPT,$*)" > /dev/null 2>&1 \
	  && echo "PASS elab-$*" || { tail -20 $(BUILD)/elab/$*.log; echo "FAIL elab-$*"; exit 1; }

# The top level comes first, because its 16-SM build and runs are the longest chain
test: test-top test-units

test-units: test-router test-target test-alu test-ctrl test-cbar

# Run the CI stages, keeping on past a failure, and print the time of each. Lint, formal and
# elaboration run beside the tests and mutants because their long jobs are single-threaded. Half the jobs
# go to the tests, because one test job can run two compilers. The 16-SM testbench compiles
# with more jobs than the others, because its build and tests are the longest chain.
STATIC_JOBS = $(shell echo $$(( $(CI_JOBS) < 2 ? $(CI_JOBS) : 2 )))
TEST_JOBS = $(shell echo $$(( $(CI_JOBS) / 2 > 1 ? $(CI_JOBS) / 2 : 1 )))
ci:
	@failed=0; start=$$(date +%s); \
	stage() { name=$$1; shift; begin=$$(date +%s); "$$@" || failed=1; \
	  echo "ci: stage $$name took $$(( $$(date +%s) - begin )) s"; [ $$failed -eq 0 ]; }; \
	echo "ci: $(CI_JOBS) jobs ($(JOBS) cores, $(MEM_GB) GB)"; mkdir -p $(BUILD); \
	stage "lint, elab and formal" $(MAKE) --no-print-directory -k -j$(STATIC_JOBS) lint elab formal \
	  > $(BUILD)/ci-static.log 2>&1 & \
	static=$$!; \
	stage "test and coverage" $(MAKE) --no-print-directory -k -j$(TEST_JOBS) test coverage \
	  TOP_BUILD_JOBS=$(TEST_JOBS) COV_JOBS=$(TEST_JOBS) \
	  || failed=1; \
	stage mutants $(MAKE) --no-print-directory -k mutants MUTANT_JOBS=$(TEST_JOBS) || failed=1; \
	wait $$static || failed=1; cat $(BUILD)/ci-static.log; \
	echo "ci: all stages took $$(( $$(date +%s) - start )) s"; \
	exit $$failed

# Synthesize each unit on ASAP7 with the OpenROAD flow and time it at the slow corner. FLOW_HOME
# names the flow scripts' folder and comes from the environment.
SYNTH_WORK := $(BUILD)/syn
SYNTH_UNITS ?= req_agent target req_router rsp_router ctrl \
  $(foreach u,scope txbar bulk mcast cbar,$(if $(wildcard rtl/imd_$(u).sv),$(u)))
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(SYNTH_WORK) SYNTH_UNIT=$*

synth: $(addprefix synth-,$(SYNTH_UNITS))
	@python3 syn/table.py $(SYNTH_WORK) $(SYNTH_UNITS)

synth-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth-$*: FLOW_HOME is not set"; exit 1; }
	@echo "synth: $* with the OpenROAD flow, log in $(SYNTH_WORK)/logs/asap7/imd/$*"
	@TMPDIR=/tmp $(SYNTH_FLOW) synth > /dev/null \
	  || { tail -30 $(SYNTH_WORK)/logs/asap7/imd/$*/1_2_yosys.log; echo "FAIL synth-$*"; exit 1; }
	@$(SYNTH_FLOW) run RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing > /dev/null \
	  || { echo "FAIL synth-$* timing"; exit 1; }
	@echo "PASS synth-$*"

clean:
	rm -rf $(BUILD)
