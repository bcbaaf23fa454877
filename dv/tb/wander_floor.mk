# Echo training with the coupling corner moved below 1.79 kHz, so that software programs K1 = 13 and 15 and
# the training wander floor stops at shift 10. Same run and checks as the ERLE cases, on len01_con2 in both
# roles. Cases are role-corner.

TB_WANDER_FLOOR_PROFILE := $(TB_CASES_DIR)/profile_len01_con2.txt
TB_WANDER_FLOOR_CASES := slave-1500 slave-300 master-1500 master-300
tb_floor_role = $(firstword $(subst -, ,$(1)))
tb_floor_corner = $(lastword $(subst -, ,$(1)))

$(TB_BUILD)/wander_floor-%/done: $(TB_BIN)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TB_MODEL) ideal --profile $(TB_WANDER_FLOOR_PROFILE) --role $(call tb_floor_role,$*) --echo-training \
		--out $(@D)/scenario.txt
	$(RUN_TEST) erle_wander_floor-$* -- bash -c '$(TB_BIN) +test=echo_taps +name=erle_wander_floor-$* \
		+target=test-top-wander-floor +profile=$(TB_WANDER_FLOOR_PROFILE) \
		+hp_corner_hz=$(call tb_floor_corner,$*) +scenario=$(@D)/scenario.txt +symbols=$(TB_ERLE_SYMBOLS) \
		+seed=12 +quiet +out=$(@D)/; status=$$?; \
		tail_word=$$(sed -n "s/^ec_tail_word //p" $(@D)/summary.txt 2>/dev/null); \
		echo "model checks of erle_wander_floor-$*, make test-top-wander-floor"; \
		$(TB_MODEL) echo-taps --profile $(TB_WANDER_FLOOR_PROFILE) --corner-hz $(call tb_floor_corner,$*) \
		--scenario $(@D)/scenario.txt --rec $(@D)/ --ec-tail $${tail_word:-auto} || status=1; \
		$(TB_MODEL) erle --profile $(TB_WANDER_FLOOR_PROFILE) --scenario $(@D)/scenario.txt \
		--rec $(@D)/ --quiet || status=1; exit $$status'
	@touch $@

.PHONY: test-top-wander-floor
test-top-wander-floor: $(addprefix $(TB_BUILD)/wander_floor-,$(addsuffix /done,$(TB_WANDER_FLOOR_CASES)))

TOP_TESTS += test-top-wander-floor
