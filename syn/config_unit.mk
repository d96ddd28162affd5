# One unit of the layout build, named by UNIT with its parameters in
# UNIT_PARAMS. pnr.sh holds the list of units and sizes.
include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(SYN_DIR)/cl2_unit.sdc

# FLOORPLAN AND PLACEMENT
# The units are wide at their edges (256-bit data buses), so the core is
# kept loose enough for the pins and the buffers behind them.
#
# At 40% utilization and 0.60 density, cl2_regs left 8,455 violations after
# the first detailed-routing pass, three quarters on M2 (end-of-line keep-out,
# shorts and spacing) with global routing below 40% on every layer. That is
# pin access between abutting cells, so the cells are spread and padded by
# one site on each side.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# TIMING REPAIR
# Hold is repaired to 10 ps rather than 0, because output paths repaired
# to exactly zero after global routing come out a fraction of a
# picosecond negative after extraction.
export HOLD_SLACK_MARGIN = 10
