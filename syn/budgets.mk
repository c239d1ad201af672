# Port budgets across unit boundaries

# Run outside CI, on netlists that make pnr or make synth wrote. BUDGET_BUILD selects the 4-SM
# netlists of make pnr (4sm_64k) or the default ones of make synth, and BUDGET_NETLISTS can name
# another results folder.
BUDGET_BUILD ?= 4sm_64k
BUDGET_UNITS ?= cbar scope ctrl txbar mcast bulk rsp_router req_router req_agent target
BUDGET_NETLISTS_4sm_64k = $(PNR_WORK)/results/asap7/imd
BUDGET_NETLISTS_default = $(SYNTH_WORK)/results/asap7/imd
BUDGET_NETLISTS ?= $(BUDGET_NETLISTS_$(BUDGET_BUILD))
BUDGETS_WORK = $(BUILD)/budgets
BUDGET_SECTIONS_unit := Outputs not driven straight from a flop|Inputs|Combinational paths
BUDGET_SECTIONS_block := Paths across unit boundaries|Failing paths across unit boundaries|Paths inside one unit

# Stitched 4-SM block of make gate-netlist and the instance path of every unit in it. The
# multicast stage is left out, because the request router's netlist has it flattened.
BUDGET_BLOCK_NETLIST ?= $(BUILD)/gate/imd_top.v
BUDGET_BLOCK_TOP ?= imd_top
BUDGET_BLOCK_UNITS ?= req_agent=u_node[./]u_req_agent$$ target=u_node[./]u_target$$ \
  txbar=u_target[./]u_txbar$$ bulk=u_node[./]u_bulk$$ scope=u_node[./]u_scope$$ \
  req_router=^u_req_router$$ rsp_router=^u_rsp_router$$ ctrl=^u_ctrl$$ cbar=^u_cbar$$
BUDGET_THREADS ?= 2
# Modules to empty before timing, for example the nodes but the first, where memory is short
BUDGET_BLOCK_STUBS ?=

# Ask the flow for the slow-corner libraries and the unit's top module
BUDGET_FLOW = $(MAKE) --no-print-directory -s -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(BUDGETS_WORK)/flow SYNTH_BUILD=$(BUDGET_BUILD)

define BUDGET_RUN
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL budgets-$(1): FLOW_HOME is not set"; exit 1; }
	@command -v sta > /dev/null || { echo "FAIL budgets-$(1): sta is not on PATH"; exit 1; }
	@mkdir -p $(BUDGETS_WORK)/$(BUDGET_BUILD)
	@libs=$$($(BUDGET_FLOW) SYNTH_UNIT=$(3) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	top=$(4); [ -n "$$top" ] || top=$$($(BUDGET_FLOW) SYNTH_UNIT=$(3) print-DESIGN_NAME \
	  | sed -n 's/^DESIGN_NAME: //p'); \
	[ -n "$$libs" ] && [ -n "$$top" ] || { echo "FAIL budgets-$(1): no libraries or top from the flow"; exit 1; }; \
	report=$(BUDGETS_WORK)/$(BUDGET_BUILD)/$(1).md; rm -f $$report; \
	BUDGETS_NAME=$(1) BUDGETS_MODE=$(2) BUDGETS_TOP=$$top BUDGETS_LIBS="$$libs" \
	  BUDGETS_NETLISTS="$(5)" BUDGETS_SDC=$(ROOT)/syn/imd.sdc BUDGETS_REPORT=$$report \
	  BUDGETS_UNITS="$(BUDGET_BLOCK_UNITS)" BUDGETS_THREADS=$(BUDGET_THREADS) \
	  BUDGETS_STUBS='$(if $(filter block,$(2)),$(BUDGET_BLOCK_STUBS))' \
	  sta -no_splash -exit $(ROOT)/syn/budgets.tcl 2>&1 | tee $(BUDGETS_WORK)/$(BUDGET_BUILD)/$(1).log \
	  | grep --line-buffered "^budgets-\|^FAIL\|^PASS"; status=$${PIPESTATUS[0]}; \
	[ $$status -eq 0 ] && grep -q "^PASS budgets-$(1)$$" $(BUDGETS_WORK)/$(BUDGET_BUILD)/$(1).log \
	  || { grep -q "^FAIL" $(BUDGETS_WORK)/$(BUDGET_BUILD)/$(1).log \
	       || tail -5 $(BUDGETS_WORK)/$(BUDGET_BUILD)/$(1).log; echo "FAIL budgets-$(1)"; exit 1; }; \
	missing=$$(echo "$(BUDGET_SECTIONS_$(2))" | tr '|' '\n' | while read -r section; do \
	  grep -qx "## $$section" $$report || echo "$$section"; done); \
	[ -z "$$missing" ] || { echo "FAIL budgets-$(1): no section $$missing in $$report"; exit 1; }
endef

.PHONY: budgets budgets-block

budgets:
	@status=0; \
	for unit in $(BUDGET_UNITS); do $(MAKE) --no-print-directory budgets-$$unit || status=1; done; \
	$(if $(filter 4sm_64k,$(BUDGET_BUILD)),$(MAKE) --no-print-directory budgets-block || status=1;) \
	[ $$status -eq 0 ] && echo "PASS budgets" || { echo "FAIL budgets"; exit 1; }

# Time the stitched block, one run at a time because it takes several GB
budgets-block:
	$(call BUDGET_RUN,block,block,top,$(BUDGET_BLOCK_TOP),$(BUDGET_BLOCK_NETLIST))

budgets-%:
	$(call BUDGET_RUN,$*,unit,$*,,$(BUDGET_NETLISTS)/$*/1_2_yosys.v)
