# Forces outside the range of every loop, with the transmitters off and every loop held

$(TB_BUILD)/force/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) force -- $(TB_BIN) +test=force +name=force +profile=$(TB_CASES_DIR)/profile_len07_con4.txt \
		+seed=18 +watchdog=400000 +out=$(@D)/
	@touch $@

.PHONY: test-top-force
test-top-force: $(TB_BUILD)/force/done

TOP_TESTS += test-top-force
