# Loop step scaler unit test

LOOP_STEP_BUILD := $(BUILD)/loop_step
LOOP_STEP_SOURCES := $(RTL_PKG) rtl/dfy_loop_step.sv dv/loop_step/tb_loop_step.sv

UNIT_TESTS += test-loop-step

.PHONY: test-loop-step
test-loop-step: $(LOOP_STEP_BUILD)/sim/Vtb_loop_step
	$(RUN_TEST) loop_step -- $(LOOP_STEP_BUILD)/sim/Vtb_loop_step

# The package and interfaces are read whole and only SHIFT_W is used, hence the two warnings off
$(LOOP_STEP_BUILD)/sim/Vtb_loop_step: $(LOOP_STEP_SOURCES) dv/loop_step/unit.mk
	@mkdir -p $(LOOP_STEP_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --timescale 1ns/1ps \
		--top-module tb_loop_step -Mdir $(LOOP_STEP_BUILD)/sim $(LOOP_STEP_SOURCES) \
		> $(LOOP_STEP_BUILD)/build.log 2>&1 || { tail -40 $(LOOP_STEP_BUILD)/build.log; exit 1; }
