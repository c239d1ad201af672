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
# Extra run arguments of the unit testbenches, for example +stop_on_fail in mutant runs
TB_ARGS ?=
VERILATOR_CORE_FLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique -O2
VERILATOR_FLAGS := $(VERILATOR_CORE_FLAGS) --build-jobs $(BUILD_JOBS) -CFLAGS -O1

# Cache the Verilator C++ compiles under the build folder, so a clean clone starts empty. Make
# calls below the first, those in the mutant copies among them, keep the first call's cache.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(if $(shell command -v ccache),ccache)
endif
ifeq ($(MAKELEVEL),0)
CCACHE_DIR := $(BUILD)/ccache
CCACHE_BASEDIR := $(ROOT)
endif
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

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
include dv/gate/gate.mk
include dv/gate/gatetest.mk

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

# Run the CI stages in one make, so every build and test of every stage draws from the same
# CI_JOBS job slots, keep on past a failure, and print the wall and CPU time of each stage. The
# stages are listed longest chain first, because make starts them in that order. Verilator's own
# compile of a unit testbench runs outside the job server, so it gets one job. The coverage
# build is the 4-SM configuration of the matrix with the same test list, so its results count as
# that configuration's tests and the test stage leaves it out.
CI_STAGES := test mutants coverage lint elab formal
CI_TARGETS_test := test TOP_CONFIGS="$(filter-out $(COV_CONFIG),$(TOP_CONFIGS))"
CI_TARGETS_mutants := mutants
CI_TARGETS_coverage := coverage
CI_TARGETS_lint := lint
CI_TARGETS_elab := elab
CI_TARGETS_formal := formal

.PHONY: ci-stages $(addprefix ci-,$(CI_STAGES))

ci:
	@mkdir -p $(BUILD)/ci
	@echo "ci: $(CI_JOBS) jobs ($(JOBS) cores, $(MEM_GB) GB)"
	+@TIMEFORMAT='%R %U %S'; \
	{ time $(MAKE) --no-print-directory -k -j$(CI_JOBS) ci-stages BUILD_JOBS=1 2>&3; } 3>&2 2> $(BUILD)/ci/all.time; \
	status=$$?; \
	awk '{printf "ci: all stages took %.0f s wall, %.0f s CPU\n", $$1, $$2 + $$3}' $(BUILD)/ci/all.time; \
	exit $$status

ci-stages: $(addprefix ci-,$(CI_STAGES))

$(addprefix ci-,$(CI_STAGES)): ci-%:
	@echo "ci: stage $* starts"
	+@TIMEFORMAT='%R %U %S'; \
	{ time $(MAKE) --no-print-directory -k $(CI_TARGETS_$*) 2>&3; } 3>&2 2> $(BUILD)/ci/$*.time; \
	status=$$?; \
	awk -v s=$$status '{printf "ci: stage $* took %.0f s wall, %.0f s CPU%s\n", $$1, $$2 + $$3, \
	  s ? ", failed" : ""}' $(BUILD)/ci/$*.time; \
	exit $$status

# Synthesize each unit on ASAP7 with the OpenROAD flow and time it at the slow corner. FLOW_HOME
# names the flow scripts' folder and comes from the environment. The flow runs with one job,
# because its rule for the Yosys netlist names two files and a parallel make runs it twice.
SYNTH_WORK := $(BUILD)/syn
# The whole target takes longer than an hour, so make synth runs its parts.
SYNTH_UNITS ?= req_agent $(TARGET_PARTS) txbar req_router rsp_router ctrl scope bulk mcast cbar
SYNTH_FLOW = $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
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
