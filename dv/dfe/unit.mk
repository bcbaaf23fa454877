# DFE and slicer unit test

DFE_BUILD := $(BUILD)/dfe
DFE_SOURCES := $(RTL_PKG) rtl/dfy_loop_step.sv rtl/dfy_force_clamp.sv rtl/dfy_dfe_core.sv \
	rtl/dfy_dfe_adapt.sv rtl/dfy_dfe_slicer.sv rtl/chk/dfy_dfe_slicer_chk.sv rtl/chk/dfy_dfe_slicer_bind.sv \
	dv/dfe/tb_dfe.sv
DFE_SEED ?= 7

UNIT_TESTS += test-dfe

.PHONY: test-dfe
test-dfe: $(DFE_BUILD)/sim/Vtb_dfe
	$(RUN_TEST) dfe -- $(DFE_BUILD)/sim/Vtb_dfe +verilator+rand+reset+2 +verilator+seed+$(DFE_SEED)

# The testbench drives only part of the package and interfaces, hence the two warnings off
$(DFE_BUILD)/sim/Vtb_dfe: $(DFE_SOURCES) dv/dfe/unit.mk
	@mkdir -p $(DFE_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL --timescale 1ns/1ps \
		--top-module tb_dfe -Mdir $(DFE_BUILD)/sim $(DFE_SOURCES) > $(DFE_BUILD)/build.log 2>&1 \
		|| { tail -40 $(DFE_BUILD)/build.log; exit 1; }
