# Router unit test

ROUTER_BUILD := $(BUILD)/router
ROUTER_SOURCES := dv/router/router.vlt rtl/imd_pkg.sv rtl/imd_fifo.sv rtl/imd_credit.sv rtl/imd_age_arb.sv \
  rtl/imd_sram_1r1w.sv rtl/imd_router_queue.sv rtl/imd_router_output.sv rtl/imd_mcast.sv rtl/imd_router.sv \
  dv/formal/imd_router_check.sv dv/formal/imd_fifo_check.sv dv/formal/imd_mcast_check.sv dv/formal/imd_router_bind.sv \
  dv/router/imd_router_harness.sv dv/router/imd_router_tb.sv
# The run takes about a minute of CPU at -O0 and 10 s at -O1, but -O1 doubles the compile.
# Verilator's default unroll count stays: with --unroll-count 4 the C++ shrinks from 64 to 27 MB,
# but the 16- and 7-port routers then lose flits and fail sources_legal_m.
ROUTER_CFLAGS := -O0

.PHONY: test-router

test-router: $(ROUTER_BUILD)/Vimd_router_tb
	@echo "test-router: running every configuration"
	@$(ROUTER_BUILD)/Vimd_router_tb

$(ROUTER_BUILD)/Vimd_router_tb: $(ROUTER_SOURCES)
	@echo "test-router: building"
	@mkdir -p $(ROUTER_BUILD)
	@$(VERILATOR) --binary $(VERILATOR_FLAGS) -CFLAGS "$(ROUTER_CFLAGS)" --timescale 1ns/1ps \
	  --top-module imd_router_tb \
	  --Mdir $(ROUTER_BUILD) -o Vimd_router_tb $(ROUTER_SOURCES) > $(ROUTER_BUILD)/build.log 2>&1 || \
	  { tail -40 $(ROUTER_BUILD)/build.log; echo "FAIL test-router (build)"; exit 1; }
