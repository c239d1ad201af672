# Formal proofs and their properties in simulation

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_PROOFS := cbar scope router1 router2 fifo slot_ring mcast
FORMAL_TIMEOUT ?= 240

.PHONY: formal formal-faults $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-faults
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

# The same properties as concurrent assertions are bound into the router and cluster-barrier
# testbenches (ROUTER_SOURCES and CBAR_SOURCES), so make test-router and make test-cbar run them
