# Top-level testbench: build, fixed-coefficient chain and smoke tests

TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/obj/Vdfy_tb
TB_SRC := dv/tb/dfy_tb_pkg.sv dv/tb/dfy_apb_bfm.sv dv/tb/dfy_line_model.sv dv/tb/dfy_pcs_monitor.sv \
	dv/tb/dfy_phy_ctrl.sv dv/tb/dfy_recorder.sv dv/tb/dfy_tb.sv
TB_INC := $(wildcard dv/tb/*.svh dv/tb/dfy_test_*.sv)
TB_DEFINES := $(if $(wildcard dv/tb/dfy_test_regs.sv),+define+DFY_HAVE_TEST_REGS)
TB_MODEL := $(PYTHON) dv/model/dfy_model.py
TB_CASES_DIR := dv/tests/cases

# Fixed-coefficient chain: two profiles per role, 1e5 symbols each
TB_FIXED_SYMBOLS ?= 100000
TB_FIXED_CASES := master-len01_con2 master-len15_con4 slave-len05_con2 slave-len15_con3
TB_SMOKE_SYMBOLS ?= 5000

$(TB_BIN): $(TB_SRC) $(TB_INC) dv/tb/dfy_tb.vlt $(RTL_F) $(CHK_F) $(RTL_SRC) $(CHK_SRC)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module dfy_tb --timescale 1ps/1fs -Idv/tb $(TB_DEFINES) \
		$(LINT_WAIVERS) dv/tb/dfy_tb.vlt $(RTL_SRC) $(CHK_SRC) $(TB_SRC) \
		--Mdir $(TB_BUILD)/obj -o Vdfy_tb > $(TB_BUILD)/build.log 2>&1 \
		|| { tail -40 $(TB_BUILD)/build.log; exit 1; }

.PHONY: tb-build test-top-fixed test-top-smoke test-top-reset test-top-regs test-top-ppm test-top-echo
tb-build: $(TB_BIN)

# One folder per case, role and profile taken from the case name
tb_role = $(firstword $(subst -, ,$(1)))
tb_profile = $(patsubst $(call tb_role,$(1))-%,%,$(1))

$(TB_BUILD)/fixed-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$(call tb_profile,$*).txt \
		--role $(call tb_role,$*) --out $(@D)/scenario.txt
	$(RUN_TEST) fixed-$* -- bash -c '$(TB_BIN) +test=fixed +name=fixed-$* \
		+profile=$(TB_CASES_DIR)/profile_$(call tb_profile,$*).txt +scenario=$(@D)/scenario.txt \
		+symbols=$(TB_FIXED_SYMBOLS) +seed=1 +out=$(@D)/ && \
		$(TB_MODEL) check-fixed --profile $(TB_CASES_DIR)/profile_$(call tb_profile,$*).txt \
		--scenario $(@D)/scenario.txt --rec $(@D)/'
	@touch $@

test-top-fixed: $(addprefix $(TB_BUILD)/fixed-,$(addsuffix /done,$(TB_FIXED_CASES)))

# Random initial state: two seeds must give the same outputs after reset
test-top-smoke: $(TB_BIN)
	@rm -rf $(TB_BUILD)/rand_reset-1 $(TB_BUILD)/rand_reset-2 $(TB_BUILD)/smoke
	@mkdir -p $(TB_BUILD)/rand_reset-1 $(TB_BUILD)/rand_reset-2 $(TB_BUILD)/smoke
	$(RUN_TEST) rand_reset-1 -- $(TB_BIN) +test=rand_reset +name=rand_reset-1 \
		+verilator+rand+reset+2 +verilator+seed+11 +out=$(TB_BUILD)/rand_reset-1/
	$(RUN_TEST) rand_reset-2 -- $(TB_BIN) +test=rand_reset +name=rand_reset-2 \
		+verilator+rand+reset+2 +verilator+seed+29 +out=$(TB_BUILD)/rand_reset-2/
	$(RUN_TEST) rand_reset-compare -- bash -c 'cmp $(TB_BUILD)/rand_reset-1/outputs.txt \
		$(TB_BUILD)/rand_reset-2/outputs.txt && echo "TEST rand_reset-compare PASS" || \
		echo "TEST rand_reset-compare FAIL: outputs after reset depend on the initial state"'
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len05_con2.txt --role master \
		--out $(TB_BUILD)/smoke/scenario.txt
	$(RUN_TEST) fixed-smoke -- $(TB_BIN) +test=fixed +name=fixed-smoke \
		+profile=$(TB_CASES_DIR)/profile_len05_con2.txt +scenario=$(TB_BUILD)/smoke/scenario.txt \
		+symbols=$(TB_SMOKE_SYMBOLS) +seed=3 +verilator+rand+reset+2 +verilator+seed+5 \
		+out=$(TB_BUILD)/smoke/

# Soft reset, rst_n and PI force in mid-traffic on the fixed chain
TB_RESET_SYMBOLS ?= 3000

test-top-reset: $(TB_BIN)
	@rm -rf $(TB_BUILD)/reset && mkdir -p $(TB_BUILD)/reset
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len07_con4.txt --role slave \
		--out $(TB_BUILD)/reset/scenario.txt
	$(RUN_TEST) soft_reset -- $(TB_BIN) +test=soft_reset +profile=$(TB_CASES_DIR)/profile_len07_con4.txt \
		+scenario=$(TB_BUILD)/reset/scenario.txt +symbols=$(TB_RESET_SYMBOLS) +seed=7 +out=$(TB_BUILD)/reset/
	$(RUN_TEST) pi_force -- $(TB_BIN) +test=pi_force +profile=$(TB_CASES_DIR)/profile_len07_con4.txt \
		+scenario=$(TB_BUILD)/reset/scenario.txt +symbols=$(TB_RESET_SYMBOLS) +seed=8 +out=$(TB_BUILD)/reset/

# Slave at +/-200 ppm with the timing loop tracking: 1e6 symbols each in make accept, a shortened run of
# about 20 wraps in make test
TB_PPM_SYMBOLS ?= 1000000
TB_PPM_SHORT_SYMBOLS ?= 100000
TB_PPM_CASES := p200 m200
tb_ppm = $(subst p,,$(subst m,-,$(1)))

define tb_ppm_run
@rm -rf $(@D) && mkdir -p $(@D)
$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len05_con2.txt --role slave \
	--ppm $(call tb_ppm,$*) --phase mm --out $(@D)/scenario.txt
$(RUN_TEST) $(notdir $(@D)) -- bash -c 'echo "$(notdir $(@D)), $(1) symbols, make $(2)"; \
	$(TB_BIN) +test=ppm +name=$(notdir $(@D)) +profile=$(TB_CASES_DIR)/profile_len05_con2.txt \
	+scenario=$(@D)/scenario.txt +gear=1 +symbols=$(1) +seed=4 +out=$(@D)/'
@touch $@
endef

$(TB_BUILD)/ppm-%/done: $(TB_BIN)
	$(call tb_ppm_run,$(TB_PPM_SYMBOLS),accept)

$(TB_BUILD)/ppm_short-%/done: $(TB_BIN)
	$(call tb_ppm_run,$(TB_PPM_SHORT_SYMBOLS),test-top-ppm)

test-top-ppm: $(addprefix $(TB_BUILD)/ppm_short-,$(addsuffix /done,$(TB_PPM_CASES)))

# Echo training with the far end silent: ERLE at the widest coupling corner and on a short cable
# Noise and crosstalk are off, because the fast wander loop follows their low-frequency part and the
# ERLE would count it as echo. The canceller's slow modes need about 2e5 symbols at the last gear.
TB_ECHO_SYMBOLS ?= 200000
TB_ECHO_PROFILES := len15_con3 len05_con2

$(TB_BUILD)/echo-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) echo-$* -- $(TB_BIN) +test=echo_train +name=echo-$* +profile=$(TB_CASES_DIR)/profile_$*.txt \
		+symbols=$(TB_ECHO_SYMBOLS) +seed=5 +quiet +out=$(@D)/
	@touch $@

test-top-echo: $(addprefix $(TB_BUILD)/echo-,$(addsuffix /done,$(TB_ECHO_PROFILES)))

# Register map from the register specification, and snapshots while the loops adapt
TB_SNAPSHOT_SYMBOLS ?= 3000

test-top-regs: $(TB_BIN)
	@rm -rf $(TB_BUILD)/regs $(TB_BUILD)/snapshot && mkdir -p $(TB_BUILD)/regs $(TB_BUILD)/snapshot
	$(RUN_TEST) regs -- $(TB_BIN) +test=regs +seed=1 +out=$(TB_BUILD)/regs/
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len07_con4.txt --role slave \
		--out $(TB_BUILD)/snapshot/scenario.txt
	$(RUN_TEST) snapshot -- $(TB_BIN) +test=snapshot +profile=$(TB_CASES_DIR)/profile_len07_con4.txt \
		+scenario=$(TB_BUILD)/snapshot/scenario.txt +symbols=$(TB_SNAPSHOT_SYMBOLS) +seed=9 \
		+out=$(TB_BUILD)/snapshot/

TOP_TESTS += test-top-smoke test-top-fixed test-top-reset test-top-regs test-top-ppm test-top-echo
