#!/usr/bin/env bash
# Gate-level datapath test of the reduced top (16 echo and 8 FFE taps)
# Usage: datapath.sh NETLIST OUT_DIR
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

fail() {
  echo "gls-datapath: FAIL $*"
  exit 1
}

[[ $# -eq 2 ]] || fail "usage: datapath.sh NETLIST OUT_DIR"
netlist=$(realpath -e "$1" 2> /dev/null) || fail "no netlist $1"
[[ -s $netlist ]] || fail "empty netlist $netlist"
mkdir -p "$2" || fail "cannot make $2"
out=$(cd "$2" && pwd)
for tool in verilator iverilog vvp python3 timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
cell_models=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
for model in sg13g2_stdcell.v sg13g2_udp.v; do
  [[ -s $cell_models/$model ]] || fail "no cell model $cell_models/$model"
done
export TMPDIR=/tmp

profile=$root/dv/tests/cases/profile_len05_con2.txt
symbols=2000
cd "$root" || fail "no $root"
rtl_sources=$(sed -e 's/#.*//' rtl/dfy.f rtl/chk/dfy_chk.f)
rm -f "$out"/trace.txt "$out"/*.log "$out"/replay.vvp

# Ideal coefficients of a master on a 5 m cable
python3 dv/model/dfy_model.py ideal --profile "$profile" --role master --out "$out/scenario.txt" \
  > "$out/model.log" 2>&1 || fail "model, see $out/model.log"

# RTL trace
# shellcheck disable=SC2086
verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ps/1fs -CFLAGS -O1 \
  --build-jobs "${JOBS:-2}" --top-module dfy_gls_trace_tb -Idv/tb dv/tb/dfy_tb.vlt dv/gls/dfy_gls.vlt \
  $rtl_sources dv/tb/dfy_tb_pkg.sv dv/tb/dfy_apb_bfm.sv dv/tb/dfy_line_model.sv dv/tb/dfy_phy_ctrl.sv \
  dv/gls/dfy_gls_trace_tb.sv --Mdir "$out/obj" -o Vtrace > "$out/verilator.log" 2>&1 ||
  fail "Verilator build, see $out/verilator.log"
timeout 600 "$out/obj/Vtrace" +profile="$profile" +scenario="$out/scenario.txt" +symbols=$symbols \
  +seed=1 +trace="$out/trace.txt" > "$out/trace.log" 2>&1
grep -q "^TEST gls_trace PASS" "$out/trace.log" || fail "RTL trace, see $out/trace.log"
grep "^gls_trace:" "$out/trace.log"

# Netlist replay
iverilog -g2012 -gno-specify -o "$out/replay.vvp" rtl/dfy_pkg.sv dv/gls/dfy_gls_replay_tb.sv \
  "$netlist" "$cell_models/sg13g2_stdcell.v" "$cell_models/sg13g2_udp.v" > "$out/iverilog.log" 2>&1 ||
  fail "Icarus compile, see $out/iverilog.log"
TIMEFORMAT="gls-datapath: netlist replay took %0R s, %0U s CPU"
{ time timeout 3600 vvp -n "$out/replay.vvp" +trace="$out/trace.txt" +min_cycles=$symbols \
  > "$out/replay.log" 2>&1; } 2>&1
verdict=$(grep -m 1 "^replay: " "$out/replay.log") || fail "no verdict in $out/replay.log"
[[ $verdict == "replay: PASS"* ]] || fail "${verdict#replay: FAIL }"
echo "gls-datapath: PASS (${verdict#replay: PASS, })"
