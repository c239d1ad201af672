# Gate-level checks of the 4-SM, 64 KiB netlists

# Run outside CI, on the netlists that make pnr synthesizes
XSTART_UNITS ?= cbar scope ctrl txbar mcast bulk req_router rsp_router req_agent target
XSTART_WORK = $(BUILD)/xstart
XSTART_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
XSTART_CELL_FILES = $(foreach group,$(GATE_CELL_GROUPS),\
  $(wildcard $(XSTART_CELLS)/asap7sc7p5t_$(group)_RVT_TT_*.v))
XSTART_NETLIST = $(PNR_WORK)/results/asap7/imd/$*/1_2_yosys.v
GATE_WORK = $(BUILD)/gate
GATE_UNITS := req_agent target bulk scope req_router rsp_router ctrl cbar
GATE_NETLIST = $(GATE_WORK)/imd_top.v
GATE_UNIT_NETLISTS = $(foreach unit,$(GATE_UNITS),$(PNR_WORK)/results/asap7/imd/$(unit)/1_2_yosys.v)
GATE_RTL := $(addprefix $(ROOT)/,$(shell grep -v '^\s*$$' rtl/imd.f) syn/imd_rsp_router.sv)

.PHONY: xstart xstart-top gate-netlist

xstart:
	@status=0; \
	for unit in $(XSTART_UNITS); do $(MAKE) --no-print-directory xstart-$$unit || status=1; done; \
	[ $$status -eq 0 ] && echo "PASS xstart" || { echo "FAIL xstart"; exit 1; }

# Compile a netlist with its testbench in Icarus, run it and look for the verdict. A port width
# that differs from the testbench's is a failure, because Icarus pads or cuts it with a warning.
# So is a delayed signal of a timing check left undriven, which Icarus 12 does and which stops
# every flop of the cell models. The arguments are the name, the netlist and the time-out.
define XSTART_RUN
@mkdir -p $(XSTART_WORK)
@for tool in iverilog vvp; do command -v $$tool > /dev/null \
  || { echo "FAIL xstart-$(1): $$tool is not on PATH"; exit 1; }; done
@[ -f $(2) ] || { echo "FAIL xstart-$(1): no netlist $(2)"; exit 1; }
@[ -f dv/gate/imd_xstart_$(1)_tb.sv ] \
  || { echo "FAIL xstart-$(1): no testbench dv/gate/imd_xstart_$(1)_tb.sv"; exit 1; }
@cells=""; for group in $(GATE_CELL_GROUPS); do \
  file=$$(ls $(XSTART_CELLS)/asap7sc7p5t_$${group}_RVT_TT_*.v 2> /dev/null); \
  [ $$(echo "$$file" | wc -w) -eq 1 ] \
    || { echo "FAIL xstart-$(1): no single $$group cell model in $(XSTART_CELLS)"; exit 1; }; \
  cells="$$cells $$file"; done; \
echo "xstart-$(1): compile $(2) with Icarus"; \
iverilog -g2012 -s imd_xstart_$(1)_tb -I dv/gate -o $(XSTART_WORK)/$(1).vvp $$cells \
  dv/gate/imd_macros.v $(2) dv/gate/imd_xstart_$(1)_tb.sv > $(XSTART_WORK)/$(1)_compile.log 2>&1 \
  || { grep -v "sorry: ifnone" $(XSTART_WORK)/$(1)_compile.log | tail -20; \
       echo "FAIL xstart-$(1): compile"; exit 1; }; \
! grep "warning: Port .* expects" $(XSTART_WORK)/$(1)_compile.log \
  || { echo "FAIL xstart-$(1): port widths differ from the testbench"; exit 1; }; \
! grep -q "will not be driven" $(XSTART_WORK)/$(1)_compile.log \
  || { echo "FAIL xstart-$(1): Icarus leaves the delayed timing-check signals undriven"; exit 1; }
@timeout $(3) vvp -n $(XSTART_WORK)/$(1).vvp 2>&1 | tee $(XSTART_WORK)/$(1).log \
  | grep --line-buffered "xstart-$(1)"; status=$${PIPESTATUS[0]}; \
[ $$status -eq 0 ] && grep -qx "PASS xstart-$(1)" $(XSTART_WORK)/$(1).log \
  && ! grep -q "^FAIL" $(XSTART_WORK)/$(1).log \
  || { grep -q "^FAIL" $(XSTART_WORK)/$(1).log \
       || echo "FAIL xstart-$(1): simulation ended without a verdict (status $$status)"; exit 1; }
endef

# Start a unit's netlist from X and check its control outputs after reset
xstart-%: pnr-synth-%
	$(call XSTART_RUN,$*,$(XSTART_NETLIST),600)

# Start the stitched netlist of the whole block from X. Icarus takes about 9 KB for each cell
# instance, so the block's cells would not compile in 24 GB as instances. Each cell is expanded
# into its model's gates first, which about halves that, and the run then needs about 12 GB.
xstart-top: $(GATE_WORK)/imd_top_gates.v
	$(call XSTART_RUN,top,$<,7200)

$(GATE_WORK)/imd_top_gates.v: $(GATE_NETLIST) dv/gate/imd_inline.py
	@[ $(words $(XSTART_CELL_FILES)) -eq $(words $(GATE_CELL_GROUPS)) ] \
	  || { echo "FAIL xstart-top: no single cell model per group in $(XSTART_CELLS)"; exit 1; }
	@echo "xstart-top: expand the cells of $< into their models' gates"
	@python3 dv/gate/imd_inline.py $< $@.part $(XSTART_CELL_FILES) && mv $@.part $@ \
	  || { rm -f $@.part; exit 1; }

# Stitched netlist of the whole block
gate-netlist: $(GATE_NETLIST)

# Fail on a unit netlist that is missing or older than the RTL rather than synthesize it here,
# because the request agent and the target take about an hour each
$(PNR_WORK)/results/asap7/imd/%/1_2_yosys.v: $(GATE_RTL)
	@echo "FAIL gate-netlist: $@ is missing or older than the RTL, run make pnr-synth-$*"
	@exit 1

# Map the glue with the units as black boxes, then put the unit netlists in their place
$(GATE_NETLIST): $(GATE_UNIT_NETLISTS) $(GATE_RTL) dv/gate/imd_glue.tcl dv/gate/imd_stitch.py
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL gate-netlist: FLOW_HOME is not set"; exit 1; }
	@for tool in yosys python3; do command -v $$tool > /dev/null \
	  || { echo "FAIL gate-netlist: $$tool is not on PATH"; exit 1; }; done
	@mkdir -p $(GATE_WORK)
	@echo "gate-netlist: map the glue with Yosys, log in $(GATE_WORK)/glue.log"
	@GATE_LIB_DIR=$(GATE_LIB_DIR) GATE_WORK=$(GATE_WORK) TMPDIR=/tmp \
	  yosys -q -l $(GATE_WORK)/glue.log -c dv/gate/imd_glue.tcl > /dev/null 2>&1 \
	  || { grep -m 5 "ERROR" $(GATE_WORK)/glue.log; echo "FAIL gate-netlist: glue synthesis"; exit 1; }
	@python3 dv/gate/imd_stitch.py $(GATE_WORK)/glue.v $(GATE_WORK)/glue_units.v $@.part \
	  $(join $(addsuffix =,$(GATE_UNITS)),$(GATE_UNIT_NETLISTS)) | tee $(GATE_WORK)/stitch.log; \
	  [ $${PIPESTATUS[0]} -eq 0 ] || { rm -f $@.part; exit 1; }
	@mv $@.part $@
	@echo "PASS gate-netlist: $@"

# Time the stitched block with the flow's OpenROAD once the flow's repair has buffered the glue.
# The units are named by their instance paths, and every path through one of their ports is a
# crossing between units. TIMING_BLOCK_EMPTY lists nodes whose modules keep only their ports,
# for a machine that cannot hold the whole block.
TIMING_BLOCK_UNITS := g_node*/u_req_agent g_node*/u_target g_node*/u_target/u_txbar g_node*/u_bulk \
  g_node*/u_scope u_req_router u_rsp_router u_ctrl u_cbar
TIMING_BLOCK_EMPTY ?=
TIMING_BLOCK_NETLIST = $(GATE_WORK)/imd_top_timing.v
TIMING_BLOCK_REPORT = $(GATE_WORK)/timing_block.txt
TIMING_BLOCK_LOG = $(GATE_WORK)/flow/logs/asap7/imd/top/timing_block.log

.PHONY: timing-block

timing-block: $(GATE_NETLIST)
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL timing-block: FLOW_HOME is not set"; exit 1; }
	@rm -f $(TIMING_BLOCK_REPORT)
	@echo "timing-block: nodes emptied: $(or $(TIMING_BLOCK_EMPTY),none)"
	@awk -v empty='g_node\\[[$(TIMING_BLOCK_EMPTY)]\\]\\.u_node ' \
	  '/^module / { skip = "$(TIMING_BLOCK_EMPTY)" != "" && $$0 ~ empty; header = 1 } \
	  !skip || header || /^endmodule|^ *(input|output) / { print } \
	  header && /\);$$/ { header = 0 }' $< > $(TIMING_BLOCK_NETLIST)
	@echo "timing-block: log in $(TIMING_BLOCK_LOG)"
	@BLOCK_NETLIST=$(TIMING_BLOCK_NETLIST) BLOCK_REPORT=$(TIMING_BLOCK_REPORT) \
	  BLOCK_UNITS="$(TIMING_BLOCK_UNITS)" BLOCK_EMPTY="$(TIMING_BLOCK_EMPTY)" \
	  $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  WORK_HOME=$(GATE_WORK)/flow SYNTH_BUILD=4sm_64k SYNTH_UNIT=top NUM_CORES=$(BUILD_JOBS) run \
	  RUN_SCRIPT=$(ROOT)/syn/timing_block.tcl RUN_LOG_NAME_STEM=timing_block 2>&1 \
	  | grep --line-buffered "^timing-block"; [ $${PIPESTATUS[0]} -eq 0 ] \
	  || { tail -5 $(TIMING_BLOCK_LOG); echo "FAIL timing-block: OpenROAD"; exit 1; }
	@[ $$(grep -c " ps from " $(TIMING_BLOCK_REPORT)) -eq 4 ] \
	  || { echo "FAIL timing-block: no slack in $(TIMING_BLOCK_REPORT)"; exit 1; }
	@! grep " ps from " $(TIMING_BLOCK_REPORT) | grep -q ": -" \
	  && echo "PASS timing-block: $(TIMING_BLOCK_REPORT)" \
	  || { echo "FAIL timing-block: negative slack in $(TIMING_BLOCK_REPORT)"; exit 1; }
