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

# Model self-check: the timing loop's full-duplex rules on the model's own line, and its directed rule cases
MODEL_TIMING_CASES := slave-len05_con2-p200 slave-len05_con2-m200-over2 slave-len07_con4-m200-over28.6 \
	master-len07_con4 master-len07_con4-freeze

model_timing_args.slave-len05_con2-p200 := --profile dv/tests/cases/profile_len05_con2.txt --role slave --ppm 200
model_timing_args.slave-len05_con2-m200-over2 := --profile dv/tests/cases/profile_len05_con2.txt --role slave \
	--ppm -200 --freq-error 2
# Starts TRACK_FD at 20,000 cycles to save time, because the injected error dwarfs what gear 3 leaves
model_timing_args.slave-len07_con4-m200-over28.6 := --profile dv/tests/cases/profile_len07_con4.txt --role slave \
	--ppm -200 --freq-error 28.6 --full-duplex-start 20000 --symbols 180000
model_timing_args.master-len07_con4 := --profile dv/tests/cases/profile_len07_con4.txt --role master \
	--full-duplex-start 0
model_timing_args.master-len07_con4-freeze := --profile dv/tests/cases/profile_len07_con4.txt --role master \
	--full-duplex-start 0 --symbols 20000 --code-offset 2 --freeze-count 2000

$(MODEL_BUILD)/timing-%/done: dv/model/dfy_model.py dv/model/dfy_timing.py
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) model_timing-$* -- bash -c '$(PYTHON) dv/model/dfy_model.py timing $(model_timing_args.$*) && \
		echo "TEST model_timing-$* PASS" || echo "TEST model_timing-$* FAIL: full-duplex timing rule missed"'
	@touch $@

$(MODEL_BUILD)/timing_rules/done: dv/model/dfy_model.py dv/model/dfy_timing.py
	@rm -rf $(@D) && mkdir -p $(@D)
	$(RUN_TEST) model_timing_rules -- bash -c '$(PYTHON) dv/model/dfy_model.py timing-rules && \
		echo "TEST model_timing_rules PASS" || echo "TEST model_timing_rules FAIL: timing loop rule missed"'
	@touch $@

.PHONY: test-model-timing
UNIT_TESTS += test-model-timing
test-model-timing: $(addprefix $(MODEL_BUILD)/timing-,$(addsuffix /done,$(MODEL_TIMING_CASES))) \
	$(MODEL_BUILD)/timing_rules/done
