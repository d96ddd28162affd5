# One bank as its own unit, from the full-design configuration. The bank
# number is a parameter until it becomes a tie-off input, so bank 0 stands
# for every bank.
include $(dir $(lastword $(MAKEFILE_LIST)))config_full.mk

export DESIGN_NAME = cl2_bank
export DESIGN_NICKNAME ?= cl2_bank
export VERILOG_TOP_PARAMS ?= BANKS 4 SETS 512 BANK_ID 0
export SDC_FILE = $(SYN_DIR)/cl2_bank.sdc
