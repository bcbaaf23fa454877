# Echo training on a line with our echo alone and a stop of our transmitter, master window 1 and slave
# HOLDOVER. Cases are named by the stop in symbols. Stops of 150 to 159 end before tx_settled rises, 0 and
# 300 or more are the controls.
TB_QUIET_WINDOW1_STOPS ?= 0 150 154 158 300 400
TB_QUIET_HOLDOVER_STOPS ?= 154 350
TB_QUIET_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt

# Zero runs too short to drop tx_active in master window 1, named by MSE_CFG.SHIFT, the number of runs and
# their length (s7-8x31 is eight runs of 31 zeros at shift 7, each followed by one nonzero symbol). The runs
# start 2,500 symbols into the window. At shift 4 they start after 400, because random symbols alone take
# the average below FAR_END_THRESH / 2 within a few thousand symbols there.
TB_QUIET_RUNS ?= s5-1x28 s7-8x31 s7-12x16 s4-1x24
TB_QUIET_STOP_AT_s4-1x24 := 400

# Window-1 entry on alternating symbols, named by MSE_CFG.SHIFT. Shift 1 is the control.
TB_QUIET_ENTRY_SHIFTS ?= 0 1

# Window 1 on random symbols alone, named by MSE_CFG.SHIFT, checked for 4,000 symbols after the hold-off.
# The average dips below FAR_END_THRESH / 2 in that span.
TB_QUIET_SWING_SHIFTS ?= 4 5

# The run and entry cases are checked for 1,500 symbols after the stimulus
TB_QUIET_AFTER := 1500

quiet_fields = $(subst x, ,$(subst -, ,$(patsubst s%,%,$(1))))

$(TB_BUILD)/quiet_window1-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) quiet_window1-$* -- $(TB_BIN) +test=quiet_window1 +name=quiet_window1-$* +stop=$* \
		+seed=22 +watchdog=20000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/quiet_holdover-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) quiet_holdover-$* -- $(TB_BIN) +test=quiet_holdover +name=quiet_holdover-$* +stop=$* \
		+profile=$(TB_QUIET_PROFILE) +seed=26 +watchdog=40000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/quiet_runs-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) quiet_runs-$* -- $(TB_BIN) +test=quiet_runs +name=quiet_runs-$* \
		+mse_shift=$(word 1,$(call quiet_fields,$*)) +runs=$(word 2,$(call quiet_fields,$*)) \
		+stop=$(word 3,$(call quiet_fields,$*)) $(if $(TB_QUIET_STOP_AT_$*),+stop_at=$(TB_QUIET_STOP_AT_$*)) \
		+after=$(TB_QUIET_AFTER) +seed=22 +watchdog=20000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/quiet_swing-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) quiet_swing-$* -- $(TB_BIN) +test=quiet_swing +name=quiet_swing-$* +mse_shift=$* \
		+after=4000 +seed=22 +watchdog=20000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/quiet_entry-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) quiet_entry-$* -- $(TB_BIN) +test=quiet_entry +name=quiet_entry-$* +mse_shift=$* \
		+after=$(TB_QUIET_AFTER) +seed=22 +watchdog=10000 +out=$(@D)/
	@touch $@

.PHONY: test-top-quiet
test-top-quiet: $(addprefix $(TB_BUILD)/quiet_window1-,$(addsuffix /done,$(TB_QUIET_WINDOW1_STOPS))) \
	$(addprefix $(TB_BUILD)/quiet_holdover-,$(addsuffix /done,$(TB_QUIET_HOLDOVER_STOPS))) \
	$(addprefix $(TB_BUILD)/quiet_runs-,$(addsuffix /done,$(TB_QUIET_RUNS))) \
	$(addprefix $(TB_BUILD)/quiet_entry-,$(addsuffix /done,$(TB_QUIET_ENTRY_SHIFTS))) \
	$(addprefix $(TB_BUILD)/quiet_swing-,$(addsuffix /done,$(TB_QUIET_SWING_SHIFTS)))

TOP_TESTS += test-top-quiet
