# One bank as its own unit, from the full-design configuration. The bank
# number comes in on the tie-off input cfg_bank_id, so one netlist serves
# every bank.
include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk

export DESIGN_NAME = cl2_bank
export DESIGN_NICKNAME ?= cl2_bank
export VERILOG_TOP_PARAMS ?= BANKS 4 SETS 512
export SDC_FILE = $(SYN_DIR)/cl2_unit.sdc
