ROOT := $(abspath ..)
BUILD ?= $(ROOT)/build/syn
UNIT ?= kd_demap
P ?= 128

export TMPDIR ?= /tmp

.PHONY: synth pnr

# Full-size hierarchical synthesis, each unique module once with the hierarchy kept
synth:
	@mkdir -p $(BUILD)
	cd $(ROOT) && yosys -l $(BUILD)/synth_p$(P).log \
	  -p 'read_slang -f rtl/kd_p$(P).f --top kd_top; synth -top kd_top -noabc; tee -o $(BUILD)/synth_p$(P)_stat.txt stat'

# One unit at P = 16 through the stock OpenROAD flow
pnr:
	@mkdir -p $(BUILD)/pnr_$(UNIT)
	cd $(BUILD)/pnr_$(UNIT) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
	  UNIT=$(UNIT) NUM_CORES=$$(nproc) WORK_HOME=$(BUILD)/pnr_$(UNIT)
