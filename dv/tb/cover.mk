# Directed runs for cover points: sequencer control, failures, manual gears, overrides from every
# training state and a full output buffer, opposite slips, slave schedules on short windows, and a
# software retrain that meets a link loss
TB_COVER_CASES := sequencer slips windows retrain_loss

$(TB_BUILD)/cover_%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) cover_$* -- $(TB_BIN) +test=cover_$* +name=cover_$* \
		+profile=$(TB_CASES_DIR)/profile_len07_con4.txt +seed=21 +watchdog=400000 +out=$(@D)/
	@touch $@

.PHONY: test-top-cover
test-top-cover: $(addprefix $(TB_BUILD)/cover_,$(addsuffix /done,$(TB_COVER_CASES)))

TOP_TESTS += test-top-cover
