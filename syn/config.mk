# Layout of one unit on ASAP7

# The Makefile's pnr rule gives DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME.
LAYOUT_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(LAYOUT_CONFIG_DIR)layout.sdc

# RAM macros of the wrappers, both corners
# The macros' Liberty has one corner only, so the same files serve WC and BC.
MACRO_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(sort $(wildcard $(MACRO_DIR)/lef/fakeram7_*.lef $(MACRO_DIR)/lef/fakeregfile_*.lef))
export ADDITIONAL_LIBS = $(sort $(wildcard $(MACRO_DIR)/lib/NLDM/fakeram7_*.lib $(MACRO_DIR)/lib/NLDM/fakeregfile_*.lib))
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep macros close, since their pins face the rows
# The platform's halo of 10 um wastes a large share of a small unit's die.
export MACRO_PLACE_HALO = 2 2

# Macros have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# Die size and placement density
# Utilization stays at half so that the router has room around the wide
# buses, and the density sits a little above it so that placement spreads
# the cells instead of packing them against the timing repairs.
export CORE_UTILIZATION ?= 50
export PLACE_DENSITY ?= 0.60

# Pack the RAM-bound decode scheduler tighter
# Its die is nearly all macros, and at half utilization its clock tree reached
# 660 ps of latency, so its wide input buses missed hold by up to 250 ps. At
# 70 % the latency stayed about the same, and the hold repair below is what
# closes these inputs.
ifeq ($(DESIGN_NAME),ndb_dec_sched)
export CORE_UTILIZATION = 70
endif

# Give the decoder core's datapaths room for their pins
# Their ports carry whole lane vectors, 8,000 to 11,000 pins, which the edge
# of a die sized by cell area cannot hold at every second track. Pins take
# every track, and the two paths get a lower utilization, which widens the die
# until its edge holds them.
PIN_BOUND_UNITS = ndb_dec_read_path ndb_dec_write_path ndb_dec_cnu
ifneq ($(filter $(DESIGN_NAME),$(PIN_BOUND_UNITS)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),ndb_dec_read_path)
export CORE_UTILIZATION = 35
endif
ifeq ($(DESIGN_NAME),ndb_dec_write_path)
export CORE_UTILIZATION = 12
endif

# Repair hold again after the clock tree where inputs feed macros or wide
# registers directly
HOLD_BOUND_UNITS = ndb_dec_sched ndb_dec_v2c_fifo $(PIN_BOUND_UNITS)
ifneq ($(filter $(DESIGN_NAME),$(HOLD_BOUND_UNITS)),)
export POST_CTS_TCL = $(LAYOUT_CONFIG_DIR)layout_hold.tcl
endif

# Passes of that hold repair
# The decode scheduler takes one, because at 70 % utilization the buffers of
# further passes left global routing too congested to finish.
export HOLD_REPAIR_PASSES ?= 4
ifeq ($(DESIGN_NAME),ndb_dec_sched)
export HOLD_REPAIR_PASSES = 1
endif

# Hold margin
# A small margin keeps the hold repair from ending exactly at zero, which the
# extracted parasitics after routing can then push negative.
export HOLD_SLACK_MARGIN ?= 10

# Report slack, unrouted nets and area for each corner after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_CONFIG_DIR)layout_report.tcl
