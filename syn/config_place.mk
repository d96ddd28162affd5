include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk

# FLOORPLAN AND PLACEMENT
# The banks are mostly macro area, so the core is sized from the macros and
# leaves room for their halos and the buffer trees that feed them.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 4 4
