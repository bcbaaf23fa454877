# Training starts after manual mode or a soft reset, and a master started with both ends transmitting.
# far_start cases are how-delay-gap: symbols of both ends on after the start, then symbols of silence.
# Delay and gap add up to more than the 1,024-symbol hold-off of echo training. A window 1 that starts
# inside the hold-off (200-300 and 500-300 were run) never shows the far end that is not there.
TB_START_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_START_COLD_CASES := soft_reset role
TB_FAR_START_CASES ?= idle-200-1000 idle-1500-3000 soft-800-600 soft-3000-300
tb_start_field = $(word $(2),$(subst -, ,$(1)))

$(TB_BUILD)/start_cold-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) start_cold-$* -- $(TB_BIN) +test=start_cold_$* +name=start_cold-$* +profile=$(TB_START_PROFILE) \
		+seed=23 +watchdog=100000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/far_start-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) far_start-$* -- $(TB_BIN) +test=far_start_$(call tb_start_field,$*,1) +name=far_start-$* \
		+profile=$(TB_START_PROFILE) +delay=$(call tb_start_field,$*,2) +gap=$(call tb_start_field,$*,3) \
		+seed=24 +watchdog=100000 +out=$(@D)/
	@touch $@

.PHONY: test-top-start-cold test-top-far-start
test-top-start-cold: $(addprefix $(TB_BUILD)/start_cold-,$(addsuffix /done,$(TB_START_COLD_CASES)))
test-top-far-start: $(addprefix $(TB_BUILD)/far_start-,$(addsuffix /done,$(TB_FAR_START_CASES)))

TOP_TESTS += test-top-start-cold test-top-far-start
