UDC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
UDC_TOP ?= udc_top
UDC_FILELIST ?= $(UDC_ROOT)/rtl/udc_top.f
UDC_PARAMS ?=

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(UDC_TOP)
export DESIGN_NICKNAME = $(UDC_TOP)
export VERILOG_FILES = $(addprefix $(UDC_ROOT)/,$(filter-out +% -% //%,$(shell cat $(UDC_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(UDC_ROOT)/rtl
export VERILOG_DEFINES = -D UDC_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(subst =, ,$(UDC_PARAMS))
export SDC_FILE = $(UDC_ROOT)/syn/udc.sdc
export POST_FINAL_REPORT_TCL = $(UDC_ROOT)/syn/pnr_check.tcl

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every size the RAM wrappers can pick. The platform has no GDS for them.
UDC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(UDC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UDC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# Every signal pin of a macro sits on one side edge. Five microns there give a cell-free strip
# with an M3 track for each of the 138 pins of a fakeram7_128x64 and keep the placer from
# facing a pin edge into a 4 um channel, as it did at two. The top and bottom edges have no pins.
export MACRO_PLACE_HALO = 5 2

# FLOORPLAN
# The packetizer has about 1,800 port bits for 5,000 cells, and at 40% its die edge is too
# short for the pins at the placer's two-track spacing. A slice core's port registers have
# about 3,200 port bits for 6,500 cells and need 305 um of die edge, 245 um at 30%.
ifeq ($(UDC_TOP),udc_core_port)
export CORE_UTILIZATION ?= 15
endif
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2

# PLACEMENT
# The target density is a tenth of the way from the evenly spread density of the cells to full,
# in place of the platform's fixed 60%, which ignores the core utilization above. At 60% the
# cells filled only part of the core, and the router left M2 end-of-line violations there.
export PLACE_DENSITY_LB_ADDON = 0.10

# HOLD REPAIR
# A unit's minimum input delay (5% of the period) is taken from the ideal clock edge, while
# its capturing flops sit about 200 ps down the clock tree, so every input bit that goes
# straight into a flop is a hold path at the unit's layout. The loop (1,014 endpoints) needs
# more hold buffers than the 20% of the block that the resizer allows by default. The limit
# only acts when it is reached: the slice core's port registers (udc_core_port) reach it.
export UDC_HOLD_BUFFER_PERCENT = 45
# Hold repair aims 20 ps past zero, because it runs on global-route parasitics and the extracted
# ones of the detailed route can come out a few picoseconds worse (4.5 ps at a line store RAM's
# write data at BC).
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(UDC_ROOT)/syn/pnr_hold_budget.tcl
export PRE_GLOBAL_ROUTE_TCL = $(UDC_ROOT)/syn/pnr_hold_budget.tcl
