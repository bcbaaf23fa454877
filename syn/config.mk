# Dobsonfly-EQ layout with the stock OpenROAD flow on IHP SG13G2, one unit at a time.
# DFY_UNIT picks dfe_slicer, echo_canceller, ffe, frontend, timing_recovery, sequencer, apb_regs
# or top.
DFY_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
DFY_UNIT ?= dfe_slicer

export DESIGN_NICKNAME = $(DFY_UNIT)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(DFY_ROOT)/,$(shell sed -e 's/\#.*//' $(DFY_ROOT)/rtl/dfy.f))
export SDC_FILE = $(DFY_ROOT)/syn/constraint.sdc

# Units run behind flat-port wrappers. The top at 16 echo and 8 FFE taps is only synthesized,
# for the gate-level test, because it is too large to route here.
ifeq ($(DFY_UNIT),top)
export DESIGN_NAME = dfy_top
export VERILOG_TOP_PARAMS = EC_TAP_COUNT 16 FFE_TAP_COUNT 8
else
export DESIGN_NAME = dfy_pnr_$(DFY_UNIT)
export VERILOG_FILES += $(wildcard $(DFY_ROOT)/syn/dfy_pnr_*_ports.sv) \
  $(DFY_ROOT)/syn/dfy_pnr_$(DFY_UNIT).sv
endif

# The whole echo canceller is 66k cells. Four taps keep the full logic of a tap (chain stage and
# coefficient bank), the whole tail section and the slip correction at the output. The whole FFE is
# 30.4k cells in this flow's synthesis, and the first iteration of its detailed routing was on course
# for more than half an hour on four cores. Eight taps keep the full logic of a tap (filter stage and
# coefficient adaptation).
ifeq ($(DFY_UNIT),echo_canceller)
export VERILOG_TOP_PARAMS = TAPS 4
endif
ifeq ($(DFY_UNIT),ffe)
export VERILOG_TOP_PARAMS = TAPS 8
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(DFY_ROOT)/syn/synth_map.tcl
export ABC_CLOCK_PERIOD_IN_PS = 14880
export CORNERS = slow fast

export CORE_UTILIZATION = 40
# The sequencer (1,283 port bits) and the register bank (1,892) would get about one pin per
# micrometre of die edge at 40 %, too dense for the router to reach. We lower their utilization
# so that each port bit gets about 2 um of edge.
ifeq ($(DFY_UNIT),sequencer)
export CORE_UTILIZATION = 20
endif
ifeq ($(DFY_UNIT),apb_regs)
export CORE_UTILIZATION = 15
export PRE_CTS_TCL = $(DFY_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DFY_ROOT)/syn/hold_buffers.tcl
endif
export PLACE_DENSITY = 0.50
export HOLD_SLACK_MARGIN = 0.2

# In the echo canceller the loop and configuration ports reach every tap's adder, and a short path
# from the tap's own register meets them at the last gates before the flop. Hold repair put its
# delay cells there and cost these paths 1.2 ns once they were routed. A setup margin makes hold
# repair place them where setup slack is left, earlier on the short path.
ifeq ($(DFY_UNIT),echo_canceller)
export SETUP_SLACK_MARGIN = 1.0
endif
export TNS_END_PERCENT = 100

# Setup repair without buffering. Its rebuffer step chains up to 30 minimum-size buffers on one net
# (3.4 ns in the FFE after global routing), which the next timing update reports as a setup loss.
export SETUP_MOVE_SEQUENCE = unbuffer,sizeup,swap,clone,split

# Floorplan repair would size gates against fanout nets that only placement buffers, so we
# drop the synthesis buffers there instead and leave timing repair to placement
export REMOVE_ABC_BUFFERS = 1

# Reset exclusion before placement
export PRE_FLOORPLAN_TCL = $(DFY_ROOT)/syn/reset_paths_off.tcl
export POST_FLOORPLAN_TCL = $(DFY_ROOT)/syn/reset_paths_on.tcl
