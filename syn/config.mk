SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# BUILD
# UNIT is the top module (cl2_top for the whole design) and UNIT_PARAMS its
# parameters. STAGE=place selects the placement-only settings of make place,
# and every other run uses the layout settings of make pnr.
UNIT ?= cl2_top
UNIT_PARAMS ?= BANKS 4 SETS 512
STAGE ?= pnr

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME ?= $(UNIT)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS)
export SDC_FILE = $(SYN_DIR)/cl2.sdc

# SOURCES
# The RAM wrappers are swapped for the macro versions in syn/rtl.
RAM_WRAPPERS = rtl/lib/cl2_ram_sp.v rtl/lib/cl2_ram_1r1w.v
RTL_FILES = $(filter-out +incdir+% $(RAM_WRAPPERS),$(shell cat $(REPO_DIR)/rtl/cl2.f))
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(RTL_FILES)) \
                       $(SYN_DIR)/rtl/cl2_ram_sp.v $(SYN_DIR)/rtl/cl2_ram_1r1w.v
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include

# SYNTHESIS
# A unit is synthesized flat, so ABC sees every path whole. The caller
# joins units by naming them in SYNTH_BLACKBOXES for the top-level glue.
# Hierarchical synthesis is no way to share a unit, because the slang
# frontend makes one module per instance.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The I/O port's age matrices are loops over slot pairs (64 by 64 in the
# one-bank build), past the frontend's default unroll limit of 4,000.
export SYNTH_SLANG_ARGS = --unroll-limit=65536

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

# FLOORPLAN AND PLACEMENT
# The units are wide at their edges (256-bit data buses), so the core is
# kept loose enough for the pins and the buffers behind them.
#
# At 40% utilization and 0.60 density, cl2_regs left 8,455 violations after
# the first detailed-routing pass, three quarters on M2 (end-of-line keep-out,
# shorts and spacing) with global routing below 40% on every layer. Spread to
# 30% and 0.50 with one site of padding, it left 8,554, so spreading does not
# buy pin access.
#
# The detailed router's memory grows with the die rather than the cells. At
# 30%, cl2_regs (11,700 um^2 die) reached 8.9 GB halfway through the first
# pass and cl2_prefetch (19,600 um^2) 5.2 GB a tenth of the way in. The core
# is therefore packed to 45% without padding, which shrinks the die by a
# third.
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# The crossbar is bound by its pins rather than its cells: 8,338 port bits
# for 1,874 um^2 of cells in the two-bank build. With the pin placer's
# default of two tracks between pins, M4 to M7 give 73 pin slots per
# micrometre of core side, so the pins needed a 125 um core (12%
# utilization) and filled 91% of its slots. Its detailed routing passed
# 10 GiB after 5 minutes, and the memory grows with the die.
#
# Pins are therefore placed on every track, which halves the side they
# need, and the core is packed to 22%. That is a 92 um core (8,492 um^2
# against 15,580) with 62% of its 13,508 slots used. Global placement ends
# at a weighted routing congestion of 0.98 against 1.03 at 12%, and the
# HPWL of the I/O nets halves (229,000 um against 446,000). At 30% (79 um)
# the placement could not bring congestion below 1.35.
ifeq ($(UNIT),cl2_xbar)
export CORE_UTILIZATION = 22
export PLACE_DENSITY = 0.40
endif

# Several bank sub-units are bound by their pins in the same way. At 45%,
# cl2_bank_match (3,782 pins) got 2,232 pin slots on M4 and M5 and stopped
# in pin placement. These units take the crossbar's pin layers and spacing
# and keep the common utilization. So do the MSHR sub-units that read the
# state of every entry (cl2_mshr_fwd, 3,341 pins, stopped with 1,732 slots).
PIN_BOUND_UNITS = cl2_xbar cl2_bank_match cl2_bank_lbuf cl2_bank_rsp \
                  cl2_bank_srsp cl2_bank_mnt \
                  cl2_mshr_table cl2_mshr_fwd cl2_mshr_ar cl2_mshr_wake \
                  cl2_bank_buffer cl2_pipe_write
ifneq ($(filter $(UNIT),$(PIN_BOUND_UNITS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# The line-buffer port selection (2,354 pins, 132 um^2 of cells at 45%)
# needed a 226 um perimeter at the common pin spacing against 82 um. With
# pins on every track it needs half of that, so its core is packed to 20%.
ifeq ($(UNIT),cl2_bank_buffer)
export CORE_UTILIZATION = 20
endif

# The arbiter left global routing congested at 45%, and the P4 response
# stage failed detailed placement, so both are spread to 30%.
ifneq ($(filter $(UNIT),cl2_bank_arb cl2_pipe_respond),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
endif

# The data array command unit (630 pins) is given a die large enough for
# its pins on M4 and M5 at the common spacing. With its pins on every
# track of M4 to M7, at 45% and at 30%, the router kept one M7 spacing
# violation through every late iteration.
ifeq ($(UNIT),cl2_bank_dcmd)
export CORE_UTILIZATION = 30
endif

# The prefetch-use bits are one 128 x 64 register file macro (8.4 x 33.6
# um) and little logic, so a core sized by utilization is shorter than the
# macro.
ifeq ($(UNIT),cl2_bank_pfuse)
export CORE_UTILIZATION = 20
endif

# TIMING REPAIR
# Hold is repaired to 10 ps rather than 0, because output paths repaired
# to exactly zero after global routing come out a fraction of a
# picosecond negative after extraction.
export HOLD_SLACK_MARGIN = 10

# cl2_wbslot drives wb_want, wb_need_ack and wb_p4_data, and
# cl2_core_adapter its SRSP beat, from registers through a gate or none.
# Repaired to 10 ps after global routing, wb_want[2] came out at -1.6 ps and
# adp_srsp_data[142] at -0.5 ps at BC after extraction, so these units
# repair to 25 ps.
ifneq ($(filter $(UNIT),cl2_wbslot cl2_core_adapter),)
export HOLD_SLACK_MARGIN = 25
endif

# The resizer stops at a buffer count of 20% of the instances. A unit whose
# outputs come straight from its registers needs hold buffers per output
# instead, because a flop and the port buffer give 60 ps at BC against the
# 87 ps that the SDC asks of every output. cl2_bank_fix (197 such outputs
# in 1,218 instances) stopped in CTS at 271 buffers with 7.7 ps of hold
# slack, short of the 10 ps margin, and cl2_bank_events (237 in 1,450) at
# 290 buffers with -3.5 ps. These units may add buffers up to half their
# instance count, through the repair hook that syn/flow.sh writes beside
# each layout.
HOLD_BOUND_UNITS = cl2_bank_fix cl2_bank_events cl2_bank_config cl2_pipe_issue
ifneq ($(filter $(UNIT),$(HOLD_BOUND_UNITS)),)
export HOLD_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(WORK_HOME)/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(WORK_HOME)/hold_buffers.tcl
endif

# PLACEMENT ONLY
# The full-size bank is mostly macro area, so its core is sized from the
# macros and leaves room for their halos and the buffer trees that feed
# them.
#
# The floorplan stage only strips the ABC buffers. Repairing setup there
# with wire-load models runs for hours on the failing bank paths and is
# redone after placement anyway. Placement is neither timing- nor
# routability-driven, which keeps the run inside an hour, and the buffer
# trees come from repair_design in the resize step.
ifeq ($(STAGE),place)
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 4 4
export REMOVE_ABC_BUFFERS = 1
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif
