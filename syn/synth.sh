#!/usr/bin/env bash
# Full-size synthesis for IHP SG13G2 and static timing at the slow and fast corners
set -euo pipefail
out=${1:-build/synth}
root=$(cd "$(dirname "$0")/.." && pwd)
lib_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
slow_lib=$lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib
fast_lib=$lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
sources=$(sed -e 's/#.*//' "$root/rtl/dfy.f" | sed -e "s|^rtl/|$root/rtl/|" | tr '\n' ' ')
mkdir -p "$out"
export TMPDIR=/tmp TERM=${TERM:-xterm}

yosys -q -l "$out/synth.log" -p "
  read_slang --top dfy_top $sources
  synth -top dfy_top
  dfflibmap -liberty $slow_lib
  abc -liberty $slow_lib -D 14880
  opt_clean
  tee -o $out/cells_by_unit.txt stat -liberty $slow_lib
  flatten
  opt_clean -purge
  hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
  tee -o $out/cells.txt stat -liberty $slow_lib
  write_verilog -noattr $out/dfy_top_netlist.v
"

sta -no_init -exit <(cat <<TCL
define_corners slow fast
read_liberty -corner slow $slow_lib
read_liberty -corner fast $fast_lib
read_verilog $out/dfy_top_netlist.v
link_design dfy_top
read_sdc $root/syn/constraint.sdc
# Reset nets are unbuffered before placement; make pnr times them after buffering
set_false_path -from [get_ports rst_n]
report_checks -path_delay max -corner slow -group_path_count 5 > $out/setup_slow.rpt
report_checks -path_delay min -corner fast -group_path_count 5 > $out/hold_fast.rpt
puts -nonewline "setup, slow corner: "
report_worst_slack -max -corner slow
puts -nonewline "hold, fast corner: "
report_worst_slack -min -corner fast
report_tns
TCL
) | tee "$out/sta.log"
grep -E "Chip area|Number of cells" "$out/cells.txt" | tail -2
