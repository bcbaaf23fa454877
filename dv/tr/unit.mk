# Timing recovery unit test: behavioural channel around dfy_timing_recovery

TR_BUILD := $(BUILD)/tr
TR_SRC := $(RTL_PKG) \
	rtl/dfy_tr_detector.sv \
	rtl/dfy_tr_loop_filter.sv \
	rtl/dfy_tr_search.sv \
	rtl/dfy_tr_slew.sv \
	rtl/dfy_timing_recovery.sv \
	rtl/chk/dfy_timing_recovery_chk.sv \
	rtl/chk/dfy_timing_recovery_bind.sv \
	dv/tr/dfy_tr_tb.sv

.PHONY: test-tr
UNIT_TESTS += test-tr

$(TR_BUILD)/Vdfy_tr_tb: $(TR_SRC) dv/tr/dfy_tr_tb.vlt dv/tr/unit.mk
	@mkdir -p $(TR_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module dfy_tr_tb --timescale 1ns/1ps -Mdir $(TR_BUILD) \
		-o Vdfy_tr_tb $(LINT_WAIVERS) dv/tr/dfy_tr_tb.vlt $(TR_SRC) > $(TR_BUILD)/verilator.log 2>&1 \
		|| { tail -40 $(TR_BUILD)/verilator.log; exit 1; }

test-tr: $(TR_BUILD)/Vdfy_tr_tb
	$(RUN_TEST) tr -- $(TR_BUILD)/Vdfy_tr_tb +verilator+rand+reset+2 +verilator+seed+11
