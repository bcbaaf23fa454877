#!/usr/bin/env bash
# Unit-by-unit layout with the stock OpenROAD flow, sign-off of every routed unit, and the
# gate-level checks of the routed units and of the synthesized reduced top.
# Usage: pnr.sh [out_dir] [unit ...]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
shift $(($# > 0 ? 1 : 0))
units=("$@")
[[ ${#units[@]} -gt 0 ]] || units=(dfe_slicer timing_recovery frontend echo_canceller)
cores=${NUM_CORES:-3}
export TMPDIR=/tmp TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && TERM=xterm
cell_models=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
failed=()

# Gate-level run from X: name, netlist, testbench define
run_gls() {
  local gls=$out/$1/gls
  mkdir -p "$gls"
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

for unit in "${units[@]}"; do
  work=$out/$unit
  results=$work/results/ihp-sg13g2/$unit/base
  mkdir -p "$work"

  # Layout
  if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DFY_UNIT="$unit" \
    WORK_HOME="$work" NUM_CORES="$cores" finish > "$work/flow.log" 2>&1; then
    echo "pnr: $unit flow stopped, see $work/flow.log"
    failed+=("$unit")
    continue
  fi

  # Sign-off figures
  DFY_RESULTS=$results openroad -no_init -no_splash -exit "$root/syn/signoff.tcl" \
    > "$work/signoff.log" 2>&1 || echo "pnr: $unit sign-off script failed"
  if ! python3 - "$work/signoff.log" "$work/logs/ihp-sg13g2/$unit/base" "$unit" <<'PY'; then
import json, sys
from pathlib import Path

log, logs, unit = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
figures = {}
for line in log.read_text().splitlines():
    if line.startswith("signoff "):
        words = line.split()
        if len(words) != 3:
            sys.exit(f"pnr: {unit} unparsed line: {line}")
        figures[words[1]] = float(words[2])
metrics = {}
for path in sorted(logs.glob("*.json")):
    metrics.update(json.loads(path.read_text()))
if "detailedroute__route__drc_errors" in metrics:
    figures["drc_errors"] = float(metrics["detailedroute__route__drc_errors"])

checks = {
    "setup_slow": lambda v: v >= 0,
    "setup_fast": lambda v: v >= 0,
    "hold_slow": lambda v: v >= 0,
    "hold_fast": lambda v: v >= 0,
    "drc_errors": lambda v: v == 0,
    "unrouted_nets": lambda v: v == 0,
    "cells": lambda v: v > 0,
    "area_um2": lambda v: v > 0,
    "utilization": lambda v: 0 < v < 1,
}
failed = False
for key, passes in checks.items():
    value = figures.get(key)
    state = "PASS" if value is not None and passes(value) else "FAIL"
    failed |= state == "FAIL"
    print(f"pnr: {unit} {key} = {'missing' if value is None else f'{value:g}'} {state}")
sys.exit(1 if failed else 0)
PY
    failed+=("$unit")
  fi

  # Routed netlist from X through reset
  run_gls "$unit" "$results/6_final.v" "DFY_GLS_${unit^^}"
done

# Reduced top, synthesized only: reset from X and register reset values over APB
mkdir -p "$out/top"
if make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DFY_UNIT=top \
  WORK_HOME="$out/top" NUM_CORES="$cores" synth > "$out/top/flow.log" 2>&1; then
  run_gls top "$out/top/results/ihp-sg13g2/top/base/1_2_yosys.v" DFY_GLS_TOP
else
  echo "pnr: top synthesis stopped, see $out/top/flow.log"
  failed+=(top)
fi

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "pnr: failed: ${failed[*]}"
  exit 1
fi
echo "pnr: every unit routed and signed off"
