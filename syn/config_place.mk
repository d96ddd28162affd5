# A single unit (UNIT, UNIT_PARAMS) or a whole build
ifdef UNIT
include $(dir $(lastword $(MAKEFILE_LIST)))config_unit.mk
else
include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk
endif

# FLOORPLAN AND PLACEMENT
# The banks are mostly macro area, so the core is sized from the macros and
# leaves room for their halos and the buffer trees that feed them.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 4 4

# The floorplan stage only strips the ABC buffers. Repairing setup there
# with wire-load models runs for hours on the failing bank paths and is
# redone after placement anyway. Placement is neither timing- nor
# routability-driven, which keeps the run inside an hour, and the buffer
# trees come from repair_design in the resize step.
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
