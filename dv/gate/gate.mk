# Gate-level checks of the 4-SM, 64 KiB netlists

# Run outside CI, on the netlists that make pnr synthesizes
XSTART_UNITS ?= cbar scope ctrl txbar mcast bulk
XSTART_WORK = $(BUILD)/xstart
XSTART_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
XSTART_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
XSTART_NETLIST = $(PNR_WORK)/results/asap7/imd/$*/1_2_yosys.v
XSTART_TB = dv/gate/imd_xstart_$*_tb.sv

.PHONY: xstart

xstart:
	@status=0; \
	for unit in $(XSTART_UNITS); do $(MAKE) --no-print-directory xstart-$$unit || status=1; done; \
	[ $$status -eq 0 ] && echo "PASS xstart" || { echo "FAIL xstart"; exit 1; }

# Start the netlist from X in Icarus and check its control outputs after reset. A port width
# that differs from the testbench's is a failure, because Icarus pads or cuts it with a warning.
# So is a delayed signal of a timing check left undriven, which Icarus 12 does and which stops
# every flop of the cell models.
xstart-%: pnr-synth-%
	@mkdir -p $(XSTART_WORK)
	@for tool in iverilog vvp; do command -v $$tool > /dev/null \
	  || { echo "FAIL xstart-$*: $$tool is not on PATH"; exit 1; }; done
	@[ -f $(XSTART_NETLIST) ] || { echo "FAIL xstart-$*: no netlist $(XSTART_NETLIST)"; exit 1; }
	@[ -f $(XSTART_TB) ] || { echo "FAIL xstart-$*: no testbench $(XSTART_TB)"; exit 1; }
	@cells=""; for group in $(XSTART_CELL_GROUPS); do \
	  file=$$(ls $(XSTART_CELLS)/asap7sc7p5t_$${group}_RVT_TT_*.v 2> /dev/null); \
	  [ $$(echo "$$file" | wc -w) -eq 1 ] \
	    || { echo "FAIL xstart-$*: no single $$group cell model in $(XSTART_CELLS)"; exit 1; }; \
	  cells="$$cells $$file"; done; \
	echo "xstart-$*: compile $(XSTART_NETLIST) with Icarus"; \
	iverilog -g2012 -s imd_xstart_$*_tb -I dv/gate -o $(XSTART_WORK)/$*.vvp $$cells \
	  dv/gate/imd_macros.v $(XSTART_NETLIST) $(XSTART_TB) > $(XSTART_WORK)/$*_compile.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(XSTART_WORK)/$*_compile.log | tail -20; \
	       echo "FAIL xstart-$*: compile"; exit 1; }; \
	! grep "warning: Port .* expects" $(XSTART_WORK)/$*_compile.log \
	  || { echo "FAIL xstart-$*: port widths differ from the testbench"; exit 1; }; \
	! grep -q "will not be driven" $(XSTART_WORK)/$*_compile.log \
	  || { echo "FAIL xstart-$*: Icarus leaves the delayed timing-check signals undriven"; exit 1; }
	@timeout 600 vvp -n $(XSTART_WORK)/$*.vvp 2>&1 | tee $(XSTART_WORK)/$*.log \
	  | grep --line-buffered "xstart-$*"; status=$${PIPESTATUS[0]}; \
	[ $$status -eq 0 ] && grep -qx "PASS xstart-$*" $(XSTART_WORK)/$*.log \
	  && ! grep -q "^FAIL" $(XSTART_WORK)/$*.log \
	  || { grep -q "^FAIL" $(XSTART_WORK)/$*.log \
	       || echo "FAIL xstart-$*: simulation ended without a verdict (status $$status)"; exit 1; }
