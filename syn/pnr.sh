#!/usr/bin/env bash
# Unit-by-unit layout with the stock OpenROAD flow, sign-off of every routed unit, and the
# gate-level checks of the routed units and of the synthesized reduced top.
# Usage: pnr.sh [out_dir] [unit ...], where the unit top is the synthesized reduced top.
# PNR_REUSE=1 keeps a unit's finished layout in out_dir and runs only its checks again.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
shift $(($# > 0 ? 1 : 0))
units=("$@")
[[ ${#units[@]} -gt 0 ]] ||
  units=(dfe_slicer ffe echo_canceller frontend timing_recovery sequencer apb_regs top)
cores=${NUM_CORES:-3}
export TMPDIR=/tmp TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && TERM=xterm
cell_models=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
failed=()

# Gate-level run from X: name, netlist, testbench define
run_gls() {
  local gls=$out/$1/gls
  mkdir -p "$gls"
  rm -f "$gls/run.log"
  if iverilog -g2012 -gno-specify -D"$3" -o "$gls/tb.vvp" "$root/rtl/dfy_pkg.sv" \
    "$root/dv/gls/dfy_gls_tb.sv" "$2" "$cell_models/sg13g2_stdcell.v" \
    "$cell_models/sg13g2_udp.v" > "$gls/compile.log" 2>&1 &&
    vvp -n "$gls/tb.vvp" > "$gls/run.log" 2>&1 && grep -q "^gls: PASS" "$gls/run.log"; then
    echo "pnr: $1 gate-level reset check PASS"
  else
    echo "pnr: $1 gate-level reset check FAIL, see $gls"
    failed+=("$1")
  fi
}

# Layout, sign-off figures and reset check of one unit
run_unit() {
  local unit=$1
  local work=$out/$unit
  local results=$work/results/ihp-sg13g2/$unit/base
  mkdir -p "$work"

  if [[ ${PNR_REUSE:-0} == 1 && -f $results/6_final.odb ]]; then
    echo "pnr: $unit layout kept from $work"
  elif ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DFY_UNIT="$unit" \
    WORK_HOME="$work" NUM_CORES="$cores" finish > "$work/flow.log" 2>&1; then
    echo "pnr: $unit flow stopped, see $work/flow.log"
    failed+=("$unit")
    return
  fi

  DFY_RESULTS=$results openroad -no_init -no_splash -exit "$root/syn/signoff.tcl" \
    > "$work/signoff.log" 2>&1 || echo "pnr: $unit sign-off script failed"
  run_gls "$unit" "$results/6_final.v" "DFY_GLS_${unit^^}"
}

# Reduced top, synthesized only: reset from X, register reset values over APB and the datapath test
run_top() {
  local work=$out/top
  mkdir -p "$work"
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DFY_UNIT=top \
    WORK_HOME="$work" NUM_CORES="$cores" synth > "$work/flow.log" 2>&1; then
    echo "pnr: top synthesis stopped, see $work/flow.log"
    failed+=(top)
    return
  fi
  local top_netlist=$work/results/ihp-sg13g2/top/base/1_2_yosys.v
  run_gls top "$top_netlist" DFY_GLS_TOP
  if bash "$root/dv/gls/datapath.sh" "$top_netlist" "$work/gls_datapath"; then
    echo "pnr: top gate-level datapath test PASS"
  else
    echo "pnr: top gate-level datapath test FAIL, see $work/gls_datapath"
    failed+=(top_datapath)
  fi
}

for unit in "${units[@]}"; do
  if [[ $unit == top ]]; then
    run_top
  else
    run_unit "$unit"
  fi
done

# Sign-off table of every laid-out unit that was asked for
layout_units=()
for unit in "${units[@]}"; do
  [[ $unit == top ]] || layout_units+=("$unit")
done
if [[ ${#layout_units[@]} -gt 0 ]] &&
  ! python3 "$root/syn/signoff_table.py" "$out" "${layout_units[@]}"; then
  failed+=(signoff)
fi

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "pnr: failed: $(tr ' ' '\n' <<<"${failed[*]}" | sort -u | tr '\n' ' ')"
  exit 1
fi
echo "pnr: every unit asked for routed and signed off"
