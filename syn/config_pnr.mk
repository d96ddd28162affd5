export DESIGN_NICKNAME = cl2_pnr
export VERILOG_TOP_PARAMS = BANKS 2 SETS 128

include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
