#!/usr/bin/env bash
# Full-size synthesis for IHP SG13G2 and static timing at the slow and fast corners
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/synth}" && cd "${1:-$root/build/synth}" && pwd)
lib_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
export SLOW_LIB=$lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib
export FAST_LIB=$lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
export SYNTH_OUT=$out TMPDIR=/tmp TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && TERM=xterm
sources=$(sed -e 's/#.*//' "$root/rtl/dfy.f" | sed -e "s|^rtl/|$root/rtl/|" | tr '\n' ' ')

# Top parameters, for example SYNTH_PARAMS="EC_TAP_COUNT=16 FFE_TAP_COUNT=8" for the reduced top
params=""
for param in ${SYNTH_PARAMS:-}; do params+=" -G $param"; done
rm -f "$out"/*.json "$out"/*.rpt "$out"/*.v

# Synthesis, unit statistics taken before flattening
yosys -q -l "$out/synth.log" -p "
  read_liberty -lib $SLOW_LIB
  read_slang --keep-hierarchy --top dfy_top$params $sources
  synth -top dfy_top -noabc
  dfflibmap -liberty $SLOW_LIB
  abc -liberty $SLOW_LIB -D 14880
  hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  opt_clean -purge
  tee -q -o $out/cells_by_unit.json stat -liberty $SLOW_LIB -hierarchy -json
  flatten
  delete t:\$scopeinfo
  opt_clean
  rename -wire -suffix _reg t:sg13g2_df*
  check -assert
  select -assert-none t:\$*
  tee -q -o $out/cells.json stat -liberty $SLOW_LIB -json
  write_verilog -noattr $out/dfy_top_netlist.v
"

openroad -no_init -no_splash -exit "$root/syn/repair.tcl" > "$out/repair.log" 2>&1
sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1
if grep -E "^(Error|Warning)" "$out/sta.log"; then exit 1; fi
python3 "$root/syn/synth_summary.py" "$out"
