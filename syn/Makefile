ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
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

# One module of the P = 16 build through the stock OpenROAD flow, with PARAMS as its top-level
# parameters ("NAME VALUE ..."), then the run's routing and corner timing from its reports and,
# for a run that passes, the abstract views that the rest of its unit takes with SLICES
MODULE ?= kd_demap
PARAMS ?=
SLICES ?=
JOBS ?= $(shell nproc)
PNR_RUN = $(BUILD)/pnr_$(MODULE)$(if $(PARAMS),_$(shell echo '$(PARAMS)' | tr ' ' _))$(if $(SLICES),_rest)
FLOW = cd $(PNR_RUN) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  MODULE=$(MODULE) PARAMS='$(PARAMS)' SLICES='$(SLICES)' BUILD=$(BUILD) NUM_CORES=$(JOBS) \
  WORK_HOME=$(PNR_RUN)

pnr:
	@mkdir -p $(PNR_RUN)
	$(FLOW)
	$(ROOT)/syn/pnr_report.sh $(PNR_RUN)
	$(FLOW) do-generate_abstract
