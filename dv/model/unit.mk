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

# Model self-check: the timing loop's full-duplex rules on the model's own line. Cases are role-profile, with
# -p200 or -m200 for the slave's far end and -overN for a held frequency N ppm too large.
MODEL_TIMING_CASES := slave-len05_con2-p200 slave-len05_con2-m200-over2 master-len07_con4

model_word = $(word $(2),$(subst -, ,$(1)))
model_ppm = $(or $(subst p,,$(subst m,-,$(call model_word,$(1),3))),0)

$(MODEL_BUILD)/timing-%/done: dv/model/dfy_model.py dv/model/dfy_timing.py
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) model_timing-$* -- bash -c '$(PYTHON) dv/model/dfy_model.py timing \
		--profile dv/tests/cases/profile_$(call model_word,$*,2).txt --role $(call model_word,$*,1) \
		--ppm $(call model_ppm,$*) $(if $(filter master,$(call model_word,$*,1)),--full-duplex-start 0) \
		$(if $(call model_word,$*,4),--freq-error $(subst over,,$(call model_word,$*,4))) && \
		echo "TEST model_timing-$* PASS" || echo "TEST model_timing-$* FAIL: full-duplex timing rule missed"'
	@touch $@

.PHONY: test-model-timing
UNIT_TESTS += test-model-timing
test-model-timing: $(addprefix $(MODEL_BUILD)/timing-,$(addsuffix /done,$(MODEL_TIMING_CASES)))
