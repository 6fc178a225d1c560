SHELL := /bin/bash
BUILD ?= build
# JOBS is the number of cores a run may use. A testbench build compiles on at most three of them.
JOBS ?= $(shell nproc)
BUILD_JOBS := $(shell echo $$(( $(JOBS) < 3 ? $(JOBS) : 3 )))
VERILATOR ?= verilator
SEED ?= 1

# Yosys's abc hangs when TMPDIR is long, so every tool gets a short one.
export TMPDIR ?= /tmp

RTL_DEPS := $(wildcard rtl/*.sv rtl/*.f)
BIND_SRC := $(sort $(wildcard dv/bind/*.sv))
MODEL_SRC := $(sort $(wildcard dv/model/kd_model*.c dv/model/kd_bitexact*.c))
TB_SRC := $(sort $(wildcard dv/tb/*.sv))
TB_C_SRC := $(sort $(wildcard dv/tb/*.c))
TB_DEPS := $(TB_SRC) $(TB_C_SRC) $(wildcard dv/tb/*.svh) sw/kd_regs.h

# Generated code is compiled at -Og, which takes about a third of the compile time of -Os and runs
# the unit tests about as fast.
SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(BUILD_JOBS) -MAKEFLAGS CFLAGS=-O2 -MAKEFLAGS OPT_FAST=-Og \
	-Idv/tb -Idv/model -Irtl

# UNIT TESTS
# Each entry is unit:test; the unit testbench is dv/unit/<unit>/tb_<unit>.sv.
UNIT_TESTS := \
	kd_ingest:default \
	kd_cdcomp:default \
	kd_cdcomp_twiddle:default \
	kd_timing:all \
	kd_timing:low_snr \
	kd_mimo:default \
	kd_adapt:default \
	kd_foe:default \
	kd_cpr:default \
	kd_cpr:search \
	kd_frame:default \
	kd_frame_noise:default \
	kd_demap:default \
	kd_dgd:default \
	kd_ctrl:default

# Unit tests of the shipped build. The testbench of each is built from rtl/kd_p128.f.
UNIT_TESTS_P128 := kd_timing:low_snr kd_cpr:default

# TOP-LEVEL TESTS
TOP_TESTS_P16 := smoke_qpsk smoke_16qam cd_qpsk ber_16qam reset_mid_traffic random_init \
	invalid_words commit_in_flight apb_regs lane_skew iq_impairments zero_input timing_lock_time \
	foe_offset:fo_ghz=2.5 foe_offset:fo_ghz=-2.5 foe_sweep phase_slip snr_estimate llr_auto \
	qpsk_low_snr monitors frame_wrong_link frame_wrong_link:qam
TOP_TESTS_P128 := smoke_qpsk:chain smoke_16qam:chain cd_qpsk:cd=1600 cd_qpsk:cd=-1600 tracking sat_invariant
TOP_TESTS_P16 += adapt_blind adapt_same_pol adapt_align:skew=1 adapt_align:skew=2 adapt_sop_track \
	adapt_cog acq_zero_input acq_lock_loss adapt_dgd timing_step_low_snr:draw=1
TOP_TESTS_P128 += acq_time:case=0 acq_time:case=1:chain acq_time:case=2 acq_time:case=3 acq_wrong_cd
TOP_TESTS_P128 += accuracy:fo_ghz=0 accuracy:fo_ghz=2.5 accuracy_adapt:fo_ghz=0 accuracy_adapt:fo_ghz=2.5
TOP_TESTS_P128 += acq_time:case=0:worst_phase timing_low_snr timing_low_snr:qam phase_slip:chain acq_zero_input \
	adapt_same_pol adapt_dgd foe_offset:fo_ghz=2.5 foe_offset:fo_ghz=-2.5 acq_accuracy acq_foe_load
TOP_TESTS_P128 += tracking:worst tracking:worst:reverse acq_same_pol acq_same_pol:draw=2
TOP_TESTS_P16 += frame_zero_energy
TOP_TESTS_P128 += frame_zero_energy
TOP_TESTS_P128 += acq_same_pol:draw=3:noise=12 acq_same_pol:draw=3:noise=9 acq_same_pol:draw=4:noise=13
TOP_TESTS_P128 += lock_tracking:draw=10 lock_tracking:draw=2:llr_written:esn0=13.903
TOP_TESTS_P128 += acq_random:draw=10
TOP_TESTS_P16 += lock_dgd:draw=75 lock_dgd:draw=16
TOP_TESTS_P16 += lock_tracking:draw=12 acq_accuracy:case=2:draw=103 acq_accuracy:case=3:draw=102 acq_zero_input:draw=101
TOP_TESTS_P128 += acq_random:draw=8 acq_random:draw=36
TOP_TESTS_P128 += acq_draw:draw=D:noise=4 acq_draw:draw=E:noise=2 acq_draw:draw=F:noise=7 \
	acq_draw:draw=G:noise=4:cma_bound=1152 acq_draw:draw=H:cma_bound=1152 \
	acq_draw:draw=J:cma_bound=1152 acq_draw:draw=K:cma_bound=1152 acq_draw:draw=L:cma_bound=1152 \
	acq_draw:draw=M acq_draw:draw=N
TOP_TESTS_P128 += sat_scan sat_scan:hold=16384

# Tests that fail today, listed in the README known issues; they run but do not fail the target.
KNOWN_FAIL := top128:accuracy:fo_ghz=2.5 top128:accuracy:fo_ghz=0 top128:accuracy_adapt:fo_ghz=0 \
	top128:accuracy_adapt:fo_ghz=2.5 top128:timing_low_snr:qam top128:tracking top128:tracking:worst \
	top16:ber_16qam top128:acq_draw:draw=D:noise=4 top128:acq_draw:draw=J:cma_bound=1152

TEST_TIMEOUT ?= 2400

# SCHEDULING
# The top-level builds and runs, the bit-exact checks and formal are chains that must not wait, so
# they run at normal priority and the P = 128 ones may use every core. So do the runs that hold a
# memory lock and the P = 128 unit builds, because the other lock runs and unit128 wait on them.
# Lint, the P = 16 unit builds and the mutants fill the cores that are left at a lower priority.
# Each top-level list starts its longest tests first (times from the CI runs, and from single runs
# for the newest P = 128 entries) and runs TOP_JOBS_<P> of them at a time.
TOP_BUILD_JOBS ?= $(JOBS)
TOP_JOBS_128 ?= $(JOBS)
TOP_JOBS_16 ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
BACKGROUND := nice -n 10
TOP_FIRST_128 := adapt_dgd acq_time:case=0:worst_phase timing_low_snr timing_low_snr:qam acq_wrong_cd \
	acq_accuracy sat_invariant accuracy_adapt:fo_ghz=0 accuracy_adapt:fo_ghz=2.5 tracking tracking:worst tracking:worst:reverse accuracy:fo_ghz=0 cd_qpsk:cd=1600 \
	cd_qpsk:cd=-1600 acq_time:case=0 smoke_qpsk:chain smoke_16qam:chain accuracy:fo_ghz=2.5 acq_time:case=2
TOP_FIRST_16 := qpsk_low_snr snr_estimate lane_skew iq_impairments llr_auto adapt_cog

# MEMORY
# The top-level P = 128 Verilator run takes up to 9 GB. The P = 128 Verilator lint, the P = 16
# elaboration, the Verilator step of a P = 128 unit build (kd_cpr's 5.5 GB) and the compile of the
# top-level P = 128 model on eight jobs take at most 6.5 GB each. The lint and the elaboration
# hold BIG, the other two BIG_SECOND, and the top-level P = 128 Verilator run holds both, so these
# runs never take more than 13 GB together, which keeps a CI run on 24 GB. The top-level P = 128
# build asks first because the longest chain waits on it. slang reads the P = 128 build in about
# a second and 0.3 GB, so it takes no lock. A BIG given on the command line (a lock shared with
# other work) stands for both locks, and the compile then takes none.
BIG = flock $(BUILD)/.big
ifneq ($(origin BIG),command line)
BIG_SECOND = flock $(BUILD)/.big_second
BIG_BOTH = $(BIG) $(BIG_SECOND)
TOP_COMPILE_LOCK_128 = $(BIG_SECOND)
else
BIG_SECOND = $(BIG)
BIG_BOTH = $(BIG)
endif
BIG_128 = $(BIG_BOTH)

# Each build dates its binary from its start, so a source saved while the build runs is newer than
# the binary and the next make builds again.
BUILD_START = @mkdir -p $(@D) && touch $(@D)/.build_start
BUILD_DATE = @touch -r $(@D)/.build_start $@

.SECONDEXPANSION:
.DEFAULT_GOAL := all

include dv/bitexact/bitexact.mk

.PHONY: all lint elab test theory tolerance accuracy cma_converge loss loss_tracking snr_model dgd_cases timing_sop unit unit128 top16 top128 seeds coverage formal mutants \
	synth pnr netlist clean

all: lint elab test

# LINT
# Every step is a target of its own, so the steps run side by side. The testbench lint elaborates
# each testbench top in a run of its own, with the waivers and their reasons in dv/tb_lint.vlt.
# When one run elaborates several tops, Verilator can give a module that one top uses with its
# default parameters and another with its own the default parameters below it in both, so the tops
# are not elaborated together. The netlist X testbenches carry the 1 ps
# timescale that Icarus needs, so every top is linted with that default, as the top-level build is.
TB_LINT_SRC = dv/tb_lint.vlt $(BIND_SRC) $(TB_SRC) $(sort $(wildcard dv/unit/*/tb_*.sv)) \
	$(sort $(wildcard dv/bitexact/tb_bx_*.sv dv/formal/*.sv dv/netlist/tb_x_*.sv))
TB_LINT_TOPS = tb_top $(basename $(notdir $(sort $(wildcard dv/unit/*/tb_*.sv) \
	$(wildcard dv/bitexact/tb_bx_*.sv dv/formal/tb_*.sv dv/netlist/tb_x_*.sv))))

TB_LINT_STEPS = $(addprefix lint-,$(TB_LINT_TOPS))
LINT_STEPS = lint-p128 lint-p16 slang-p128 slang-p16 $(TB_LINT_STEPS)

.PHONY: $(LINT_STEPS)

lint: $(LINT_STEPS)

lint-p128:
	$(BIG) $(VERILATOR) --lint-only -Wall -f rtl/kd_p128.f --top-module kd_top

lint-p16:
	$(BACKGROUND) $(VERILATOR) --lint-only -Wall -f rtl/kd_p16.f --top-module kd_top

slang-p128:
	slang -q -f rtl/kd_p128.f --top kd_top

slang-p16:
	slang -q -f rtl/kd_p16.f --top kd_top

# Each top prints its messages in one piece when its run ends.
$(TB_LINT_STEPS): lint-%:
	@mkdir -p $(BUILD)/lint
	@$(BACKGROUND) $(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps -Idv/tb -Idv/model \
	  -Idv/bitexact -Idv/netlist -f rtl/kd_p16.f $(TB_LINT_SRC) --top-module $* \
	  > $(BUILD)/lint/$*.log 2>&1; status=$$?; \
	  echo "testbench lint $*"; cat $(BUILD)/lint/$*.log; exit $$status

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	$(BIG) yosys -q -l $(BUILD)/elab/p16.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# THEORY CHECK OF THE DOUBLE-PRECISION MODEL
theory: $(BUILD)/theory/theory_check
	$(BUILD)/theory/theory_check

$(BUILD)/theory/theory_check: dv/model/theory_check.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/theory_check.c $(MODEL_SRC) -lm

# DGD UNIT TEST CASES FROM THE CHANNEL MODEL AND THE RECEIVER
# The static taps of the top-level monitors test and the adapted taps of the double-precision
# receiver on the channel of adapt_dgd, read by the kd_dgd unit testbench.
dgd_cases: $(BUILD)/dgd_cases/dgd_tap_case
	$(BUILD)/dgd_cases/dgd_tap_case > dv/tests/cases/kd_dgd_monitor_taps.txt
	$(BUILD)/dgd_cases/dgd_tap_case adapted > dv/tests/cases/kd_dgd_adapted_taps.txt

$(BUILD)/dgd_cases/dgd_tap_case: dv/model/dgd_tap_case.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/dgd_tap_case.c $(MODEL_SRC) -lm

# MONITOR TOLERANCES OF THE INTERFACE SPECIFICATION
tolerance: $(BUILD)/tolerance/monitor_tolerance
	$(BUILD)/tolerance/monitor_tolerance

$(BUILD)/tolerance/monitor_tolerance: dv/model/monitor_tolerance.c
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -o $@ $< -lm

# ACCURACY BASELINE OF THE DOUBLE-PRECISION RECEIVER
# The 1.0e-2 points of the same-algorithm receiver, which split the loss against make theory. The
# first run is in manual mode on the static MMSE taps, as the accuracy tests run. The second runs
# as accuracy_adapt does: the sequencer and the reset values of ADAPT,
# with CMA held for ACCURACY_CMA_HOLD clocks. Without the hold the receiver leaves CMA on the
# first training detection, about 90 clocks in, misses the first confirmation and reacquires
# from the centre spike without end, so the hold is the one departure from the design and it
# acts on the acquisition only.
ACCURACY_CMA_HOLD := 2048
ACCURACY_ADAPT := --cma-hold $(ACCURACY_CMA_HOLD)

accuracy: $(BUILD)/accuracy/accuracy_check
	$(BUILD)/accuracy/accuracy_check --static
	$(BUILD)/accuracy/accuracy_check $(ACCURACY_ADAPT)

# Pilot noise estimates and pilot turn counts of the same receiver at P = 16 on AWGN with static
# taps and the frequency loop held, 2^22 symbols per polarization at each point.
SNR_MODEL_POINTS := qpsk:8 qpsk:11 16qam:8 16qam:11 16qam:14 16qam:20

snr_model: $(BUILD)/accuracy/accuracy_check
	@for point in $(SNR_MODEL_POINTS); do \
	  mode=$${point%%:*}; \
	  $(BUILD)/accuracy/accuracy_check --static --foe-hold --p 16 --symbols 4194304 --snr \
	    $$([ $$mode = qpsk ] && echo --qpsk) --esn0 $${point##*:} | grep -E '^RESULT (snr|turns)'; \
	done

$(BUILD)/accuracy/accuracy_check: dv/model/accuracy_check.c $(wildcard dv/model/kd_model*.c dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/accuracy_check.c $(wildcard dv/model/kd_model*.c) -lm

# Blind convergence of the same-algorithm receiver, outside CI: the CMA state time of the first
# pass of the convergence test on the listed draws and on 48 random draws of the target's
# conditions, 16QAM at 16 dB with 30 ps DGD at P = 128. The receiver has no CD scan, so the last
# run repeats the random draws with a Gaussian error of 76 ps/nm RMS on the CD in use.
cma_converge: $(BUILD)/accuracy/cma_check
	$(BUILD)/accuracy/cma_check --cases dv/tests/cases/cma_draws.txt
	$(BUILD)/accuracy/cma_check --random 48 --seed 3
	$(BUILD)/accuracy/cma_check --random 48 --seed 3 --scan-rms 76

$(BUILD)/accuracy/cma_check: dv/model/cma_check.c $(wildcard dv/model/kd_model*.c dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/cma_check.c $(wildcard dv/model/kd_model*.c) -lm

# LOSS SPLIT AT THE STATIC ACCURACY FIGURE
# The same-algorithm receiver and the chained bit-exact data path on seed 1 at the static figure
# of make accuracy, without frequency tracking: P = 128 over 2^20 symbols per polarization, then
# P = 16 over 2^17 as ber_16qam counts. The ideal receiver is in make theory.
LOSS_ESN0 := 14.098

loss: $(BUILD)/accuracy/accuracy_check $(BUILD)/accuracy/bitexact_ber
	$(BUILD)/accuracy/accuracy_check --static --foe-hold --esn0 $(LOSS_ESN0)
	$(BUILD)/accuracy/bitexact_ber --p 128 --esn0 $(LOSS_ESN0) --symbols 1048576
	$(BUILD)/accuracy/accuracy_check --static --foe-hold --p 16 --esn0 $(LOSS_ESN0) --symbols 131072
	$(BUILD)/accuracy/bitexact_ber --p 16 --esn0 $(LOSS_ESN0) --symbols 131072

# LOSS SPLIT OF TRACKING, OUTSIDE CI
# Neither impairment, 500 kHz linewidth alone, 500 krad/s rotation alone and both, at LOSS_ESN0
# over 2^20 symbols per polarization, with a rotation that mixes the two outputs over its whole
# turn. The same-algorithm receiver acquires from reset under them with the SOP at 45, 180
# degrees, whose X is normal to the (1,1,1) rotation axis, on LOSS_TRACKING_SEEDS. The design
# runs the four cases as tracking:worst on seed 1, with KNOWN_FAIL as in top128, and writes its
# logs to a folder of its own so that those of make top128 stay.
LOSS_TRACKING_SEEDS ?= 1 2 3 4 5
LOSS_TRACKING_CASES := none: linewidth:--linewidth=500e3 rotation:--sop-rate=5e5 \
	both:--linewidth=500e3,--sop-rate=5e5
LOSS_TRACKING_TOP := tracking:worst:sop_rate=0:linewidth=0:esn0=$(LOSS_ESN0) \
	tracking:worst:sop_rate=0:esn0=$(LOSS_ESN0) tracking:worst:linewidth=0:esn0=$(LOSS_ESN0) \
	tracking:worst:esn0=$(LOSS_ESN0)

loss_tracking: $(BUILD)/accuracy/accuracy_check $(BUILD)/top128/Vtb
	@set -o pipefail; for point in $(LOSS_TRACKING_CASES); do \
	  for seed in $(LOSS_TRACKING_SEEDS); do \
	    printf '%-10s seed %s: ' $${point%%:*} $$seed; \
	    $(BUILD)/accuracy/accuracy_check --esn0 $(LOSS_ESN0) $(ACCURACY_ADAPT) --sop 45,180 --seed $$seed \
	      $$(echo $${point#*:} | tr ',=' '  ') | grep '^Es/N0' || exit 1; \
	  done; \
	done
	TOP_JOBS=$(TOP_JOBS_128) TOP_LOG_DIR=$(BUILD)/loss_tracking dv/run_top.sh top128 $(BUILD)/top128 \
		$(TEST_TIMEOUT) 1 "$(KNOWN_FAIL)" "$(LOSS_TRACKING_TOP)" $(TOP_ARGS_128)

$(BUILD)/accuracy/bitexact_ber: dv/model/bitexact_ber.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/bitexact_ber.c $(MODEL_SRC) -lm

# TIMING DETECTOR AGAINST THE SOP, AND TIMING LOCK AFTER THE CD SCAN, OUTSIDE CI
# The bit-exact kd_ingest, kd_cdcomp and kd_timing models on the channel model at P = 128, with
# 30 ps of DGD, -1,600 ps/nm and -2.5 GHz, in 16QAM at 16 dB unless a case says otherwise. The
# cases are the SOP of acq_random seed 18, that of acq_accuracy seed 2 case 1, three initial SOPs
# and no DGD. The open loop holds the clock at 16 phases and reports the detector. The scan runs
# start the blind scan from 64 initial phases on seeds 1 to 4, with the loop stopped until TIMING
# as under the sequencer, and count the first lock from the first clock of TIMING. The last runs
# restart the loop at 7.33 dB in QPSK on seeds 1 to 12.
TIMING_SOP_DRAW := -0.514827,0.339973,-0.754092,-0.225202,0.251003,-0.881527,-0.320392,-0.239282
TIMING_SOP_CASES := "--jones $(TIMING_SOP_DRAW) --esn0 16" "--sop 94.2,111.5 --esn0 14.323" \
	"--sop 0,0 --esn0 16" "--sop 45,0 --esn0 16" "--sop 90,0 --esn0 16" "--sop 0,0 --dgd 0 --esn0 16"
TIMING_SOP_FLOWS := "--open --sweep 16 --warm 300 --clocks 800" \
	"--scan --seeds 4 --sweep 64 --warm 40 --clocks 900"
TIMING_SOP_LOW := "--sop 0,0" "--sop 45,0" "--sop 90,0" "--sop 0,0 --dgd 0"

timing_sop: $(BUILD)/timing_sop/timing_sop
	@set -o pipefail; { \
	  for flow in $(TIMING_SOP_FLOWS); do \
	    for case in $(TIMING_SOP_CASES); do echo "$$flow $$case --cd -1600 --fo-ghz -2.5"; done; \
	  done; \
	  for case in $(TIMING_SOP_LOW); do \
	    echo "--open --qpsk --esn0 7.33 --sweep 16 --warm 300 --clocks 2000 $$case --cd -1600 --fo-ghz -2.5"; \
	    echo "--closed --qpsk --esn0 7.33 --seeds 12 --sweep 8 --warm 300 --clocks 1200 $$case --cd -1600 --fo-ghz -2.5"; \
	  done; \
	} | xargs -P $(JOBS) -L 1 $< > $(BUILD)/timing_sop/runs.log && \
	grep RESULT $(BUILD)/timing_sop/runs.log | sort

$(BUILD)/timing_sop/timing_sop: dv/model/timing_sop.c $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	gcc -std=c99 -O2 -Wall -Idv/model -o $@ dv/model/timing_sop.c $(MODEL_SRC) -lm

# SIMULATION BUILDS
# Unit testbenches carry coverage, so the unit runs also give the unit coverage data. The mutant
# runs build them without it.
UNIT_COV_FLAGS ?= $(COV_FLAGS)

$(BUILD)/unit/%/Vtb: $(RTL_DEPS) $(BIND_SRC) $$(wildcard dv/unit/$$*/*)
	$(BUILD_START)
	$(BACKGROUND) $(VERILATOR) $(SIM_FLAGS) $(UNIT_COV_FLAGS) -Mdir $(@D)/obj -o ../Vtb -f rtl/kd_p16.f \
		$(BIND_SRC) $(sort $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.c)) \
		--top-module tb_$* > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)
	$(BUILD_DATE)

# Verilator writes the top-level model without output groups, so dv/top_build.mk compiles each
# generated file on its own, over TOP_BUILD_JOBS processes, at TOP_CXX_OPT_<P>.
TOP_CXX_OPT_16 ?= -O1
TOP_CXX_OPT_128 ?= -Og
TOP_SIM_FLAGS := $(filter-out --binary,$(SIM_FLAGS)) --main --exe --timescale 1ps/1ps --output-groups 0
# The P = 16 model carries coverage, so its test runs also give the top-level coverage data.
TOP_COV_FLAGS_16 = $(COV_FLAGS)
TOP_COV_DIR_16 = COVERAGE_DIR=$(BUILD)/top16/cov

# Kept after the build, because the lint and the elaboration wait on it in a later make.
.PRECIOUS: $(BUILD)/top%/obj/Vtb_top.mk
$(BUILD)/top%/obj/Vtb_top.mk: $(RTL_DEPS) $(BIND_SRC) $(TB_DEPS) $(MODEL_SRC)
	$(BUILD_START)
	$(BIG_$*) $(VERILATOR) $(TOP_SIM_FLAGS) $(TOP_COV_FLAGS_$*) -Mdir $(@D) -o ../Vtb -f rtl/kd_p$*.f \
		$(BIND_SRC) $(TB_SRC) $(TB_C_SRC) $(MODEL_SRC) --top-module tb_top \
		> $(@D)/../build.log 2>&1 || (tail -n 40 $(@D)/../build.log; exit 1)
	$(BUILD_DATE)

$(BUILD)/top%/Vtb: $(BUILD)/top%/obj/Vtb_top.mk dv/top_build.mk
	$(TOP_COMPILE_LOCK_$*) $(MAKE) -C $(@D)/obj -f $(CURDIR)/dv/top_build.mk -j $(TOP_BUILD_JOBS) CFLAGS=-O2 \
		TOP_OPT_LEVEL=$(TOP_CXX_OPT_$*) \
		>> $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

unit: $(foreach t,$(UNIT_TESTS),$(BUILD)/unit/$(word 1,$(subst :, ,$(t)))/Vtb)
	@fail=0; for t in $(UNIT_TESTS); do \
	  u=$${t%%:*}; n=$${t##*:}; \
	  k=0; [[ " $(KNOWN_FAIL) " == *" $$u:$$n "* ]] && k=1; \
	  rm -f $(BUILD)/unit/$$u/$$n.dat; \
	  dv/run_test.sh $$u:$$n $(BUILD)/unit/$$u/$$n.log $$k $(TEST_TIMEOUT) \
	    $(BUILD)/unit/$$u/Vtb +test=$$n +seed=$(SEED) +verilator+coverage+file+$(BUILD)/unit/$$u/$$n.dat \
	    || fail=1; \
	done; exit $$fail

# The P = 128 unit builds carry no coverage, and their names in KNOWN_FAIL start with unit128:.
# Only the Verilator step holds a memory lock. The generated files then compile one to a job,
# because kd_timing's code in three groups took over nine minutes on three jobs in a CI run.
UNIT128_SIM_FLAGS := $(filter-out --binary,$(SIM_FLAGS)) --main --exe --output-groups 0

$(BUILD)/unit128/%/Vtb: $(RTL_DEPS) $(BIND_SRC) $$(wildcard dv/unit/$$*/*)
	$(BUILD_START)
	$(BIG_SECOND) $(VERILATOR) $(UNIT128_SIM_FLAGS) -Mdir $(@D)/obj -o ../Vtb \
		-f rtl/kd_p128.f $(BIND_SRC) $(sort $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.c)) \
		--top-module tb_$* > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)
	$(MAKE) -C $(@D)/obj -f Vtb_$*.mk -j $(BUILD_JOBS) CFLAGS=-O2 OPT_FAST=-Og \
		>> $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)
	$(BUILD_DATE)

UNIT128_BINS = $(foreach t,$(UNIT_TESTS_P128),$(BUILD)/unit128/$(word 1,$(subst :, ,$(t)))/Vtb)

unit128: $(UNIT128_BINS)
	@fail=0; for t in $(UNIT_TESTS_P128); do \
	  u=$${t%%:*}; n=$${t##*:}; \
	  k=0; [[ " $(KNOWN_FAIL) " == *" unit128:$$u:$$n "* ]] && k=1; \
	  dv/run_test.sh unit128:$$u:$$n $(BUILD)/unit128/$$u/$$n.log $$k $(TEST_TIMEOUT) \
	    $(BUILD)/unit128/$$u/Vtb +test=$$n +seed=$(SEED) || fail=1; \
	done; exit $$fail

# The bit-exact chain check runs in every P = 16 test. At P = 128 it runs on the list entries
# that carry it: the smoke tests, one passing acquisition with the sequencer and the scan, and the
# phase slips.
TOP_ARGS_16 := +chain
TOP_ARGS_128 :=

top16 top128: top%: $(BUILD)/top%/Vtb
	@$(if $(TOP_COV_DIR_$*),rm -rf $(BUILD)/top$*/cov && mkdir -p $(BUILD)/top$*/cov)
	@$(TOP_COV_DIR_$*) TOP_JOBS=$(TOP_JOBS_$*) TOP_FIRST="$(TOP_FIRST_$*)" dv/run_top.sh top$* \
		$(BUILD)/top$* $(TEST_TIMEOUT) $(SEED) "$(KNOWN_FAIL)" "$(TOP_TESTS_P$*)" $(TOP_ARGS_$*)

test: top128 top16 theory unit unit128 bitexact

# When the same make builds the top-level P = 128 model, the other runs under a memory lock start
# after its Verilator step, which holds both locks, and the P = 128 unit builds after its compile,
# which comes first on the second lock because the top-level tests wait on it. Until then these
# runs wait in make rather than on a lock, so they hold no job slot that the P = 16 builds and
# the lint could use. A failed P = 128 top-level build therefore leaves them not run, which make
# reports and which fails the command.
LOCK_GOALS := $(or $(MAKECMDGOALS),all)
ifneq ($(filter all test top128,$(LOCK_GOALS)),)
lint-p128 elab: | $(BUILD)/top128/obj/Vtb_top.mk
$(UNIT128_BINS): | $(BUILD)/top128/Vtb
endif

# SEEDS, OUTSIDE CI
# The P = 128 acquisition, accuracy, tracking and corner tests over SEEDS, TOP_JOBS_SEEDS runs at
# a time, longest first. Each run prints a line with its figures, and a summary gives the worst
# figure of every entry. A seed that fails stays in the summary and fails the target.
SEEDS ?= 1 2 3 4 5
TOP_JOBS_SEEDS ?= 4
SEED_TESTS := accuracy_adapt:fo_ghz=0 accuracy_adapt:fo_ghz=2.5 accuracy_adapt:fo_ghz=-2.5 tracking tracking:worst \
	acq_zero_input acq_wrong_cd acq_time:case=0 acq_time:case=1 acq_time:case=2 acq_time:case=3 \
	phase_slip adapt_same_pol foe_offset:fo_ghz=2.5 foe_offset:fo_ghz=-2.5 acq_accuracy \
	frame_wrong_link:qam:conj frame_wrong_link:qam:conj:esn0=14.098 acq_random
SEED_FIGURES := acq_time=acq_dd_lock_clocks,port_lock_clocks,reacqs \
	acq_accuracy=worst_dd_lock_clocks,worst_port_lock_clocks,most_reacqs accuracy_adapt=ber,accuracy_adapt_acq_clocks,reacqs \
	tracking=ber,uncorrected_slips acq_zero_input=zero_input_relock_clocks \
	acq_wrong_cd=wrong_cd_clocks,reacqs foe_offset=error frame_wrong_link=lost_after \
	acq_random=acq_dd_lock_clocks,port_lock_clocks,reacqs,foe_retries,lock_worst

seeds: $(BUILD)/top128/Vtb
	TOP_JOBS=$(TOP_JOBS_SEEDS) dv/run_seeds.sh $(BUILD)/top128 $(TEST_TIMEOUT) "$(SEEDS)" \
		"$(SEED_TESTS)" "$(SEED_FIGURES)"

# COVERAGE
# Set to 1 only while a coverage miss is listed in the README known issues.
COVERAGE_KNOWN_MISS := 0
COV_FLAGS := --coverage-line --coverage-user
# A unit test in KNOWN_FAIL stops at its failure and writes no coverage data, so it is left out.
COV_UNIT_TESTS = $(filter-out $(KNOWN_FAIL),$(UNIT_TESTS))
COV_DATA = $(foreach t,$(COV_UNIT_TESTS),$(BUILD)/unit/$(subst :,/,$(t)).dat) $(BUILD)/top16/cov/*.dat

coverage: unit top16
	@mkdir -p $(BUILD)/cov
	verilator_coverage --write-info $(BUILD)/cov/merged.info $(COV_DATA)
	python3 dv/coverage.py $(BUILD)/cov/merged.info dv/coverage_exclusions.txt $(COVERAGE_KNOWN_MISS) \
		$(COV_DATA)

# FORMAL
formal:
	BUILD=$(BUILD) dv/formal/run.sh

# MUTANTS
mutants:
	BUILD=$(BUILD) UNIT_COV_FLAGS= $(BACKGROUND) dv/mutants/run.sh

# SYNTHESIS AND LAYOUT, OUTSIDE CI
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# NETLIST TESTS, OUTSIDE CI
# The unit at P = 16 from the flow's yosys step, and its routed netlist when a make pnr build in
# PNR_BUILD holds one. Each is started from X in Icarus and then runs the unit's own tests in
# Verilator, whose transcripts must match those of the RTL testbench run with the same seed. Only
# the checkers listed here see nothing but the unit's ports, and the others probe RTL signals.
# SLICE puts the netlist of one slice in place of its RTL inside the unit's testbench, for a unit
# too large to simulate as a netlist. NETLIST names a netlist file to test in place of the yosys
# step's own, for example the routed netlist of a layout run.
UNIT ?= kd_dgd
SLICE ?=
NETLIST ?=
NETLIST_CHECKERS := dv/bind/kd_dgd_checker.sv
NETLIST_MODULE = $(or $(SLICE),$(UNIT))
NETLIST_SYN = $(abspath $(BUILD))/syn
PNR_BUILD ?= $(NETLIST_SYN)
NETLIST_OUT = $(BUILD)/netlist/$(NETLIST_MODULE)
NETLIST_YOSYS = $(NETLIST_SYN)/netlist_$(NETLIST_MODULE)/results/asap7/$(NETLIST_MODULE)_p16/base/1_2_yosys.v
NETLIST_FINAL = $(PNR_BUILD)/pnr_$(NETLIST_MODULE)/results/asap7/$(NETLIST_MODULE)_p16/base/6_final.v
NETLIST_TEST = SIM_FLAGS="$(SIM_FLAGS)" SEED=$(SEED) SLICE=$(SLICE) BIG="$(BIG)" dv/netlist/run.sh $(UNIT)
NETLIST_ARGS = $(TEST_TIMEOUT) "$(patsubst $(UNIT):%,%,$(filter $(UNIT):%,$(UNIT_TESTS)))" \
	"$(if $(SLICE),$(BIND_SRC),$(filter %/$(UNIT)_checker.sv,$(NETLIST_CHECKERS)))" $(BUILD)/unit/$(UNIT)/Vtb
# Every synthesis run holds this lock, so that no two of them share the machine.
FLOW_LOCK = flock $(abspath $(BUILD))/.flow

netlist: $(BUILD)/unit/$(UNIT)/Vtb
ifeq ($(NETLIST),)
	$(FLOW_LOCK) $(MAKE) -C syn netlist MODULE=$(NETLIST_MODULE) BUILD=$(NETLIST_SYN) JOBS=$(BUILD_JOBS)
	$(NETLIST_TEST) $(NETLIST_YOSYS) $(NETLIST_OUT)/synth $(NETLIST_ARGS)
	@if [ -e $(NETLIST_FINAL) ]; then \
	  $(NETLIST_TEST) $(NETLIST_FINAL) $(NETLIST_OUT)/final $(NETLIST_ARGS); \
	else \
	  echo "netlist: $(NETLIST_MODULE) has no routed netlist in $(PNR_BUILD)"; \
	fi
else
	$(NETLIST_TEST) $(NETLIST) $(NETLIST_OUT)/$(basename $(notdir $(NETLIST))) $(NETLIST_ARGS)
endif

clean:
	rm -rf $(BUILD)
