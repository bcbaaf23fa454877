# Master echo estimate across slips that come close together, on forced taps with every loop held

TB_SLIP2_SEEDS := 1 2 3

$(TB_BUILD)/slip2_pairs-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) slip2_pairs-$* -- $(TB_BIN) +test=slip2_pairs +name=slip2_pairs-$* +seed=$* \
		+watchdog=20000 +out=$(@D)/
	@touch $@

# Writes to the echo window and leak steps between close slips
$(TB_BUILD)/slip2_event-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) slip2_event-$* -- $(TB_BIN) +test=slip2_event +name=slip2_event-$* +seed=$* \
		+watchdog=40000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/slip2_leak-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) slip2_leak-$* -- $(TB_BIN) +test=slip2_leak +name=slip2_leak-$* +seed=$* \
		+watchdog=30000 +out=$(@D)/
	@touch $@

$(TB_BUILD)/slip2_bound/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) slip2_bound -- $(TB_BIN) +test=slip2_bound +name=slip2_bound +seed=1 +watchdog=5000 \
		+out=$(@D)/
	@touch $@

.PHONY: test-top-slip2 test-top-slip2-bound
test-top-slip2: $(addprefix $(TB_BUILD)/slip2_pairs-,$(addsuffix /done,$(TB_SLIP2_SEEDS))) \
	$(addprefix $(TB_BUILD)/slip2_event-,$(addsuffix /done,$(TB_SLIP2_SEEDS))) \
	$(addprefix $(TB_BUILD)/slip2_leak-,$(addsuffix /done,$(TB_SLIP2_SEEDS)))
test-top-slip2-bound: $(TB_BUILD)/slip2_bound/done

TOP_TESTS += test-top-slip2 test-top-slip2-bound
