# AGC loop against the model: blind and decision-directed gain, reload and exact hold

$(TB_BUILD)/agc_loop-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$*.txt --role slave --out $(@D)/scenario.txt
	$(RUN_TEST) agc_loop-$* -- $(TB_BIN) +test=agc_loop +name=agc_loop-$* \
		+profile=$(TB_CASES_DIR)/profile_$*.txt +scenario=$(@D)/scenario.txt +seed=15 +out=$(@D)/
	@touch $@

.PHONY: test-top-agc
test-top-agc: $(TB_BUILD)/agc_loop-len01_con2/done

TOP_TESTS += test-top-agc
