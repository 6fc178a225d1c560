# OpenROAD flow configuration for one module of the P = 16 build, chosen by MODULE
MODULE ?= kd_demap
PARAMS ?=
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT := $(abspath $(SYN_DIR)/..)

# Units are the modules that kd_top instantiates. Their ports get the budget of a unit port and
# every other module the budget of a cut between two modules, as in make synth.
UNIT_MODULES := $(shell sed -n 's/^  \(kd_[a-z0-9_]*\) u_.*/\1/p' $(ROOT)/rtl/kd_top.sv)
export PORT_OUTSIDE_PERCENT = $(if $(filter $(MODULE),$(UNIT_MODULES)),30,50)

export PLATFORM = asap7
export DESIGN_NAME = $(MODULE)
# Expanded once, because the flow expands its variables for every command of every stage
export DESIGN_NICKNAME := $(MODULE)$(if $(PARAMS),_$(shell echo '$(PARAMS)' | tr ' ' _))_p16
export VERILOG_FILES = $(filter-out $(foreach slice,$(SLICES),%/$(slice).sv),\
  $(shell sed -n 's#^rtl/#$(ROOT)/rtl/#p' $(ROOT)/rtl/kd_units.f))
export VERILOG_DEFINES = -DKD_P=16 -DKD_RAM_MACROS
export VERILOG_TOP_PARAMS = $(PARAMS)
export SYNTH_SLANG_ARGS = --unroll-limit 1000000
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# RAM MACROS
# KD_RAM_MACROS gives kd_ram_sp and kd_ram_1r1w their macro bodies, which only this flow builds.
# The macro libraries have one corner, so they are timed as they are at WC and at BC.
RAM_MACROS = fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# SLICES
# The rest of a split unit takes the slices named in SLICES as the abstracts of their own runs in
# the same BUILD. Their sources are left out, so the reader takes each one from its library cell
# and passes it no parameters, which keeps the hierarchy check from failing on them.
SLICES ?=
BUILD ?= $(ROOT)/build/syn
SLICE_VIEWS = $(foreach slice,$(SLICES),$(BUILD)/pnr_$(slice)/results/asap7/$(slice)_p16/base/$(slice))
export ADDITIONAL_LEFS += $(addsuffix .lef,$(SLICE_VIEWS))
export ADDITIONAL_GDS = $(foreach slice,$(SLICES),$(BUILD)/pnr_$(slice)/results/asap7/$(slice)_p16/base/6_final.gds)
export LIB_FILES += $(addsuffix _WC.lib,$(SLICE_VIEWS))

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _WC.lib,$(SLICE_VIEWS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _BC.lib,$(SLICE_VIEWS))
export GDS_ALLOW_EMPTY = fake.*

# A module that holds RAM macros gets 10 um of halo left and right of each macro, where its pins
# are, and a core at 15 % utilization. With a 2 um halo the macro placer packs the macros 4 um
# apart with their pins facing each other, where no cell fits, and the clock then reaches the
# macros about 140 ps after the flops at BC, which is more hold than the repair can buffer. The
# placement blockage stays at 2 um so that the clock and data buffers can sit in the channel.
# Every other module, including the rest of a split unit with its slice abstracts, keeps 2 um.
RAM_MODULES = kd_ctrl_capture kd_ctrl kd_adapt_window kd_adapt_error kd_adapt kd_frame_detect \
  kd_frame kd_cpr
RAM_RUN = $(filter $(MODULE),$(RAM_MODULES))
export MACRO_PLACE_HALO = $(if $(RAM_RUN),10 4,2 2)
export MACRO_BLOCKAGE_HALO = 2
# kd_ctrl_regs has more pins (about 1,000) than the edge of a core at 50 % holds, so it gets 40 %.
PIN_MODULES = kd_ctrl_regs
export CORE_UTILIZATION = $(if $(RAM_RUN),15,$(if $(filter $(MODULE),$(PIN_MODULES)),40,50))
export PLACE_DENSITY = 0.6

# POWER GRID
# A slice is laid out as a block that its unit's rest can take whole. It gets the platform's
# grid for a block, with its power pins on M5, and its signals stay at or below M5, so that M6
# of the rest's grid can cross it and connect to those pins. With the stripes of a top-level grid
# a slice had its power pins on M6 and its obstructions up to M7, and the rest's grid found
# nothing to connect over the abstracts (PDN-0233). A module with RAM macros keeps the platform's
# top-level grid, because the block grid does not connect to the macros' pins on M4.
SLICE_RUN = $(if $(SLICES)$(RAM_RUN)$(filter $(MODULE),$(UNIT_MODULES)),,1)
ifneq ($(SLICES),)
export PDN_TCL = $(SYN_DIR)/pnr_pdn.tcl
export PDN_SLICES = $(SLICES)
else ifneq ($(SLICE_RUN),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Worst slack per corner and the unrouted nets, for syn/pnr_report.sh
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
