# Echo canceller unit testbench

EC_BUILD := $(BUILD)/ec
EC_BIN := $(EC_BUILD)/obj/Vdfy_ec_tb
# Every echo canceller module in the file list, so a new submodule needs no edit here
EC_RTL := $(RTL_PKG) rtl/dfy_loop_step.sv rtl/dfy_force_clamp.sv \
	$(filter rtl/dfy_ec_%.sv rtl/dfy_echo_canceller.sv,$(RTL_SRC))
EC_CHK := rtl/chk/dfy_echo_canceller_chk.sv rtl/chk/dfy_echo_canceller_bind.sv
EC_TB := dv/tb/dfy_tb_pkg.sv dv/ec/dfy_ec_model.sv dv/ec/dfy_ec_tb.sv
EC_TESTS := ec_train ec_track ec_slip ec_leak ec_freeze ec_tx_off ec_force ec_snapshot ec_reset \
	ec_slip_overlap ec_slip_walk ec_tail ec_tail_decay ec_tail_outlier ec_track_slip ec_leak_track \
	ec_slip_event
EC_SEED ?= 7

$(EC_BIN): $(EC_RTL) $(EC_CHK) $(EC_TB) dv/ec/dfy_ec_tests.svh dv/ec/dfy_ec_tb.vlt dv/ec/unit.mk
	@mkdir -p $(EC_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module dfy_ec_tb --timescale 1ns/1ps -Idv/ec \
		$(LINT_WAIVERS) dv/ec/dfy_ec_tb.vlt $(EC_RTL) $(EC_CHK) $(EC_TB) \
		--Mdir $(EC_BUILD)/obj -o Vdfy_ec_tb > $(EC_BUILD)/build.log 2>&1 \
		|| { tail -40 $(EC_BUILD)/build.log; exit 1; }

# One run per test, random initial state, fixed seed
.PHONY: test-ec $(addprefix run-,$(EC_TESTS))
$(addprefix run-,$(EC_TESTS)): run-%: $(EC_BIN)
	$(RUN_TEST) $* -- $(EC_BIN) +test=$* +seed=$(EC_SEED) +verilator+rand+reset+2 +verilator+seed+$(EC_SEED)

# Random code walks, one run per seed, with a form ten times longer outside make test
EC_WALK_SEEDS := 1 2 3 4
EC_WALK_CYCLES ?= 6000
EC_WALK_LONG_CYCLES ?= 60000
EC_WALK_RUNS := $(addprefix run-ec_slip_random-,$(EC_WALK_SEEDS))
EC_WALK_LONG_RUNS := $(addprefix run-ec_slip_random_long-,$(EC_WALK_SEEDS))

.PHONY: test-ec-long $(EC_WALK_RUNS) $(EC_WALK_LONG_RUNS)
$(EC_WALK_RUNS): run-ec_slip_random-%: $(EC_BIN)
	$(RUN_TEST) ec_slip_random-$* -- $(EC_BIN) +test=ec_slip_random +name=ec_slip_random-$* +seed=$* \
		+walk_cycles=$(EC_WALK_CYCLES) +verilator+rand+reset+2 +verilator+seed+$*

$(EC_WALK_LONG_RUNS): run-ec_slip_random_long-%: $(EC_BIN)
	$(RUN_TEST) ec_slip_random_long-$* -- $(EC_BIN) +test=ec_slip_random +name=ec_slip_random_long-$* \
		+seed=$* +walk_cycles=$(EC_WALK_LONG_CYCLES) +verilator+rand+reset+2 +verilator+seed+$*

test-ec: $(addprefix run-,$(EC_TESTS)) $(EC_WALK_RUNS)
test-ec-long: $(EC_WALK_LONG_RUNS)

UNIT_TESTS += test-ec
