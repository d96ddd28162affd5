SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = cl2_top
export DESIGN_NICKNAME ?= cl2_full

# SOURCES
# The RAM wrappers are swapped for the macro versions in syn/rtl.
RAM_WRAPPERS = rtl/lib/cl2_ram_sp.v rtl/lib/cl2_ram_1r1w.v
RTL_FILES = $(filter-out +incdir+% $(RAM_WRAPPERS),$(shell cat $(REPO_DIR)/rtl/cl2.f))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(RTL_FILES)) \
                       $(SYN_DIR)/rtl/cl2_ram_sp.v $(SYN_DIR)/rtl/cl2_ram_1r1w.v
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export VERILOG_TOP_PARAMS ?= BANKS 4 SETS 512
export SDC_FILE = $(SYN_DIR)/cl2.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# HIERARCHY
# flat: one module, so ABC sees every path whole (one bank fits in memory).
# top: the banks are black boxes, synthesized once on their own from
# config_bank.mk and joined to this netlist for timing.
# units: the caller names every unit in SYNTH_BLACKBOXES and synthesizes
# each on its own from config_unit.mk. Hierarchical synthesis is no way to
# share a unit, because the slang frontend makes one module per instance.
SYNTH_MODE ?= flat
ifeq ($(SYNTH_MODE),top)
export SYNTH_BLACKBOXES = cl2_bank
endif
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
PLATFORM_DIR_ASAP7 = $(FLOW_HOME)/platforms/asap7
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
         fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR_ASAP7)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR_ASAP7)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
