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

# Give the v2c FIFO's macros more edge
# Its twelve RAM macros stand in a column at the die's edge, and at half
# utilization global routing found 2,125 nets to cross that column's edge over
# 1,524 tracks. A lower utilization makes the die and the column taller.
ifeq ($(DESIGN_NAME),ndb_dec_v2c_fifo)
export CORE_UTILIZATION = 30
endif

# Hold margin
# A small margin keeps the hold repair from ending exactly at zero, which the
# extracted parasitics after routing can then push negative.
export HOLD_SLACK_MARGIN ?= 10

# Aim the hold repair of the wide datapaths higher
# Their trees at BC run 40 to 80 ps ahead of the top-level figure, so
# thousands of their outputs get hold buffers, and after routing these came
# out up to 23 ps short of what the repair aimed at with the common margin.
WIDE_HOLD_UNITS = ndb_dec_read_path ndb_dec_write_path ndb_dec_cnu
ifneq ($(filter $(DESIGN_NAME),$(WIDE_HOLD_UNITS)),)
export HOLD_SLACK_MARGIN = 40
endif

# Aim the hold repair of the mapper, the output writer, the rebuild engine,
# the v2c FIFO and the sequencer higher
# Their trees at BC end 50 to 110 ps ahead of the top-level figure, so their
# output paths need hold buffers. With the common margin one output of the
# mapper and of the writer met hold by 15 to 18 ps after global routing and
# missed it by 0.2 ps after detailed routing, the rebuild engine missed it by
# 1.0 ps in one run of two, the FIFO missed it by 4.0 ps and the sequencer,
# with the cell type of QLC dies, by 7.6 ps. The FIFO's tree ends at 157 to
# 182 ps, and its worst hold path with this margin is its count register to
# the count output (13.7 ps).
EARLY_TREE_HOLD_UNITS = ndb_llr_mapper ndb_out_writer ndb_rebuild ndb_dec_v2c_fifo ndb_sequencer
ifneq ($(filter $(DESIGN_NAME),$(EARLY_TREE_HOLD_UNITS)),)
export HOLD_SLACK_MARGIN = 40
endif

# Aim the ingress hold repair higher still
# The clock wires of its wide die come out faster when routed than in the
# global route estimate that the hold repair works from, so its output paths
# lose up to about 55 ps of hold slack at BC after routing. With the common
# margin 1,590 outputs missed hold by up to 18.9 ps. A margin of 60 ps left
# 3.5 ps, and once the configuration port carried the cell types it left
# the plane buffer's read data output 3.7 ps short, so the margin is 80 ps.
ifeq ($(DESIGN_NAME),ndb_ingress)
export HOLD_SLACK_MARGIN = 80
endif

# Estimate the decode scheduler's wires as extraction will
# With the platform's layer values its clock tree was estimated about a fifth
# later than it came out after routing (265 to 371 ps at BC after global
# routing, 211 to 280 ps routed). Its output registers at the tree's early end
# then launched 55 ps sooner than the hold repair assumed, and 19 outputs
# missed hold at BC by up to 6.7 ps with no hold buffer. A margin of 40 ps
# still left 5.4 ps, and a higher one pads the macro inputs as well, whose
# clocks move with the registers. The steps therefore estimate from the
# extraction rules. The Makefile names the router's file for this in
# LAYOUT_ESTIMATE_TCL.
ifeq ($(DESIGN_NAME),ndb_dec_sched)
export LAYER_PARASITICS_FILE = $(LAYOUT_ESTIMATE_TCL)
endif

# Report slack, unrouted nets and area for each corner after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_CONFIG_DIR)layout_report.tcl

# Lay out the decoder core whole with its datapaths' margins
# It holds the read path, the write path and the check-node unit, so it takes
# their hold margin. A lower utilization, as in the read path, gives the wide
# buses between the datapaths room and the macro columns of the FIFO and the
# RAM wrappers more edge.
ifeq ($(DESIGN_NAME),ndb_dec_core)
export CORE_UTILIZATION = 35
export HOLD_SLACK_MARGIN = 40
endif
