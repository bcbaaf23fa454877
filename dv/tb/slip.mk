# Master slips and the code sweep on the fixed chain, on a mid-length cable and on the
# strongest echo

# This fragment is read before tb.mk, so its paths come from BUILD directly
TB_SLIP_BUILD := $(BUILD)/tb
TB_SLIP_BIN := $(TB_SLIP_BUILD)/obj/Vdfy_tb
TB_SLIP_PROFILES := len07_con4 len15_con4
TB_SLIP_SYMBOLS ?= 150000
tb_slip_cases = $(foreach profile,$(TB_SLIP_PROFILES),$(TB_SLIP_BUILD)/$(1)-$(profile)/done)
tb_slip_test = $(firstword $(subst -, ,$(notdir $(@D))))

define tb_slip_recipe
@rm -rf $(@D) && mkdir -p $(@D)
$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$*.txt --role master --out $(@D)/scenario.txt
$(RUN_TEST) $(notdir $(@D)) -- $(TB_SLIP_BIN) +test=$(tb_slip_test) +name=$(notdir $(@D)) \
	+profile=$(TB_CASES_DIR)/profile_$*.txt +scenario=$(@D)/scenario.txt +symbols=$(TB_SLIP_SYMBOLS) \
	+seed=6 +out=$(@D)/
@touch $@
endef

$(TB_SLIP_BUILD)/slip_fwd-%/done: $(TB_SLIP_BIN)
	$(tb_slip_recipe)

$(TB_SLIP_BUILD)/slip_bwd-%/done: $(TB_SLIP_BIN)
	$(tb_slip_recipe)

$(TB_SLIP_BUILD)/slip_revolutions-%/done: $(TB_SLIP_BIN)
	$(tb_slip_recipe)

$(TB_SLIP_BUILD)/code_sweep-%/done: $(TB_SLIP_BIN)
	$(tb_slip_recipe)

.PHONY: test-top-slip test-top-sweep
test-top-slip: $(call tb_slip_cases,slip_fwd) $(call tb_slip_cases,slip_bwd) \
	$(call tb_slip_cases,slip_revolutions)
test-top-sweep: $(call tb_slip_cases,code_sweep)

TOP_TESTS += test-top-slip test-top-sweep
