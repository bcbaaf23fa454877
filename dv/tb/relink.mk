# Slave retrains after failed trainings and the relink of the restarted schedule, on a mid-length cable.
# Cases acq-sN time out the acquisition in window 1 with seed N, qualify times out the qualification.
# The third seed runs in make accept only.
TB_RELINK_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_RELINK_CASES := acq-s1 acq-s2 qualify
TB_RELINK_ACCEPT_CASES := acq-s3
tb_relink_kind = $(firstword $(subst -, ,$(1)))
tb_relink_seed = $(or $(subst s,,$(word 2,$(subst -, ,$(1)))),4)

$(TB_BUILD)/relink-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) relink-$* -- $(TB_BIN) +test=relink_$(call tb_relink_kind,$*) +name=relink-$* \
		+profile=$(TB_RELINK_PROFILE) +seed=$(call tb_relink_seed,$*) +watchdog=400000 +out=$(@D)/
	@touch $@

.PHONY: test-top-relink
test-top-relink: $(addprefix $(TB_BUILD)/relink-,$(addsuffix /done,$(TB_RELINK_CASES)))

TOP_TESTS += test-top-relink

accept-cases: $(addprefix $(TB_BUILD)/relink-,$(addsuffix /done,$(TB_RELINK_ACCEPT_CASES)))
