# Corner cases: echo taps after training, long far-end runs, ADC clipping while the AGC settles

# Echo taps on the largest coupling tail (len10_con3, 150 kHz) and the strongest echo. The model's
# checks run after a failing simulation too, so that every figure is printed.
TB_CORNER_ECHO_SYMBOLS ?= 200000
TB_CORNER_ECHO_PROFILES := len10_con3 len15_con4

$(TB_BUILD)/echo_taps-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$*.txt --role slave --echo-training \
		--out $(@D)/scenario.txt
	$(RUN_TEST) echo_taps-$* -- bash -c '$(TB_BIN) +test=echo_taps +name=echo_taps-$* \
		+profile=$(TB_CASES_DIR)/profile_$*.txt +symbols=$(TB_CORNER_ECHO_SYMBOLS) +seed=12 +quiet \
		+out=$(@D)/; status=$$?; \
		$(TB_MODEL) echo-taps --profile $(TB_CASES_DIR)/profile_$*.txt --scenario $(@D)/scenario.txt \
		--rec $(@D)/ || status=1; \
		$(TB_MODEL) erle --profile $(TB_CASES_DIR)/profile_$*.txt --scenario $(@D)/scenario.txt \
		--rec $(@D)/ --quiet || status=1; exit $$status'
	@touch $@

# Long same-symbol runs at the lowest (4 kHz) and highest (400 kHz) coupling corner
TB_CORNER_RUN_PROFILES := len01_con2 len15_con3

$(TB_BUILD)/wander_runs-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$*.txt --role slave --out $(@D)/scenario.txt
	$(RUN_TEST) wander_runs-$* -- $(TB_BIN) +test=wander_runs +name=wander_runs-$* \
		+profile=$(TB_CASES_DIR)/profile_$*.txt +scenario=$(@D)/scenario.txt +symbols=50000 +seed=13 \
		+out=$(@D)/
	@touch $@

# ADC clipping on the shortest cable
TB_CORNER_CLIP_SYMBOLS ?= 20000

$(TB_BUILD)/agc_clip-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_CASES_DIR)/profile_$*.txt --role slave --out $(@D)/scenario.txt
	$(RUN_TEST) agc_clip-$* -- $(TB_BIN) +test=agc_clip +name=agc_clip-$* \
		+profile=$(TB_CASES_DIR)/profile_$*.txt +scenario=$(@D)/scenario.txt \
		+symbols=$(TB_CORNER_CLIP_SYMBOLS) +seed=14 +out=$(@D)/
	@touch $@

.PHONY: test-top-corner
test-top-corner: $(addprefix $(TB_BUILD)/echo_taps-,$(addsuffix /done,$(TB_CORNER_ECHO_PROFILES))) \
	$(addprefix $(TB_BUILD)/wander_runs-,$(addsuffix /done,$(TB_CORNER_RUN_PROFILES))) \
	$(TB_BUILD)/agc_clip-len01_con2/done

TOP_TESTS += test-top-corner
