# Automatic start-up through the training windows, link loss and retrain, on a mid-length cable

TB_STARTUP_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_STARTUP_SYMBOLS ?= 100000
TB_STARTUP_LONG_SYMBOLS ?= 1000000
TB_COLD_CASES := slave-m200 slave-0 slave-p200 master-0
TB_DISTURB_CASES ?= burst open echo_step none burst-master open-master echo_step-master none-master \
	burst-p200 burst-m200
tb_cold_role = $(firstword $(subst -, ,$(1)))
tb_cold_ppm = $(subst p,,$(subst m,-,$(lastword $(subst -, ,$(1)))))

# Slave cases at a far-end offset end in -p200 or -m200 and check FREQ after the relink against the
# far end within the tracking gear's accuracy
TB_FREQ_TOLERANCE ?= 0.2
tb_offset_word = $(filter p200 m200,$(subst -, ,$(1)))
tb_offset_args = $(if $(call tb_offset_word,$(1)),+ppm=$(call tb_cold_ppm,$(call tb_offset_word,$(1))) \
	+freq_tolerance=$(TB_FREQ_TOLERANCE))

# Random initial state on every run, one seed per case
$(TB_BUILD)/cold-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) cold_start-$* -- $(TB_BIN) +test=cold_start_$(call tb_cold_role,$*) +name=cold_start-$* \
		+profile=$(TB_STARTUP_PROFILE) +ppm=$(call tb_cold_ppm,$*) +symbols=$(TB_STARTUP_SYMBOLS) \
		+seed=12 +verilator+rand+reset+2 +verilator+seed+$(words $(subst -, ,$*))3 +out=$(@D)/
	@touch $@

# Slave cases keep their plain names, master cases end in -master
$(TB_BUILD)/loss-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) loss_$* -- $(TB_BIN) +test=loss_$(firstword $(subst -, ,$*)) +name=loss_$* \
		+role=$(if $(findstring -master,$*),master,slave) +profile=$(TB_STARTUP_PROFILE) $(call tb_offset_args,$*) \
		+symbols=$(TB_STARTUP_SYMBOLS) +seed=13 +verilator+rand+reset+2 +verilator+seed+17 +out=$(@D)/
	@touch $@

# Long steady state without a disturbance in both roles, outside the CI set
$(TB_BUILD)/loss_long-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) loss_none-long-$* -- $(TB_BIN) +test=loss_none +name=loss_none-long-$* +role=$* \
		+profile=$(TB_STARTUP_PROFILE) +symbols=$(TB_STARTUP_LONG_SYMBOLS) +seed=13 +out=$(@D)/
	@touch $@

# Master with the partner's holdover drift of one code over window 2, in both directions. The
# mid-length cable has the most filtered detector noise of the profiles, and len15_con4 nearly as much
# with the largest raw detector error.
TB_HOLDOVER_NOISY := len15_con4
TB_HOLDOVER_CASES ?= p1 m1 $(TB_HOLDOVER_NOISY)-p1 $(TB_HOLDOVER_NOISY)-m1
tb_holdover_profile = $(if $(findstring -,$(1)),$(TB_CASES_DIR)/profile_$(firstword $(subst -, ,$(1))).txt,$(TB_STARTUP_PROFILE))

define tb_holdover_run
@rm -rf $(@D) && mkdir -p $(@D)
$(RUN_TEST) $(notdir $(@D)) -- $(TB_BIN) +test=holdover_master +name=$(notdir $(@D)) \
	+profile=$(call tb_holdover_profile,$*) +holdover_codes=$(call tb_cold_ppm,x-$*) \
	+symbols=$(1) +seed=14 +out=$(@D)/
@touch $@
endef

$(TB_BUILD)/holdover-%/done: $(TB_BIN)
	$(call tb_holdover_run,$(TB_STARTUP_SYMBOLS))

# The same 1e6 symbols long on both noisy profiles, outside the CI set
TB_HOLDOVER_LONG_CASES := p1 m1 $(TB_HOLDOVER_NOISY)-p1 $(TB_HOLDOVER_NOISY)-m1

$(TB_BUILD)/holdover_long-%/done: $(TB_BIN)
	$(call tb_holdover_run,$(TB_STARTUP_LONG_SYMBOLS))

# Slave at +/-200 ppm that loses the link and restarts as master
TB_ROLE_CASES := p200 m200

$(TB_BUILD)/role-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) role_change-$* -- $(TB_BIN) +test=role_change +name=role_change-$* \
		+profile=$(TB_STARTUP_PROFILE) +ppm=$(call tb_cold_ppm,x-$*) +symbols=20000 +seed=15 \
		+watchdog=800000 +out=$(@D)/
	@touch $@

.PHONY: test-top-cold test-top-disturb test-top-disturb-long test-top-holdover test-top-holdover-long \
	test-top-role
test-top-cold: $(addprefix $(TB_BUILD)/cold-,$(addsuffix /done,$(TB_COLD_CASES)))
test-top-disturb: $(addprefix $(TB_BUILD)/loss-,$(addsuffix /done,$(TB_DISTURB_CASES)))
test-top-disturb-long: $(TB_BUILD)/loss_long-slave/done $(TB_BUILD)/loss_long-master/done
test-top-holdover: $(addprefix $(TB_BUILD)/holdover-,$(addsuffix /done,$(TB_HOLDOVER_CASES)))
test-top-holdover-long: $(addprefix $(TB_BUILD)/holdover_long-,$(addsuffix /done,$(TB_HOLDOVER_LONG_CASES)))
test-top-role: $(addprefix $(TB_BUILD)/role-,$(addsuffix /done,$(TB_ROLE_CASES)))

TOP_TESTS += test-top-cold test-top-disturb test-top-holdover test-top-role

# Master with the far end silent through the schedule, with the far end on during window 1, and the
# two ways into window 4 with window-1 echo training done: a retrain in a quiet end of window 2, and
# the far end silent in window 2
$(TB_BUILD)/far-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) far_$* -- $(TB_BIN) +test=far_$* +name=far_$* +profile=$(TB_STARTUP_PROFILE) \
		+symbols=100000 +seed=19 +out=$(@D)/
	@touch $@

.PHONY: test-top-far
TB_FAR_CASES := silent in_echo retrain_gap silent_window2
test-top-far: $(addprefix $(TB_BUILD)/far-,$(addsuffix /done,$(TB_FAR_CASES)))

TOP_TESTS += test-top-far
