# Manual mode on the fixed chain: the timing loop's saturation count in full-duplex tracking, and the
# FFE main tap moved while the block is disabled

# Cases are role-SHIFT2 of the timing gear
TB_FD_SAT_CASES := master-2 slave-6
TB_FD_SAT_SYMBOLS ?= 4000
TB_MAIN_POS_SYMBOLS ?= 2000
fd_sat_field = $(word $(2),$(subst -, ,$(1)))

$(TB_BUILD)/fd_sat-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len05_con2.txt --role $(call fd_sat_field,$*,1) \
		--phase mm --out $(@D)/scenario.txt
	$(RUN_TEST) fd_sat-$* -- $(TB_BIN) +test=fd_sat +name=fd_sat-$* \
		+profile=$(TB_CASES_DIR)/profile_len05_con2.txt +scenario=$(@D)/scenario.txt \
		+integral_shift=$(call fd_sat_field,$*,2) +symbols=$(TB_FD_SAT_SYMBOLS) +seed=5 +watchdog=20000 \
		+out=$(@D)/
	@touch $@

$(TB_BUILD)/main_pos/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_len05_con2.txt --role master --phase mm \
		--out $(@D)/scenario.txt
	$(RUN_TEST) main_pos -- $(TB_BIN) +test=main_pos +name=main_pos \
		+profile=$(TB_CASES_DIR)/profile_len05_con2.txt +scenario=$(@D)/scenario.txt \
		+symbols=$(TB_MAIN_POS_SYMBOLS) +seed=5 +watchdog=30000 +out=$(@D)/
	@touch $@

.PHONY: test-top-fd-sat test-top-main-pos
test-top-fd-sat: $(addprefix $(TB_BUILD)/fd_sat-,$(addsuffix /done,$(TB_FD_SAT_CASES)))
test-top-main-pos: $(TB_BUILD)/main_pos/done

TOP_TESTS += test-top-fd-sat test-top-main-pos
