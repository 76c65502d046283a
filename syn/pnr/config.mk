# Layout of one unit of the router or the interface

# Repository root and the unit to lay out
MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_UNIT ?= mar_rt_vca

# Take the file list and constraints of the block that holds the unit
ifneq ($(filter mar_rt_% mar_router,$(PNR_UNIT)),)
  MAR_BLOCK := mar_router
  MAR_FILELIST := $(MAR_ROOT)/rtl/router.f
else
  MAR_BLOCK := mar_ni
  MAR_FILELIST := $(MAR_ROOT)/rtl/ni.f
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = marostica
export VERILOG_FILES = $(addprefix $(MAR_ROOT)/,$(shell grep -v '^+' $(MAR_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(MAR_ROOT)/rtl/include
export VERILOG_DEFINES = -D MAR_ASAP7_MACROS
export SDC_FILE = $(MAR_ROOT)/syn/$(MAR_BLOCK).sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 2353
export ADDER_MAP_FILE :=

# Memory macros of the router's input buffers, the reorder buffer, the request side and the target
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for the flow, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Pins of the pin-bound units (the crossbar and the local link carry whole flits on every
# side) fit the default die only one track apart. Other units keep the default two tracks,
# because a clock pin one track from its neighbours on M4 left spacing violations that
# detailed routing could not clear.
ifneq ($(filter mar_rt_swa mar_ni_port,$(PNR_UNIT)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Give the crossbar a larger die. At 40% its 3,937 pins take 81% of the edge slots one
# track apart, and detailed routing was left with thousands of violations.
ifeq ($(PNR_UNIT),mar_rt_swa)
  export CORE_UTILIZATION = 20
endif

# Widen the channel beside each register-file macro of the input port. Every one of its
# 154 pins sits on one 16.8 um edge, and the first layout left most of its violations
# there with the default 2 um halo. The die grows to keep room for the cells.
ifeq ($(PNR_UNIT),mar_rt_in)
  export MACRO_PLACE_HALO = 5 5
  export CORE_UTILIZATION = 30
endif

# Give the link receiver a larger die for its pins. Its 1,700 cells fill a die of about
# 26 um at 40%, and its 664 pins (a link word in, a flit out, the reverse word back) would
# take 61% of the edge slots two tracks apart. At 20% they take about 45%.
ifeq ($(PNR_UNIT),mar_rt_link_rx)
  export CORE_UTILIZATION = 20
endif

# Repair the input port's hold paths with some margin. The flow repairs at the slow corner,
# and four paths that met hold there by 2 ps missed it at the fast corner after detailed
# routing by up to 2 ps.
ifeq ($(PNR_UNIT),mar_rt_in)
  export HOLD_SLACK_MARGIN = 20
endif

# Spread the clock crossing over a larger die. At 40% its first detailed routing pass left
# 7,817 violations among the FIFO data flops and three passes did not clear them.
ifeq ($(PNR_UNIT),mar_cdc)
  export CORE_UTILIZATION = 28
  export PLACE_DENSITY = 0.50
endif

# The interface's large units with register-file macros get the input port's wider halo
# and a larger die. The request side's first layout at 40% stopped in global routing with
# 55 overflows; the clock crossing needed 28% and 0.50 to route.
ifneq ($(filter mar_ni_rob mar_ni_tgt,$(PNR_UNIT)),)
  export MACRO_PLACE_HALO = 5 5
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY = 0.55
endif
ifeq ($(PNR_UNIT),mar_ni_req)
  export MACRO_PLACE_HALO = 5 5
  export CORE_UTILIZATION = 28
  export PLACE_DENSITY = 0.50
endif
