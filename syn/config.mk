# OpenROAD flow configuration for one unit at P = 16, chosen by UNIT
UNIT ?= kd_demap
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_p16
export VERILOG_FILES = $(shell sed -n 's#^rtl/#$(ROOT)/rtl/#p' $(ROOT)/rtl/kd_units.f)
export VERILOG_DEFINES = -DKD_P=16
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6
