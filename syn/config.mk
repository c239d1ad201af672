# Imst-DSM synthesis on ASAP7

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# Select the build, the default one for make synth and 4sm_64k for make pnr
SYNTH_BUILD ?= default
BUILD_DEFINES_default := -D IMD_CLUSTER_SMS=16 -D IMD_SMEM_KIB=256 -D IMD_BANKS=32 -D IMD_TRACKERS=64
BUILD_DEFINES_4sm_64k := -D IMD_CLUSTER_SMS=4 -D IMD_SMEM_KIB=64 -D IMD_BANKS=32 -D IMD_TRACKERS=64
BUILD_DEFINES = $(BUILD_DEFINES_$(SYNTH_BUILD))
BUILD_PORTS = $(patsubst IMD_CLUSTER_SMS=%,%,$(filter IMD_CLUSTER_SMS=%,$(BUILD_DEFINES)))

# Select the unit to synthesize as its own top
SYNTH_UNIT ?= req_agent
UNIT_TOP_req_agent := imd_req_agent
UNIT_TOP_target := imd_target
UNIT_TOP_req_router := imd_router
UNIT_TOP_rsp_router := imd_rsp_router
UNIT_TOP_ctrl := imd_ctrl
UNIT_TOP_scope := imd_scope
UNIT_TOP_txbar := imd_txbar
UNIT_TOP_bulk := imd_bulk
UNIT_TOP_mcast := imd_mcast_unit
UNIT_TOP_cbar := imd_cbar
UNIT_TOP_lmem_mux := imd_lmem_mux
UNIT_TOP_exit := imd_exit
UNIT_TOP_node := imd_node
UNIT_TOP_top := imd_top
UNIT_PARAMS_req_router = Ports $(BUILD_PORTS) Channels 2 Multicast 1

# Target parts for make pnr. The flit heads and the response slots default to the ordered
# queue, and the wrappers under syn/ set the other queues and the ingress entry type.
UNIT_TOP_target_ingress := imd_target_ingress_unit
UNIT_TOP_target_flit_ordered := imd_target_flit
UNIT_TOP_target_flit_bulk := imd_target_flit_bulk
UNIT_TOP_target_flit_own := imd_target_flit_own
UNIT_TOP_target_rsp_ordered := imd_target_rsp
UNIT_TOP_target_rsp_own := imd_target_rsp_own
UNIT_TOP_target_bulk := imd_target_bulk
UNIT_TOP_target_warp := imd_target_warp
UNIT_TOP_target_warp_load := imd_target_warp_load
UNIT_TOP_target_warp_head := imd_target_warp_head
UNIT_TOP_target_warp_picks := imd_target_warp_picks
UNIT_TOP_target_lrsp := imd_target_lrsp
UNIT_TOP_target_lrsp_slots := imd_target_lrsp_slots
UNIT_TOP_target_lrsp_lanes := imd_target_lrsp_lanes
UNIT_TOP_target_arb := imd_target_arb
UNIT_TOP_target_banks := imd_target_banks
UNIT_TOP_target_core := imd_target_core
UNIT_TOP_target_merge := imd_target_merge
UNIT_TOP_atomic := imd_atomic

# Request agent parts for make pnr, each kept by synthesis inside the agent
UNIT_TOP_req_coalesce := imd_req_coalesce
UNIT_TOP_req_image := imd_req_image
UNIT_TOP_req_gather := imd_req_gather
UNIT_TOP_req_reassemble := imd_req_reassemble
UNIT_TOP_req_tracker := imd_req_tracker
UNIT_TOP_req_send := imd_req_send
UNIT_TOP_req_done := imd_req_done

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT_TOP_$(SYNTH_UNIT))
export DESIGN_NICKNAME = imd
export FLOW_VARIANT = $(SYNTH_UNIT)
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*$$' $(REPO_DIR)/rtl/imd.f)) \
  $(SYN_DIR)/imd_rsp_router.sv $(SYN_DIR)/imd_mcast_unit.sv $(addprefix $(SYN_DIR)/,imd_target_ingress_unit.sv \
  imd_target_flit_bulk.sv imd_target_flit_own.sv imd_target_rsp_own.sv)
export VERILOG_DEFINES = -D IMD_ASAP7_MACROS $(BUILD_DEFINES)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(SYNTH_UNIT))
export SDC_FILE = $(SYN_DIR)/imd.sdc

# Read with slang and keep only large modules. Slang gives every instance its own module, and
# each kept module costs one ABC run with a fixed start-up of several CPU seconds, so small
# modules are flattened into their parents (the threshold is in NAND2 areas).
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 20000

# Bank, router pool, response slot and context RAMs
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_2048x39.lib \
  $(LIB_DIR)/fakeregfile_32x46.lib \
  $(LIB_DIR)/fakeregfile_64x64.lib \
  $(LIB_DIR)/fakeregfile_128x64.lib

# Time at the slow corner, keep the fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macro halos
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Floorplan of each unit for make pnr. Units with many ports for their logic get a low
# utilization, because the pins need about one micron of die edge per nine ports.
UNIT_UTILIZATION_default := 40
UNIT_UTILIZATION_cbar := 5
UNIT_UTILIZATION_scope := 20
UNIT_UTILIZATION_ctrl := 25
UNIT_UTILIZATION_bulk := 25
UNIT_UTILIZATION_txbar := 30
UNIT_UTILIZATION_mcast := 7
UNIT_UTILIZATION_target_ingress := 30
UNIT_UTILIZATION_target_flit_ordered := 40
UNIT_UTILIZATION_target_flit_bulk := 40
UNIT_UTILIZATION_target_flit_own := 40
UNIT_UTILIZATION_target_rsp_ordered := 30
UNIT_UTILIZATION_target_rsp_own := 30
UNIT_UTILIZATION_target_arb := 35
UNIT_UTILIZATION_target_core := 12
UNIT_UTILIZATION_target_merge := 40
UNIT_UTILIZATION_atomic := 25
UNIT_UTILIZATION_req_coalesce := 35
UNIT_UTILIZATION_req_image := 30
UNIT_UTILIZATION_req_gather := 14
UNIT_UTILIZATION_req_done := 2
UNIT_UTILIZATION_target_warp_head := 25
UNIT_UTILIZATION_target_warp_picks := 35
UNIT_UTILIZATION_lmem_mux := 35

# The target banks hold 32 bank macros of 20 by 167 um and 4,250 port bits. The macro placer
# packed them with only the halos between them, which left no rows beside the macro pins for the
# hold buffers, so they are placed by a script in pairs around channels.
UNIT_DIE_target_banks := 0 0 490 388
UNIT_CORE_target_banks := 2.16 2.16 487.84 385.84
UNIT_MACROS_target_banks := $(SYN_DIR)/imd_target_banks_macros.tcl

# The routers hold 84 (response) and 96 (request) input buffer and output bank macros of 6 by
# 17 um. Every router input bit written into an input buffer macro needs a hold buffer, because
# the macro's 50 ps hold exceeds the minimum input delay, so up to 46 buffers sit at the pins of
# each input buffer macro. A script places the macros in one strip per flit column, in pairs
# around channels that hold those buffers and the crossbar slice of the column.
UNIT_DIE_rsp_router := 0 0 232.2 128.16
UNIT_CORE_rsp_router := 2.16 2.16 230.04 126.0
UNIT_MACROS_rsp_router := $(SYN_DIR)/imd_router_macros.tcl
UNIT_DIE_req_router := 0 0 262.44 128.16
UNIT_CORE_req_router := 2.16 2.16 260.28 126.0
UNIT_MACROS_req_router := $(SYN_DIR)/imd_router_macros.tcl
# Units whose die is set by their pin count place pins on two layers at each edge, which about
# doubles the pins per micron of edge. The detailed router's memory grows with the die area, and
# a coalescer die sized for pins on one layer per edge took over 19 GB in detailed routing.
UNIT_PINS_TWO_LAYERS := req_coalesce req_image lmem_mux target_core target_warp_head \
  target_warp_picks
ifneq ($(filter $(SYNTH_UNIT),$(UNIT_PINS_TWO_LAYERS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

ifneq ($(UNIT_DIE_$(SYNTH_UNIT)),)
export DIE_AREA = $(UNIT_DIE_$(SYNTH_UNIT))
export CORE_AREA = $(UNIT_CORE_$(SYNTH_UNIT))
else
export CORE_UTILIZATION = $(or $(UNIT_UTILIZATION_$(SYNTH_UNIT)),$(UNIT_UTILIZATION_default))
endif
export MACRO_PLACEMENT_TCL = $(UNIT_MACROS_$(SYNTH_UNIT))

# Repair hold to 20 ps rather than 0, because routed parasitics took the last fraction of a
# picosecond back on the reset removal check at the slow corner
export HOLD_SLACK_MARGIN = 20

# Raise the resizer's limit on hold buffers wherever the flow repairs timing after the clock tree
export PRE_CTS_TCL = $(SYN_DIR)/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/pnr_repair.tcl

# Write slack at each corner and the routed net count after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
