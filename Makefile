# Imst-DSM build and test

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
JOBS ?= $(shell nproc)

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
SHIPPED_BUILDS := default 4sm_64k nofeat 7sm_16b
VERILATOR ?= verilator
VERILATOR_FLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  -O2 --build-jobs 2 -CFLAGS -O1

export ROOT BUILD CONFIG_DEFINES CONFIG_GIVEN RTL_F VERILATOR VERILATOR_FLAGS \
  CLUSTER_SMS SMEM_KIB BANKS TRACKERS FEATURES

.PHONY: all lint elab test test-units ci model mutants synth pnr clean

all: lint test elab

include dv/router/router.mk
include dv/target/target.mk
include dv/alu/alu.mk
include dv/ctrl/ctrl.mk
include dv/cbar/cbar.mk
include dv/top.mk
include model/model.mk
include dv/mutants/mutants.mk

# Lint every shipped build with Verilator and slang
lint: $(addprefix lint-,$(SHIPPED_BUILDS))
	@echo "PASS lint"

lint-%:
	@echo "lint: verilator and slang on build $*"
	@$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/build_$*.f --top-module imd_top \
	  && slang -q -f rtl/build_$*.f --top imd_top \
	  && echo "PASS lint-$*" || { echo "FAIL lint-$*"; exit 1; }

# Elaborate in Yosys and refuse latches, loops, undriven and multiply driven nets
ELAB_BUILDS := default 4sm_64k
ELAB_SCRIPT = read_slang -D SYNTHESIS --keep-hierarchy -f rtl/build_$(1).f --top imd_top; \
  hierarchy -check -top imd_top; proc; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab: $(addprefix elab-,$(ELAB_BUILDS))
	@echo "PASS elab"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p "$(call ELAB_SCRIPT,$*)" > /dev/null 2>&1 \
	  && echo "PASS elab-$*" || { tail -20 $(BUILD)/elab/$*.log; echo "FAIL elab-$*"; exit 1; }

test: test-units test-top

test-units: test-router test-target test-alu test-ctrl test-cbar

# Run the CI stages one after another, keeping on past a failure. Parallel jobs are capped
# because a testbench build of the target takes up to 6 GB in the C++ compiler.
CI_JOBS ?= 3
ci:
	@failed=0; \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) lint elab || failed=1; \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) test || failed=1; \
	$(MAKE) --no-print-directory -k mutants MUTANT_JOBS=2 || failed=1; \
	exit $$failed

clean:
	rm -rf $(BUILD)
