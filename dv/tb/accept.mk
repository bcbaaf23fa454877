# Acceptance: full-duplex steady state after the automatic start-up (use case 1) and ERLE (use case 2)

ACC_ROLES := master slave
ACC_PROFILES := len01_con2 len03_con3 len05_con2 len07_con4 len10_con3 len12_con2 len15_con3 len15_con4
ACC_CASES := $(foreach role,$(ACC_ROLES),$(addprefix $(role)-,$(ACC_PROFILES)))

# Case names are role-profile, with -corner_p20 or -corner_m20 when the line's real coupling corner
# lies 20 % above or below the one EC_TAIL is programmed for
acc_word = $(word $(2),$(subst -, ,$(1)))
acc_role = $(call acc_word,$(1),1)
acc_profile = $(TB_CASES_DIR)/profile_$(call acc_word,$(1),2).txt
acc_corner_div = $(if $(filter corner_p20,$(call acc_word,$(1),3)),1.2,$(if \
	$(filter corner_m20,$(call acc_word,$(1),3)),0.8,1.0))

# Use case 1
# The model needs at least 60,000 recorded lines (40,000 skipped, 20,000 measured). Start-up takes up
# to 400,000 symbols before the record, so the watchdog is set from the record length.
TB_STEADY_SYMBOLS ?= 1000000
TB_STEADY_SHORT_SYMBOLS ?= 100000
ACC_STEADY_TEST_CASES ?= $(ACC_CASES)

define acc_steady_run
@rm -rf $(@D) && mkdir -p $(@D)
$(RUN_TEST) $(notdir $(@D)) -- bash -c '$(TB_BIN) +test=steady +name=$(notdir $(@D)) \
	+role=$(call acc_role,$*) +profile=$(call acc_profile,$*) +symbols=$(1) +watchdog=$$(($(1) + 600000)) \
	+seed=21 +target=$(2) +out=$(@D)/; status=$$?; \
	echo "model check of $(notdir $(@D)), make $(2)"; \
	$(TB_MODEL) check-steady --profile $(call acc_profile,$*) --role $(call acc_role,$*) \
	--rec $(@D)/ || status=1; exit $$status'
@touch $@
endef

$(TB_BUILD)/steady-%/done: $(TB_BIN)
	$(call acc_steady_run,$(TB_STEADY_SYMBOLS),accept)

$(TB_BUILD)/steady_short-%/done: $(TB_BIN)
	$(call acc_steady_run,$(TB_STEADY_SHORT_SYMBOLS),test-top-steady)

# Same records against the model run from the restart defaults, a test of its own named restart_ and
# the run it reads. make test checks one short record per role, on the longest cable with the strongest
# echo, and make accept every record.
ACC_RESTART_TEST_CASES ?= master-len15_con4 slave-len15_con4
acc_empty :=
acc_space := $(acc_empty) $(acc_empty)
acc_case = $(subst $(acc_space),-,$(wordlist 2,3,$(subst -, ,$(1))))

$(TB_BUILD)/restart_%/done: $(TB_BUILD)/%/done
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) restart_$* -- bash -c '$(TB_MODEL) check-steady --compare restart \
		--profile $(call acc_profile,$(call acc_case,$*)) --role $(call acc_role,$(call acc_case,$*)) \
		--rec $(TB_BUILD)/$*/ && echo "TEST restart_$* PASS" || echo "TEST restart_$* FAIL"'
	@touch $@

# Use case 2
# Echo training as in echo_taps, in both roles, with EC_TAIL from the programmed corner. Noise and
# crosstalk are off for the reason given at test-top-echo. The runs are not shortened in make test,
# because the canceller's slow modes need the 2e5 symbols at the last gear. make test takes the shortest
# and a longest cable of each role and three mismatched corners. For the slave we keep len15_con3, because
# test-top-corner already trains the slave on len10_con3 and len15_con4 with the same seed and length.
TB_ERLE_SYMBOLS ?= 200000
ACC_ERLE_TEST_CASES ?= master-len01_con2 master-len15_con4 slave-len01_con2 slave-len15_con3 \
	slave-len10_con3-corner_m20 $(foreach corner,corner_p20 corner_m20,master-len15_con4-$(corner))
ACC_ERLE_CASES := $(ACC_CASES) $(foreach corner,corner_p20 corner_m20,$(addsuffix -$(corner),$(ACC_CASES)))
acc_erle_target = $(if $(filter $(1),$(ACC_ERLE_TEST_CASES)),test-top-erle,accept)

$(TB_BUILD)/erle-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(call acc_profile,$*) --role $(call acc_role,$*) --echo-training \
		--out $(@D)/scenario.txt
	$(RUN_TEST) erle-$* -- bash -c '$(TB_BIN) +test=echo_taps +name=erle-$* \
		+target=$(call acc_erle_target,$*) +profile=$(call acc_profile,$*) +scenario=$(@D)/scenario.txt \
		+tail_corner_div=$(call acc_corner_div,$*) +symbols=$(TB_ERLE_SYMBOLS) +seed=12 +quiet \
		+out=$(@D)/; status=$$?; \
		tail_word=$$(sed -n "s/^ec_tail_word //p" $(@D)/summary.txt 2>/dev/null); \
		echo "model checks of erle-$*, make $(call acc_erle_target,$*)"; \
		$(TB_MODEL) echo-taps --profile $(call acc_profile,$*) --scenario $(@D)/scenario.txt \
		--rec $(@D)/ --ec-tail $${tail_word:-auto} || status=1; \
		$(TB_MODEL) erle --profile $(call acc_profile,$*) --scenario $(@D)/scenario.txt \
		--rec $(@D)/ --quiet || status=1; exit $$status'
	@touch $@

.PHONY: test-top-steady test-top-erle accept accept-cases
test-top-steady: $(addprefix $(TB_BUILD)/steady_short-,$(addsuffix /done,$(ACC_STEADY_TEST_CASES))) \
	$(addprefix $(TB_BUILD)/restart_steady_short-,$(addsuffix /done,$(ACC_RESTART_TEST_CASES)))
test-top-erle: $(addprefix $(TB_BUILD)/erle-,$(addsuffix /done,$(ACC_ERLE_TEST_CASES)))

TOP_TESTS += test-top-steady test-top-erle

# Every run of 1e6 symbols, every ERLE run, every restart check of a short record and the whole
# disturbance sweep, outside make test
ACC_FULL := $(addprefix $(TB_BUILD)/steady-,$(addsuffix /done,$(ACC_CASES))) \
	$(addprefix $(TB_BUILD)/restart_steady-,$(addsuffix /done,$(ACC_CASES))) \
	$(addprefix $(TB_BUILD)/restart_steady_short-,$(addsuffix /done,$(ACC_CASES))) \
	$(addprefix $(TB_BUILD)/ppm-,$(addsuffix /done,$(TB_PPM_CASES))) \
	$(addprefix $(TB_BUILD)/erle-,$(addsuffix /done,$(ACC_ERLE_CASES))) \
	test-top-disturb-long test-top-drift-long test-top-disturb-sweep-full test-top-holdover-long

accept-cases: $(ACC_FULL)

accept:
	@mkdir -p $(BUILD)/logs
	$(MAKE) --no-print-directory -k -j$(JOBS) accept-cases 2>&1 | tee $(BUILD)/logs/accept.log; \
		echo $$? > $(BUILD)/logs/accept.status
	@$(PYTHON) dv/scripts/misses.py $(BUILD)/logs/accept.log
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/logs/accept.log $$(cat $(BUILD)/logs/accept.status)
