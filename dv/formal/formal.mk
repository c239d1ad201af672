# Formal proofs and their properties in simulation

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := cbar scope router1 router2
FORMAL_TIMEOUT ?= 240

.PHONY: formal formal-faults formal-sva formal-sva-cbar formal-sva-router $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sva
	@echo "PASS formal"

# Run one proof; a proof that times out or ends unknown fails
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: proving $* with $(FORMAL_DIR)/$*.sby"
	@cd $(FORMAL_DIR) && rm -rf $(FORMAL_BUILD)/$* && \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$* $*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; \
	  if grep -q "DONE (PASS" $(FORMAL_BUILD)/$*.log; then \
	    grep "summary: Elapsed clock" $(FORMAL_BUILD)/$*.log | sed 's/.*summary: /formal: /'; \
	    echo "PASS formal-$*"; \
	  else \
	    tail -8 $(FORMAL_BUILD)/$*.log; echo "FAIL formal-$*"; exit 1; \
	  fi

# Rerun each proof on copies of the RTL with one faulty line; every fault must be found
formal-faults:
	@mkdir -p $(FORMAL_BUILD)/faults
	@failed=0; number=0; \
	while IFS=$$'\t' read -r proof file old new; do \
	  case "$$proof" in ''|'#'*) continue;; esac; \
	  number=$$((number + 1)); work=$(FORMAL_BUILD)/faults/$$proof-$$number; \
	  rm -rf $$work; mkdir -p $$work; \
	  OLD="$$old" NEW="$$new" python3 -c 'import os, sys; text = open(sys.argv[1]).read(); \
	    old = os.environ["OLD"]; assert text.count(old) == 1, "line not found once"; \
	    open(sys.argv[2], "w").write(text.replace(old, os.environ["NEW"]))' \
	    $$file $$work/$$(basename $$file) || { echo "FAIL formal-faults: $$proof fault $$number does not apply"; failed=1; continue; }; \
	  sed "s#^../../$$file\$$#$$work/$$(basename $$file)#" $(FORMAL_DIR)/$$proof.sby > $$work/$$proof.sby; \
	  echo "formal: $$proof fault $$number: $$new"; \
	  ( cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$work/run $$work/$$proof.sby \
	    > $$work/sby.log 2>&1 ); \
	  if grep -q "DONE (FAIL" $$work/sby.log; then \
	    grep -m1 "failed assertion" $$work/sby.log | sed 's/.*failed assertion/formal: found by/'; \
	    echo "PASS formal-fault-$$proof-$$number"; \
	  else \
	    echo "FAIL formal-fault-$$proof-$$number: the proof did not find it"; failed=1; \
	  fi; \
	done < $(FORMAL_DIR)/faults.tsv; \
	exit $$failed

# Build a unit testbench with the bound property modules and run it
SVA_CBAR_SOURCES := $(filter-out dv/cbar/imd_cbar_tb.sv,$(CBAR_SOURCES)) \
  $(FORMAL_DIR)/imd_cbar_check.sv dv/cbar/imd_cbar_tb.sv

formal-sva: formal-sva-cbar

formal-sva-cbar: $(SVA_CBAR_SOURCES)
	@echo "formal-sva-cbar: building the cluster barrier testbench with imd_cbar_check bound"
	@mkdir -p $(FORMAL_BUILD)/sva-cbar
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) --timescale 1ns/1ps --top-module imd_cbar_tb \
	  --Mdir $(FORMAL_BUILD)/sva-cbar -o Vimd_cbar_tb $(SVA_CBAR_SOURCES) \
	  > $(FORMAL_BUILD)/sva-cbar/build.log 2>&1 || \
	  { tail -40 $(FORMAL_BUILD)/sva-cbar/build.log; echo "FAIL formal-sva-cbar (build)"; exit 1; }
	@echo "formal-sva-cbar: running"
	@$(FORMAL_BUILD)/sva-cbar/Vimd_cbar_tb > $(FORMAL_BUILD)/sva-cbar/run.log 2>&1; status=$$?; \
	  tail -5 $(FORMAL_BUILD)/sva-cbar/run.log; \
	  if [ $$status -eq 0 ] && ! grep -q -i "assertion failed\|%Error" $(FORMAL_BUILD)/sva-cbar/run.log; then \
	    echo "PASS formal-sva-cbar"; else echo "FAIL formal-sva-cbar"; exit 1; fi

SVA_ROUTER_SOURCES := $(filter-out dv/router/imd_router_tb.sv,$(ROUTER_SOURCES)) \
  $(FORMAL_DIR)/imd_router_check.sv $(FORMAL_DIR)/imd_router_bind.sv dv/router/imd_router_tb.sv

formal-sva: formal-sva-router

formal-sva-router: $(SVA_ROUTER_SOURCES)
	@echo "formal-sva-router: building the router testbench with imd_router_check bound"
	@mkdir -p $(FORMAL_BUILD)/sva-router
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) --timescale 1ns/1ps --top-module imd_router_tb \
	  --Mdir $(FORMAL_BUILD)/sva-router -o Vimd_router_tb $(SVA_ROUTER_SOURCES) \
	  > $(FORMAL_BUILD)/sva-router/build.log 2>&1 || \
	  { tail -40 $(FORMAL_BUILD)/sva-router/build.log; echo "FAIL formal-sva-router (build)"; exit 1; }
	@echo "formal-sva-router: running"
	@$(FORMAL_BUILD)/sva-router/Vimd_router_tb > $(FORMAL_BUILD)/sva-router/run.log 2>&1; status=$$?; \
	  tail -5 $(FORMAL_BUILD)/sva-router/run.log; \
	  if [ $$status -eq 0 ] && ! grep -q -i "assertion failed\|%Error" $(FORMAL_BUILD)/sva-router/run.log; then \
	    echo "PASS formal-sva-router"; else echo "FAIL formal-sva-router"; exit 1; fi
