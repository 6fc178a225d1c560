ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
UNIT ?= kd_demap
P ?= 128

export TMPDIR ?= /tmp

.PHONY: synth pnr

# Hierarchical synthesis and pre-placement timing of every unit at the slow corner, one unit at
# a time. SYNTH_TIMEOUT (seconds) stops a unit that runs longer and reports it as failed.
# TIMING_BATCH (cells and port flops, 500,000 by default) sizes each timing run of a unit.
UNITS ?= kd_ingest kd_cdcomp kd_timing kd_mimo kd_adapt kd_foe kd_cpr kd_frame kd_demap kd_dgd kd_ctrl

synth:
	@mkdir -p $(BUILD)
	cd $(ROOT) && syn/synth.sh $(P) $(BUILD)/p$(P) $(UNITS)

# One unit at P = 16 through the stock OpenROAD flow
pnr:
	@mkdir -p $(BUILD)/pnr_$(UNIT)
	cd $(BUILD)/pnr_$(UNIT) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  UNIT=$(UNIT) NUM_CORES=$$(nproc) WORK_HOME=$(BUILD)/pnr_$(UNIT)
