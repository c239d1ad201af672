# Layout of the 4-SM, 64 KiB build

PNR_WORK := $(BUILD)/pnr
PNR_UNITS ?= cbar exit lmem_mux scope ctrl bulk txbar mcast req_router rsp_router \
  $(PNR_TARGET_PARTS) $(PNR_REQ_AGENT_PARTS)

# The target is synthesized and laid out as its kept submodules. The transaction barriers are
# one of them, named txbar.
TARGET_PARTS := target_banks target_ingress target_flit_ordered target_flit_bulk \
  target_flit_own target_rsp_ordered target_rsp_own target_bulk target_arb target_core \
  target_merge atomic target_lrsp_slots target_lrsp_lanes target_warp_load target_warp_head \
  target_warp_picks
PNR_TARGET_PARTS = $(filter-out $(PNR_TOO_LARGE),$(TARGET_PARTS))

# The request agent is laid out as its kept submodules, the lane images among them
PNR_REQ_AGENT_PARTS := req_coalesce req_image req_gather req_reassemble req_tracker req_send \
  req_done

# Units past about 60,000 cells, which need more memory than one build machine has. They fail
# make pnr until they are split into parts that are laid out alone.
PNR_TOO_LARGE :=

# Run the flow with one job, as make synth does, and with four threads. The detailed router's
# memory follows the die more than the threads: the coalescer on its earlier die took 20 GB with
# eight threads and 19 GB with four.
PNR_THREADS ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(PNR_WORK) SYNTH_BUILD=4sm_64k SYNTH_UNIT=$* NUM_CORES=$(PNR_THREADS)
PNR_LOGS = $(PNR_WORK)/logs/asap7/imd/$*

# Lay out every unit even after one fails, then judge them all from the table. A unit counts only
# with the mark that its layout finished in this run, so reports left from an earlier run of a
# unit that now fails are never read as a pass.
pnr:
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) \
	  || echo "pnr: some units failed, the table below names them"
	@python3 syn/pnr_table.py $(PNR_WORK) $(PNR_UNITS)
	@$(foreach unit,$(PNR_TOO_LARGE),echo "FAIL pnr-$(unit): too large to lay out whole$(if \
	  $(PNR_CELLS_$(unit)), ($(PNR_CELLS_$(unit)) cells))";) [ -z "$(PNR_TOO_LARGE)" ]

# Synthesize on its own first, so that a lock can be held around that step alone
pnr-synth-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL pnr-$*: FLOW_HOME is not set"; exit 1; }
	@rm -f $(PNR_WORK)/finished/$*
	@echo "pnr: synthesize $*, logs in $(PNR_LOGS)"
	@TMPDIR=/tmp $(PNR_FLOW) synth > /dev/null \
	  || { tail -30 $(PNR_LOGS)/1_2_yosys.log; echo "FAIL pnr-$* synthesis"; exit 1; }

# Time the 4-SM netlist before placement, as make synth does
pnr-timing-%: pnr-synth-%
	@$(PNR_FLOW) run RUN_SCRIPT=$(ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing > /dev/null \
	  || { echo "FAIL pnr-timing-$*"; exit 1; }
	@echo "pnr-timing-$*: $$(head -1 $(PNR_WORK)/reports/asap7/imd/$*/synth_timing.txt) ps"

pnr-%: pnr-synth-%
	@echo "pnr: lay out $*"
	@TMPDIR=/tmp $(PNR_FLOW) finish > $(PNR_LOGS)/pnr.log 2>&1 \
	  || { tail -30 $(PNR_LOGS)/pnr.log; echo "FAIL pnr-$* layout"; exit 1; }
	@mkdir -p $(PNR_WORK)/finished && touch $(PNR_WORK)/finished/$*
	@python3 syn/pnr_table.py $(PNR_WORK) $*
