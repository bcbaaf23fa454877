# Automatic start-up through the training windows, link loss and retrain, on a mid-length cable

TB_STARTUP_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_STARTUP_SYMBOLS ?= 100000
TB_STARTUP_LONG_SYMBOLS ?= 1000000
TB_COLD_CASES := slave-m200 slave-0 slave-p200 master-0
TB_DISTURB_CASES := burst open echo_step none
tb_cold_role = $(firstword $(subst -, ,$(1)))
tb_cold_ppm = $(subst p,,$(subst m,-,$(lastword $(subst -, ,$(1)))))

# Random initial state on every run, one seed per case
$(TB_BUILD)/cold-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) cold_start-$* -- $(TB_BIN) +test=cold_start_$(call tb_cold_role,$*) +name=cold_start-$* \
		+profile=$(TB_STARTUP_PROFILE) +ppm=$(call tb_cold_ppm,$*) +symbols=$(TB_STARTUP_SYMBOLS) \
		+seed=12 +verilator+rand+reset+2 +verilator+seed+$(words $(subst -, ,$*))3 +out=$(@D)/
	@touch $@

$(TB_BUILD)/loss-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) loss_$* -- $(TB_BIN) +test=loss_$* +name=loss_$* +profile=$(TB_STARTUP_PROFILE) \
		+symbols=$(TB_STARTUP_SYMBOLS) +seed=13 +verilator+rand+reset+2 +verilator+seed+17 +out=$(@D)/
	@touch $@

# Long steady state without a disturbance, outside the CI set
$(TB_BUILD)/loss-long/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) loss_none-long -- $(TB_BIN) +test=loss_none +name=loss_none-long \
		+profile=$(TB_STARTUP_PROFILE) +symbols=$(TB_STARTUP_LONG_SYMBOLS) +seed=13 +out=$(@D)/
	@touch $@

.PHONY: test-top-cold test-top-disturb test-top-disturb-long
test-top-cold: $(addprefix $(TB_BUILD)/cold-,$(addsuffix /done,$(TB_COLD_CASES)))
test-top-disturb: $(addprefix $(TB_BUILD)/loss-,$(addsuffix /done,$(TB_DISTURB_CASES)))
test-top-disturb-long: $(TB_BUILD)/loss-long/done

TOP_TESTS += test-top-cold test-top-disturb
