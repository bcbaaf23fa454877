#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design: equiv.sh ID MODULE MUTATED_FILE
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
module=$2
mutant=$3
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' dv/mutants/mutants.tsv)
work=build/mutants/equiv-$id
mkdir -p "$work"
cp "$mutant" "$work/mutant.sv"
TMPDIR=/tmp yosys -q -l "$work/equiv.log" -p "
  read_slang --top $module rtl/dfy_pkg.sv $file; proc; flatten; opt_clean; rename $module gold; design -stash gold
  read_slang --top $module rtl/dfy_pkg.sv $work/mutant.sv; proc; flatten; opt_clean; rename $module gate; design -stash gate
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
  equiv_make gold gate equiv; hierarchy -top equiv; equiv_simple -seq 2; equiv_induct; equiv_status -assert"
grep -q "Equivalence successfully proven" "$work/equiv.log"
echo "MUTANT $id equivalent to the design"
