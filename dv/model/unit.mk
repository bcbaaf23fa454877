# Model check: echo training on len01_con2 with its coupling corner moved below 1.79 kHz (K1 = 13 to 15),
# where the training wander floor is 11 to 13. Cases are corner-seed.

MODEL_BUILD := $(BUILD)/model
MODEL_WANDER_CASES := 1500-1 1500-2 600-2 300-2

$(MODEL_BUILD)/wander_floor-%/done: dv/model/dfy_model.py dv/model/dfy_loops.py
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) wander_floor-$* -- bash -c '$(PYTHON) dv/model/dfy_model.py echo-model \
		--profile dv/tests/cases/profile_len01_con2.txt --corner-hz $(word 1,$(subst -, ,$*)) \
		--seed $(word 2,$(subst -, ,$*)) && echo "TEST wander_floor-$* PASS" || \
		echo "TEST wander_floor-$* FAIL: ERLE or taps and tail off target"'
	@touch $@

.PHONY: test-model-wander
UNIT_TESTS += test-model-wander
test-model-wander: $(addprefix $(MODEL_BUILD)/wander_floor-,$(addsuffix /done,$(MODEL_WANDER_CASES)))

# Model self-check: the step rounding of every loop against its scaler
$(MODEL_BUILD)/step_rounding/done: dv/model/dfy_step_check.py dv/model/dfy_chain.py dv/model/dfy_loops.py
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) model_step_rounding -- $(PYTHON) dv/model/dfy_step_check.py
	@touch $@

.PHONY: test-model-rounding
UNIT_TESTS += test-model-rounding
test-model-rounding: $(MODEL_BUILD)/step_rounding/done
