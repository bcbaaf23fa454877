# Master tracking a moving round trip, and slips while every loop adapts

TB_DRIFT_PROFILE := $(TB_CASES_DIR)/profile_len07_con4.txt
TB_DRIFT_SYMBOLS ?= 200000
TB_DRIFT_LONG_SYMBOLS ?= 1000000

# Sinusoidal wander of 4 codes over 1e5 symbols
$(TB_BUILD)/drift-wander/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) drift-wander -- $(TB_BIN) +test=master_drift +name=drift-wander \
		+profile=$(TB_DRIFT_PROFILE) +wander_codes=4 +wander_period=100000 \
		+symbols=$(TB_DRIFT_SYMBOLS) +seed=16 +out=$(@D)/
	@touch $@

# Steady drift of 0.05 ppm over 1e6 symbols, outside the CI set
$(TB_BUILD)/drift-slow/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) drift-slow -- $(TB_BIN) +test=master_drift +name=drift-slow \
		+profile=$(TB_DRIFT_PROFILE) +drift_ppm=0.05 +symbols=$(TB_DRIFT_LONG_SYMBOLS) +seed=16 \
		+out=$(@D)/
	@touch $@

# Settling time after each slip: four time constants of the tracking gear at this profile's gain
TB_SLIP_SETTLE ?= 20000

# One slip up and one back across the wrap at 2 ppm of round-trip drift, from a lock point a few
# codes below it
$(TB_BUILD)/drift-crossing/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) drift-crossing -- $(TB_BIN) +test=master_slips +name=drift-crossing \
		+profile=$(TB_DRIFT_PROFILE) +fe_offset=0.83 +slips=ud +slip_rate=0.00025 +symbols=100000 \
		+slip_settle=$(TB_SLIP_SETTLE) +watchdog=2000000 +seed=17 +out=$(@D)/
	@touch $@

# Two net revolutions down, four up and two down again, one code per 1,000 symbols, outside the
# CI set
$(TB_BUILD)/drift-revolutions/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) drift-revolutions -- $(TB_BIN) +test=master_slips +name=drift-revolutions \
		+profile=$(TB_DRIFT_PROFILE) +slips=dduuuudd +slip_rate=0.001 +symbols=100000 \
		+slip_settle=$(TB_SLIP_SETTLE) +watchdog=3000000 +seed=17 +out=$(@D)/
	@touch $@

# Still round trip with the lock point 0.3 code above the code, then the wander of drift-wander.
# The model's Mueller-Muller zero places the far end.
TB_DRIFT_HOLD_SYMBOLS ?= 200000
TB_DRIFT_HOLD_LONG_SYMBOLS ?= 20000000

define drift_hold_run
@rm -rf $(@D) && mkdir -p $(@D)
$(TB_MODEL) ideal --profile $(TB_DRIFT_PROFILE) --role master --out $(@D)/scenario.txt > $(@D)/model.log
$(RUN_TEST) $(notdir $(@D)) -- $(TB_BIN) +test=master_hold +name=$(notdir $(@D)) \
	+profile=$(TB_DRIFT_PROFILE) +scenario=$(@D)/scenario.txt +hold_offset=0.3 +hold_symbols=$(1) \
	+wander_codes=4 +wander_period=100000 +symbols=$(TB_DRIFT_SYMBOLS) \
	+watchdog=$$(($(1) + $(TB_DRIFT_SYMBOLS) + 400000)) +seed=16 +out=$(@D)/
@touch $@
endef

$(TB_BUILD)/drift-hold/done: $(TB_BIN)
	$(call drift_hold_run,$(TB_DRIFT_HOLD_SYMBOLS))

$(TB_BUILD)/drift-hold-long/done: $(TB_BIN)
	$(call drift_hold_run,$(TB_DRIFT_HOLD_LONG_SYMBOLS))

# Lock point beyond the wrap at the end of window 2: 10 codes, which the hysteresis cannot hold, and
# 5.9 codes, the held case of the design review, which crosses in window 2 at a hysteresis of 3.
# Window 4 is long enough for the filtered error to settle and for the ERLE record.
TB_DRIFT_LOCK_SYMBOLS ?= 60000

define drift_lock_run
@rm -rf $(@D) && mkdir -p $(@D)
$(TB_MODEL) ideal --profile $(TB_DRIFT_PROFILE) --role master --out $(@D)/scenario.txt > $(@D)/model.log
$(RUN_TEST) $(notdir $(@D)) -- $(TB_BIN) +test=master_lock +name=$(notdir $(@D)) \
	+profile=$(TB_DRIFT_PROFILE) +scenario=$(@D)/scenario.txt +lock_code=$(2) +search_code=124 \
	+symbols=$(1) +seed=17 +out=$(@D)/
@touch $@
endef

$(TB_BUILD)/drift-crossing-lock10/done: $(TB_BIN)
	$(call drift_lock_run,$(TB_DRIFT_LOCK_SYMBOLS),137)

$(TB_BUILD)/drift-crossing-lock10-long/done: $(TB_BIN)
	$(call drift_lock_run,$(TB_DRIFT_LONG_SYMBOLS),137)

$(TB_BUILD)/drift-crossing-lock6/done: $(TB_BIN)
	$(call drift_lock_run,$(TB_DRIFT_LOCK_SYMBOLS),132.9)

.PHONY: test-top-drift test-top-drift-long
test-top-drift: $(TB_BUILD)/drift-wander/done $(TB_BUILD)/drift-crossing/done $(TB_BUILD)/drift-hold/done \
	$(TB_BUILD)/drift-crossing-lock10/done $(TB_BUILD)/drift-crossing-lock6/done
test-top-drift-long: $(TB_BUILD)/drift-slow/done $(TB_BUILD)/drift-revolutions/done \
	$(TB_BUILD)/drift-hold-long/done $(TB_BUILD)/drift-crossing-lock10-long/done

TOP_TESTS += test-top-drift
