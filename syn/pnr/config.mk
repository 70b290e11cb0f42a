# Starboard-BPU layout on ASAP7

# Take the sources, macros, corners and floorplan from the synthesis config
include $(SBP_ORFS_DIR)/config.mk

export SDC_FILE = $(SBP_PNR_DIR)/constraint.sdc

# Time the reset tree, the clock tree and the ports once CTS has built them
export PRE_CTS_TCL  = $(SBP_PNR_DIR)/tree_timing.tcl
export POST_CTS_TCL = $(SBP_PNR_DIR)/clock_timing.tcl

# Repair a little past zero slack
# The repairs work on estimated wires, and the final figures come from the
# routed wires, so both repairs aim above the limit. The detailed route took
# 25.3 ps and 23.3 ps of hold slack from an output port of sbp_ittage and
# of sbp_vpv after a 20 ps repair, so hold aims 50 ps above the limit.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN  = 50

# Let the detailed router clear a few global overflows
# The global route of sbp_btb stopped on 28 overflowed edges beside its pins,
# and the detailed router's violation count is what a run is judged on.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion

# Leave room between the cells for the repair buffers
export PLACE_DENSITY_LB_ADDON = 0.10

# Place the pins one track apart
# A unit alone has far more ports per cell than the whole design, and at the
# default two tracks its pins do not fit around a die sized for its cells.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Keep the other pins clear of the clock pin
export PRE_IO_PLACEMENT_TCL = $(SBP_PNR_DIR)/clock_pin.tcl

# Give the BTB its own floorplan
# On a die sized by utilization the macro placer put a bank table 2 um from
# the left edge, and both runs failed in global routing among the port pins
# beside it. The die is sized from the six macros instead. Two columns of two
# banks and one target table stand back to back around a 12 um channel, 10 um
# apart and 25 um from every edge, with the macro pins facing the side edges
# (2 x 25 + 2 x 33.25 + 12 um wide, 2 x 25 + 2 x 84 + 21.6 + 2 x 10 um high,
# rounded up). Most port pins land on those two edges, so they take M6 as well
# as M4.
ifeq ($(SBP_TOP),sbp_btb)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 128.5 261
export CORE_AREA           = 2 2 126.5 259
export MACRO_PLACEMENT_TCL = $(SBP_PNR_DIR)/btb_macros.tcl
export IO_PLACER_H         = M4 M6
endif

# Let the pipeline's hold repair insert buffers up to 40 % of its instances
# (see tree_timing.tcl)
ifeq ($(SBP_TOP),sbp_pipe)
export SBP_HOLD_BUFFER_PERCENT = 40
endif
