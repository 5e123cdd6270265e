export HFPS_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= hfps_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# gate netlist from synthesis, one per block
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(HFPS_SYN_DIR)/hfps.sdc

# slow corner for the flow, fast corner checked beside it
export CORNER = WC
export CORNERS = WC BC

# SRAM macros of the platform
HFPS_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 \
              fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(HFPS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HFPS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
# Rows end 6 um short of both sides of a macro, so that the router can reach the
# pins on the left edge of a column. A placement blockage on the pin side alone
# covered the fixed end caps of the rows and failed the placement check.
export MACRO_ROWS_HALO_X = 6
export MACRO_PLACEMENT_TCL = $(HFPS_SYN_DIR)/macro_place.tcl

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Hold is repaired to 15 ps rather than 0, because the builder, with its clock
# tree deep behind the macro columns, ended 0.4 ps short at the fast corner
# once the routed layout was extracted.
export HOLD_SLACK_MARGIN = 15

# Some blocks have more port bits than a small die holds at every second
# track, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The builder's two table banks hold 22 tall RAMs. In columns on the right of
# a square die the far ones stood 350 um from the logic, which took the table
# reads out of reach of the port budget. Its die is drawn tall enough for four
# RAMs to a column, and the columns stand on both sides of the logic.
# Its ports keep to the left and right edges, beside the registers, because the
# clock pin went to the bottom edge and the clock reached the registers 690 ps
# late. The leaves drive up to 40 registers at a 75 ps clock slew, which keeps
# the tree shallow.
ifeq ($(DESIGN_NAME),hfps_build)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 310 692
export CORE_AREA = 1 1 309 691
export HFPS_MACRO_SIDES = both
export PLACE_PINS_ARGS += -exclude top:* -exclude bottom:*
export CTS_ARGS = -sink_clustering_size 40 -max_slew 75
endif

# The gated unit clocks leave the clock block through ports with the budget of
# a data output, and the timer checks the clock edge itself against it. Each
# gated clock must therefore leave at least 60 ps after the reference
# register's clock at the fast corner, and its falling edge no more than 293 ps
# after it at the slow corner. The gate and the port buffer give only about
# 22 ps at the fast corner, so six buffers are placed after each gate once the
# tree is built, which leaves some tens of picoseconds at both ends. The die is
# drawn large enough to hold the 60 buffers.
ifeq ($(DESIGN_NAME),hfps_clocks)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 8 8
export CORE_AREA = 1 1 7 7
export POST_CTS_TCL = $(HFPS_SYN_DIR)/gate_delay.tcl
export HFPS_GATE_DELAY_STAGES = 6
endif

# The synchronized reset fans out to every register until the resizer buffers
# it after global placement, so recovery and removal are timed only from then
# on. The constraints that a step writes keep the switch for the steps that read
# them, which is why the floorplan turns the checks on again before it writes
# its own, and every later step turns them on once more after loading.
export PRE_FLOORPLAN_TCL = $(HFPS_SYN_DIR)/data_pins_only.tcl
export POST_FLOORPLAN_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_MACRO_PLACE_TCL = $(HFPS_SYN_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(HFPS_SYN_DIR)/data_pins_only.tcl
export PRE_RESIZE_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_DETAIL_PLACE_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_CTS_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_DETAIL_ROUTE_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_FILLCELL_TCL = $(HFPS_SYN_DIR)/all_pins.tcl
export PRE_FINAL_REPORT_TCL = $(HFPS_SYN_DIR)/all_pins.tcl

# slack by corner and unrouted nets, for the layout summary
export POST_FINAL_REPORT_TCL = $(HFPS_SYN_DIR)/final_checks.tcl
