# Disturbance sweep on the start-up line: 20 dB bursts in each training window and in tracking, and
# open cables, in both roles

TB_SWEEP_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_SWEEP_ROLES := slave master
TB_SWEEP_BURST_AT := w1 w2 w3 w4 track
TB_SWEEP_BURST_LENGTHS := 200 2000 20000
TB_SWEEP_OPEN_LENGTHS := 0.1ms 1ms 3ms
TB_SWEEP_SYMBOLS_0.1ms := 6667
TB_SWEEP_SYMBOLS_1ms := 66667
TB_SWEEP_SYMBOLS_3ms := 200000

# Case names are sweep-burst-<window>-<symbols>-<role> and sweep-open-<time>-<role>
TB_SWEEP_CASES := $(foreach role,$(TB_SWEEP_ROLES),\
	$(foreach at,$(TB_SWEEP_BURST_AT),$(foreach length,$(TB_SWEEP_BURST_LENGTHS),burst-$(at)-$(length)-$(role))) \
	$(foreach length,$(TB_SWEEP_OPEN_LENGTHS),open-$(length)-$(role)))

# The slave at -200 ppm under the longest burst in window 1, where a clipped frequency can carry into
# the next acquisition. A case at a far-end offset ends in -p200 or -m200.
TB_SWEEP_OFFSET_CASES := burst-w1-20000-slave-m200
TB_SWEEP_CASES += $(TB_SWEEP_OFFSET_CASES)

# One short case per shape and role for make test
TB_SWEEP_TEST_CASES ?= $(foreach role,$(TB_SWEEP_ROLES),burst-w1-200-$(role) burst-track-2000-$(role) \
	open-0.1ms-$(role)) $(TB_SWEEP_OFFSET_CASES)

tb_sweep_word = $(word $(2),$(subst -, ,$(1)))
tb_sweep_shape = $(call tb_sweep_word,$(1),1)
tb_sweep_role = $(filter slave master,$(subst -, ,$(1)))
tb_sweep_at = $(if $(filter open,$(call tb_sweep_shape,$(1))),track,$(call tb_sweep_word,$(1),2))
tb_sweep_length = $(if $(filter open,$(call tb_sweep_shape,$(1))),$(TB_SWEEP_SYMBOLS_$(call \
	tb_sweep_word,$(1),2)),$(call tb_sweep_word,$(1),3))
tb_sweep_target = $(if $(filter $(1),$(TB_SWEEP_TEST_CASES)),test-top-disturb-sweep,accept)

# Two schedules after the longest open cable fit in the watchdog
$(TB_BUILD)/sweep-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) sweep-$* -- $(TB_BIN) +test=disturb_sweep +name=sweep-$* +shape=$(call tb_sweep_shape,$*) \
		+at=$(call tb_sweep_at,$*) +length=$(call tb_sweep_length,$*) +role=$(call tb_sweep_role,$*) \
		+target=$(call tb_sweep_target,$*) +profile=$(TB_SWEEP_PROFILE) $(call tb_offset_args,$*) +symbols=100000 +seed=13 \
		+verilator+rand+reset+2 +verilator+seed+17 +watchdog=1000000 +out=$(@D)/
	@touch $@

.PHONY: test-top-disturb-sweep test-top-disturb-sweep-full
test-top-disturb-sweep: $(addprefix $(TB_BUILD)/sweep-,$(addsuffix /done,$(TB_SWEEP_TEST_CASES)))
test-top-disturb-sweep-full: $(addprefix $(TB_BUILD)/sweep-,$(addsuffix /done,$(TB_SWEEP_CASES)))

TOP_TESTS += test-top-disturb-sweep
