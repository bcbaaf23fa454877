# Echo canceller leakage at its full-duplex setting, in both roles, at the 4 kHz and a 400 kHz coupling
# corner. Cases are role-profile. Start-up takes up to 400,000 symbols before the record.
TB_LEAK_SYMBOLS ?= 100000
TB_LEAK_PROFILES := len01_con2 len15_con3
TB_LEAK_CASES := $(foreach role,master slave,$(addprefix $(role)-,$(TB_LEAK_PROFILES)))

$(TB_BUILD)/leak-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) leak-$* -- bash -c '$(TB_BIN) +test=leak +name=leak-$* +role=$(call tb_role,$*) \
		+profile=$(TB_CASES_DIR)/profile_$(call tb_profile,$*).txt +symbols=$(TB_LEAK_SYMBOLS) \
		+watchdog=$$(($(TB_LEAK_SYMBOLS) + 600000)) +seed=22 +out=$(@D)/; status=$$?; \
		leak_word=$$(sed -n "s/^ec_leak_word //p" $(@D)/summary.txt 2>/dev/null); \
		echo "model check of leak-$*, make test-top-leak"; \
		$(TB_MODEL) check-steady --profile $(TB_CASES_DIR)/profile_$(call tb_profile,$*).txt \
		--role $(call tb_role,$*) --rec $(@D)/ --leak $${leak_word:-missing} || status=1; exit $$status'
	@touch $@

.PHONY: test-top-leak
test-top-leak: $(addprefix $(TB_BUILD)/leak-,$(addsuffix /done,$(TB_LEAK_CASES)))

TOP_TESTS += test-top-leak
