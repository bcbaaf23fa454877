# Echo training on a line with our echo alone and a stop of our transmitter, master window 1 and slave
# HOLDOVER. Cases are named by the stop in symbols. Stops of 150 to 159 end before tx_settled rises, 0 and
# 300 or more are the controls.
TB_QUIET_WINDOW1_STOPS ?= 0 150 154 158 300 400
TB_QUIET_HOLDOVER_STOPS ?= 154 350
TB_QUIET_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt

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

.PHONY: test-top-quiet
test-top-quiet: $(addprefix $(TB_BUILD)/quiet_window1-,$(addsuffix /done,$(TB_QUIET_WINDOW1_STOPS))) \
	$(addprefix $(TB_BUILD)/quiet_holdover-,$(addsuffix /done,$(TB_QUIET_HOLDOVER_STOPS)))

TOP_TESTS += test-top-quiet
