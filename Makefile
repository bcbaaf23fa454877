# Dobsonfly-EQ build and verification targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

RTL_F := rtl/dfy.f
CHK_F := rtl/chk/dfy_chk.f
RTL_PKG := rtl/dfy_pkg.sv $(sort $(wildcard rtl/if/*.sv))
RTL_SRC := $(shell sed -e 's/\#.*//' $(RTL_F))
CHK_SRC := $(shell sed -e 's/\#.*//' $(CHK_F))
LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
RUN_TEST := $(PYTHON) dv/scripts/run_test.py

# Reduced top for layout, same sources and constraints
REDUCED_PARAMS := -GEC_TAP_COUNT=16 -GFFE_TAP_COUNT=8

# Every simulation build counts line, branch and cover property coverage, so make coverage merges the data of
# the make test runs. Each run writes its coverage.dat into a folder of its own under COV_RUNS.
VERILATOR_COV_FLAGS := --coverage-line --coverage-user
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal --x-initial unique --x-assign unique \
	$(VERILATOR_COV_FLAGS) --output-groups 0 -CFLAGS -O1 --build-jobs $(JOBS)
COV_BUILD := $(BUILD)/cov
COV_RUNS := $(abspath $(COV_BUILD))/run
export DFY_COVERAGE_DIR := $(COV_RUNS)

# Compiler cache for the Verilator C++ builds. The mutant copies inherit the folder, so their builds reuse
# every object that their one-line fault leaves unchanged. Output groups stay off at any JOBS, because a
# group would put the changed file and many unchanged ones into one object.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

UNIT_TESTS :=
TOP_TESTS :=
FORMAL_TARGETS :=

-include $(sort $(wildcard dv/*/unit.mk))
-include $(sort $(wildcard dv/formal/*/formal.mk))
-include dv/tb/tb.mk
-include $(sort $(filter-out dv/tb/tb.mk,$(wildcard dv/tb/*.mk)))

.PHONY: all lint test elab formal coverage mutants synth gls pnr help clean

all: lint elab test

help:
	@echo "lint elab test formal coverage mutants synth pnr accept"

lint:
	$(VERILATOR) --lint-only -Wall --top-module dfy_top $(LINT_WAIVERS) $(RTL_SRC)
	$(VERILATOR) --lint-only -Wall --top-module dfy_top $(REDUCED_PARAMS) $(LINT_WAIVERS) $(RTL_SRC)
	$(VERILATOR) --lint-only -Wall --assert --top-module dfy_top $(LINT_WAIVERS) $(RTL_SRC) $(CHK_SRC)
	$(VERILATOR) --lint-only -Wall --assert --top-module dfy_top $(REDUCED_PARAMS) $(LINT_WAIVERS) $(RTL_SRC) \
		$(CHK_SRC)
	$(SLANG) --top dfy_top -q $(RTL_SRC)
	$(SLANG) --top dfy_top -q $(subst -G,-G ,$(REDUCED_PARAMS)) $(RTL_SRC)
	$(SLANG) --top dfy_top -q $(RTL_SRC) $(CHK_SRC)
	$(SLANG) --top dfy_top -q $(subst -G,-G ,$(REDUCED_PARAMS)) $(RTL_SRC) $(CHK_SRC)
	@echo "lint: clean"

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_slang --top dfy_top $(RTL_SRC); \
		hierarchy -check -top dfy_top; proc; flatten; opt_clean; \
		check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
		write_verilog -noattr $(BUILD)/elab/dfy_top_flat.v"
	@# The slang frontend ties an undriven variable to x, so an x constant marks an undriven net
	@! grep -m 20 -nE "^\s*assign [^=]+ = [0-9]+'[bh]x+;" $(BUILD)/elab/dfy_top_flat.v
	@echo "elab: no latch, loop, undriven or multiply driven net"

test:
	@mkdir -p $(BUILD)/logs
	$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_TESTS) $(TOP_TESTS) 2>&1 | tee $(BUILD)/logs/test.log; \
		echo $$? > $(BUILD)/logs/test.status
	@$(PYTHON) dv/scripts/misses.py $(BUILD)/logs/test.log
	@$(PYTHON) dv/scripts/summary.py $(BUILD)/logs/test.log $$(cat $(BUILD)/logs/test.status)

formal: $(FORMAL_TARGETS)

# Mutants of the units whose own tests pass (deliberate test bugs, applied to copies)
MUTANT_UNITS ?= ec,dfe,tr,regs,seq,fe,ffe
MUTANT_EQUIVALENT := M02:dfy_pnr_frontend,M20:dfy_fe_agc_flat,M32:dfy_fe_agc_flat

# JOBS mutants at once, each building and running its test with JOBS=2 through the compiler cache
mutants:
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(JOBS) --equivalent $(MUTANT_EQUIVALENT) \
		--waived M10

# Coverage: lines and branches of rtl/ and the cover points, merged from the runs of make test, which runs
# first when it has not run in this build folder. The model's own tests cover no RTL and leave no data.
coverage:
	@[ -f $(BUILD)/logs/test.status ] || { $(MAKE) --no-print-directory test || true; }
	verilator_coverage --write-info $(COV_BUILD)/coverage.info $(COV_RUNS)/*/coverage.dat
	$(PYTHON) dv/scripts/coverage.py $(COV_BUILD)/coverage.info $(BUILD)/tb $(COV_RUNS)

synth:
	@mkdir -p $(BUILD)/synth
	bash syn/synth.sh $(BUILD)/synth

# Gate-level datapath test on the reduced top, synthesized here unless GLS_NETLIST names a netlist
GLS_NETLIST ?=

gls:
	@mkdir -p $(BUILD)/gls
	$(if $(GLS_NETLIST),,SYNTH_PARAMS="EC_TAP_COUNT=16 FFE_TAP_COUNT=8" bash syn/synth.sh $(BUILD)/gls/synth)
	JOBS=$(JOBS) bash dv/gls/datapath.sh $(or $(GLS_NETLIST),$(BUILD)/gls/synth/dfy_top_netlist.v) $(BUILD)/gls/datapath

# Unit-by-unit layout, three cores unless PNR_CORES says otherwise, every unit unless PNR_UNITS names some
pnr:
	@mkdir -p $(BUILD)/pnr
	NUM_CORES=$(or $(PNR_CORES),3) bash syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

clean:
	rm -rf $(BUILD)
