# Echo canceller leakage at its full-duplex setting, in both roles, at the 4 kHz and a 400 kHz coupling
# corner, and a slave tracking a far end at +200 and -200 ppm. Cases are role-profile, with -p200 or -m200
# for the far-end crystal offset. Start-up takes up to 400,000 symbols before the record.
TB_LEAK_SYMBOLS ?= 100000
TB_LEAK_PPM_SYMBOLS ?= 60000
TB_LEAK_PROFILES := len01_con2 len15_con3
TB_LEAK_PPM_CASES ?= slave-len05_con2-p200 slave-len05_con2-m200
TB_LEAK_CASES := $(foreach role,master slave,$(addprefix $(role)-,$(TB_LEAK_PROFILES))) $(TB_LEAK_PPM_CASES)

leak_field = $(word $(2),$(subst -, ,$(1)))
leak_profile = $(TB_CASES_DIR)/profile_$(call leak_field,$(1),2).txt
leak_ppm = $(or $(subst p,,$(subst m,-,$(call leak_field,$(1),3))),0)
leak_symbols = $(if $(call leak_field,$(1),3),$(TB_LEAK_PPM_SYMBOLS),$(TB_LEAK_SYMBOLS))

$(TB_BUILD)/leak-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) leak-$* -- bash -c '$(TB_BIN) +test=leak +name=leak-$* +role=$(call leak_field,$*,1) \
		+profile=$(call leak_profile,$*) +ppm=$(call leak_ppm,$*) +symbols=$(call leak_symbols,$*) \
		+watchdog=$$(($(call leak_symbols,$*) + 600000)) +seed=22 +out=$(@D)/; status=$$?; \
		leak_word=$$(sed -n "s/^ec_leak_word //p" $(@D)/summary.txt 2>/dev/null); \
		echo "model check of leak-$*, make test-top-leak"; \
		$(TB_MODEL) check-steady --profile $(call leak_profile,$*) \
		--role $(call leak_field,$*,1) --rec $(@D)/ --leak $${leak_word:-missing} || status=1; exit $$status'
	@touch $@

.PHONY: test-top-leak
test-top-leak: $(addprefix $(TB_BUILD)/leak-,$(addsuffix /done,$(TB_LEAK_CASES)))

TOP_TESTS += test-top-leak
