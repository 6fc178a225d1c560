# BIT-EXACT CHECKS OF THE BACK END
BX_BACK_UNITS := kd_demap kd_foe kd_mimo kd_cpr
BX_BACK_BINS := $(foreach u,$(BX_BACK_UNITS),$(BUILD)/bitexact/$(u)/Vtb)
BX_BACK_DEPS := dv/bitexact/kd_bx_back.svh dv/model/kd_bitexact_back.c dv/model/kd_bitexact.h

# Builds stay at four jobs on the shared machine.
BX_SIM_FLAGS = $(subst -j $(JOBS),-j 4,$(SIM_FLAGS)) -Idv/bitexact

.PHONY: bitexact bitexact-back

bitexact: bitexact-back

$(BX_BACK_BINS): $(BUILD)/bitexact/%/Vtb: dv/bitexact/tb_bx_$$(subst kd_,,$$*).sv $(BX_BACK_DEPS) \
		$(RTL_DEPS) $(BIND_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(BX_SIM_FLAGS) -Mdir $(@D)/obj -o ../Vtb -f rtl/kd_p16.f $(BIND_SRC) \
		dv/bitexact/tb_bx_$(subst kd_,,$*).sv dv/model/kd_bitexact_back.c \
		--top-module tb_bx_$(subst kd_,,$*) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

bitexact-back: $(BX_BACK_BINS)
	@fail=0; for u in $(BX_BACK_UNITS); do \
	  dv/run_test.sh bitexact:$$u $(BUILD)/bitexact/$$u/run.log 0 $(TEST_TIMEOUT) \
	    $(BUILD)/bitexact/$$u/Vtb +seed=$(SEED) || fail=1; \
	done; exit $$fail

# The same checks at P = 128, outside the default target. kd_mimo is left out because its
# P = 128 build is too large for the shared machine.
BX_BACK_UNITS_P128 := kd_demap kd_foe kd_cpr
BX_BACK_BINS_P128 := $(foreach u,$(BX_BACK_UNITS_P128),$(BUILD)/bitexact/p128/$(u)/Vtb)

.PHONY: bitexact-back-p128

$(BX_BACK_BINS_P128): $(BUILD)/bitexact/p128/%/Vtb: dv/bitexact/tb_bx_$$(subst kd_,,$$*).sv \
		$(BX_BACK_DEPS) $(RTL_DEPS) $(BIND_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(BX_SIM_FLAGS) -Mdir $(@D)/obj -o ../Vtb -f rtl/kd_p128.f $(BIND_SRC) \
		dv/bitexact/tb_bx_$(subst kd_,,$*).sv dv/model/kd_bitexact_back.c \
		--top-module tb_bx_$(subst kd_,,$*) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

bitexact-back-p128: $(BX_BACK_BINS_P128)
	@fail=0; for u in $(BX_BACK_UNITS_P128); do \
	  dv/run_test.sh bitexact-p128:$$u $(BUILD)/bitexact/p128/$$u/run.log 0 $(TEST_TIMEOUT) \
	    $(BUILD)/bitexact/p128/$$u/Vtb +seed=$(SEED) || fail=1; \
	done; exit $$fail

# BIT-EXACT CHECKS OF THE FRONT END
# Each testbench compares one unit at P = 16 with the C model in dv/model/kd_bitexact_front.c.
BX_FRONT_UNITS := kd_ingest kd_cdcomp kd_timing
BX_FRONT_BINS := $(foreach u,$(BX_FRONT_UNITS),$(BUILD)/bitexact/$(u)/Vtb)
BX_FRONT_DEPS := dv/model/kd_bitexact_front.c dv/model/kd_bitexact.h

.PHONY: bitexact-front

bitexact: bitexact-front

$(BX_FRONT_BINS): $(BUILD)/bitexact/%/Vtb: dv/bitexact/tb_bx_$$(subst kd_,,$$*).sv \
		$(BX_FRONT_DEPS) $(RTL_DEPS) $(BIND_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(BX_SIM_FLAGS) -Mdir $(@D)/obj -o ../Vtb -f rtl/kd_p16.f $(BIND_SRC) \
		dv/bitexact/tb_bx_$(subst kd_,,$*).sv dv/model/kd_bitexact_front.c \
		--top-module tb_bx_$(subst kd_,,$*) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

bitexact-front: $(BX_FRONT_BINS)
	@fail=0; for u in $(BX_FRONT_UNITS); do \
	  k=0; [[ " $(KNOWN_FAIL) " == *" bitexact:$$u "* ]] && k=1; \
	  dv/run_test.sh bitexact:$$u $(BUILD)/bitexact/$$u/run.log $$k $(TEST_TIMEOUT) \
	    $(BUILD)/bitexact/$$u/Vtb +seed=$(SEED) || fail=1; \
	done; exit $$fail
# END OF FRONT END

# BIT-EXACT CHECK OF THE MIRROR SOURCE
# The kd_adapt unit test reads the same C model for the source row of every reinit.
BX_MIRROR_BIN := $(BUILD)/bitexact/kd_adapt_mirror_source/Vtb
BX_MIRROR_DEPS := dv/model/kd_bitexact_mirror.c dv/model/kd_bitexact_mirror.h \
	dv/model/kd_adapt_mirror_table.h

.PHONY: bitexact-mirror

bitexact: bitexact-mirror

$(BX_MIRROR_BIN): dv/bitexact/tb_bx_mirror_source.sv $(BX_MIRROR_DEPS) $(RTL_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(BX_SIM_FLAGS) -Mdir $(@D)/obj -o ../Vtb -f rtl/kd_p16.f \
		dv/bitexact/tb_bx_mirror_source.sv dv/model/kd_bitexact_mirror.c \
		--top-module tb_bx_mirror_source > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

bitexact-mirror: $(BX_MIRROR_BIN)
	@dv/run_test.sh bitexact:kd_adapt_mirror_source $(BUILD)/bitexact/kd_adapt_mirror_source/run.log 0 \
	  $(TEST_TIMEOUT) $(BX_MIRROR_BIN) +seed=$(SEED)
