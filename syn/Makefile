ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
P ?= 128

export TMPDIR ?= /tmp

.PHONY: synth pnr netlist

# Hierarchical synthesis and pre-placement timing of every unit at the slow corner, one unit at
# a time. SYNTH_TIMEOUT (seconds) stops a unit that runs longer and reports it as failed.
# TIMING_BATCH (cells and port flops, 500,000 by default) sizes each timing run of a unit.
UNITS ?= kd_ingest kd_cdcomp kd_timing kd_mimo kd_adapt kd_foe kd_cpr kd_frame kd_demap kd_dgd kd_ctrl

synth:
	@mkdir -p $(BUILD)
	cd $(ROOT) && syn/synth.sh $(P) $(BUILD)/p$(P) $(UNITS)

# One module of the P = 16 build through the stock OpenROAD flow, with PARAMS as its top-level
# parameters ("NAME VALUE ..."), then the run's routing and corner timing from its reports
MODULE ?= kd_demap
PARAMS ?=
JOBS ?= $(shell nproc)
RUN_NAME = $(MODULE)$(if $(PARAMS),_$(shell echo '$(PARAMS)' | tr ' ' _))
PNR_RUN = $(BUILD)/pnr_$(RUN_NAME)
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk MODULE=$(MODULE) \
	PARAMS='$(PARAMS)' NUM_CORES=$(JOBS)

pnr:
	@mkdir -p $(PNR_RUN)
	cd $(PNR_RUN) && $(FLOW) WORK_HOME=$(PNR_RUN)
	$(ROOT)/syn/pnr_report.sh $(PNR_RUN)

# The same module through the flow's yosys step alone, for the netlist tests. The RAM wrappers
# stay black boxes, as their macros would, and simulate with their behavioural models. The target
# stops there because the flow's next step rejects the parameters that a black box keeps.
NETLIST_RUN = $(BUILD)/netlist_$(RUN_NAME)

netlist:
	@mkdir -p $(NETLIST_RUN)
	cd $(NETLIST_RUN) && $(FLOW) WORK_HOME=$(NETLIST_RUN) SYNTH_BLACKBOXES='kd_ram_sp kd_ram_1r1w' \
	  $(NETLIST_RUN)/results/asap7/$(RUN_NAME)_p16/base/1_2_yosys.v
