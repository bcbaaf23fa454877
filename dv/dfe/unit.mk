# DFE and slicer unit test
RTL_PKG ?= rtl/dfy_pkg.sv $(wildcard rtl/if/*.sv)
DFE_BUILD := build/dfe
DFE_SOURCES := $(RTL_PKG) rtl/dfy_dfe_core.sv rtl/dfy_dfe_adapt.sv rtl/dfy_dfe_slicer.sv \
	rtl/chk/dfy_dfe_slicer_chk.sv rtl/chk/dfy_dfe_slicer_bind.sv dv/dfe/tb_dfe.sv
DFE_SEED ?= 7

UNIT_TESTS += test-dfe

.PHONY: test-dfe
test-dfe: $(DFE_BUILD)/sim/Vtb_dfe
	$(DFE_BUILD)/sim/Vtb_dfe +verilator+rand+reset+2 +verilator+seed+$(DFE_SEED)

$(DFE_BUILD)/sim/Vtb_dfe: $(DFE_SOURCES) dv/dfe/unit.mk
	verilator --binary --timing --assert -Wall -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
		--x-initial unique --x-assign unique -O2 --timescale 1ns/1ps \
		--top-module tb_dfe -Mdir $(DFE_BUILD)/sim $(DFE_SOURCES)
