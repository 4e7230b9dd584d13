# Bollard-SSF layout settings for ASAP7

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# Design
# PNR_UNIT names the module that is laid out (bol_top, the lane or one unit
# of the layout build) and PNR_NETLIST its synthesized netlist. PNR_DESIGN is
# the netlist's top module, which differs from PNR_UNIT only for the lane
# block (PNR_LANE_BLOCK, named below).
export PLATFORM = asap7
export DESIGN_NAME = $(or $(PNR_DESIGN),$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/../bol_top.sdc

# RAM macros
FAKERAMS = fakeram_32x46 fakeram7_64x28 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34
export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Collector floorplan
# The hash set's wide bucket buses ran global routing up to 173% of the
# tracks at 50% utilization, so the collector gets a larger core and a lower
# placement density.
ifeq ($(PNR_UNIT),bol_collector)
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45
endif

# BP pre-decoder hold margin
# The whole pre-decoder's clock tree spans about 250 ps, and one RAM read
# into its wrapper's hold register lost 14 ps of hold with the routed
# parasitics, after the last repair had left it positive. Repair hold with
# a margin, so the routed wires do not take that path below zero.
ifeq ($(PNR_UNIT),bol_bp)
export HOLD_SLACK_MARGIN = 30
endif

# Lane hard block
# make pnr lays out one lane as a hard block and then the top with two
# instances of it. The top's synthesis names the lane box by its parameters,
# and PNR_LANE_BLOCK passes that name to both runs. The top's M6 stripes cross
# the block and drop onto its M5 stripes, so the block routes no higher than
# M5, and it is placed more loosely than the units to make up for the two
# layers it gives up.
ifeq ($(DESIGN_NAME),$(PNR_LANE_BLOCK))
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.45
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(LAYOUT_DIR)/lane_pdn.tcl
endif

# Lane block macro halo
# With the 2 um halo of the units, a later lane netlist had two of its
# column-to-generator RAM macros placed side by side at the die's top edge,
# and global routing stopped there with 1,815 nets to take across an edge
# of 1,377 tracks. A wider halo keeps the macros further apart and further
# from the edge. With 5 um, the lane with its border registers placed two
# qubit-to-check RAM macros so that an M5 supply stripe jogged between
# them and left a VDD and a VSS piece too close, the one DRC violation of
# that layout, so the halo is 6 um.
ifeq ($(DESIGN_NAME),$(PNR_LANE_BLOCK))
export MACRO_PLACE_HALO = 6 6
endif

# Lane block hold margin
# With no margin the routed lane missed hold at the slow corner by up to
# 5.6 ps, from its table write ports into the BP tables' input registers,
# after the last repair had left those paths positive, as the BP pre-decoder
# did when laid out alone. Repair hold with a margin, so the routed wires do
# not take them below zero. With 20 ps, detailed routing took about 23 ps
# from the BP beat inputs at the fast corner and left them 2.9 ps short, so
# the margin is 35 ps. The repair after clock tree synthesis then stops at
# its buffer limit, and the one after global routing puts in the rest.
ifeq ($(DESIGN_NAME),$(PNR_LANE_BLOCK))
export HOLD_SLACK_MARGIN = 35
endif

# Top with the lane blocks
# The lane block comes in through its abstract, its timing model at each
# corner and its GDS, all written by the lane run into PNR_LANE_RESULTS.
# The macro placer stacked the two blocks at the die's left edge, where most
# of their pins faced a narrow strip and the channel between them, and the
# top's paths to them missed the clock by up to 4.7 ns after placement. The
# blocks are therefore placed by script in the top corners of a wide die,
# with a channel of about 210 um between them and a band of about 215 um
# below them for the top's own cells.
ifeq ($(DESIGN_NAME),bol_top)
LANE_VIEWS = $(PNR_LANE_RESULTS)/$(PNR_LANE_BLOCK)
export ADDITIONAL_LEFS += $(LANE_VIEWS).lef
export ADDITIONAL_GDS = $(PNR_LANE_RESULTS)/6_final.gds
export WC_LIB_FILES += $(LANE_VIEWS)_WC.lib
export BC_LIB_FILES += $(LANE_VIEWS)_BC.lib
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1290 760
export CORE_AREA = 2 2 1288 758
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/top_macros.tcl
export PLACE_DENSITY = 0.50
endif

# Top hold margin
# The top's first routed layout missed hold by up to 26.7 ps at the slow
# corner, from the X lane block into the readout decoder's registers, after
# the last repair had left those paths positive, as the lane's own table
# write paths did. Repair hold with a margin of 20 ps. A margin of 40 ps
# made the repair stop at its buffer limit with the lanes' inputs still
# 33 ps short at the fast corner, so the lane takes the rest (below).
ifeq ($(DESIGN_NAME),bol_top)
export HOLD_SLACK_MARGIN = 20
endif

# Lane block input hold
# The border registers of the top drive the lane's inputs with no logic
# between, and at the fast corner the top's tree clocks them up to about
# 45 ps before the lane's own input registers, so the round syndrome and
# credit inputs missed hold at the top by up to 7.5 ps after routing. The
# lane therefore takes the minimum delay of every input, reset included,
# as 50 ps before its reference register's clock instead of 50 ps after,
# and repairs hold on those paths inside the block.
ifeq ($(DESIGN_NAME),$(PNR_LANE_BLOCK))
export PORT_MIN_INPUT_DELAY = -50
endif

# Port timing and the corner report
# Every port delay, reset included, is counted from the clock's arrival at
# one of the laid-out module's own flops (port_timing.tcl). A unit's or the
# lane's ports face registers of the rest of the block on the same clock
# tree, and the whole block's ports face registers of the chip around it,
# whose clock tree is balanced to this block's insertion delay, as its
# timing model gives it.
export PRE_CTS_TCL = $(LAYOUT_DIR)/port_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corner_report.tcl
