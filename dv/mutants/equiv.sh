#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design: equiv.sh ID MODULE MUTATED_FILE
# MODULE is the smallest module above the mutated line with flat ports, because the Yosys front end
# does not take interface ports at the top (dfy_top for a unit with interface ports).
set -euo pipefail
cd "$(dirname "$0")/../.."
id=$1
module=$2
mutant=$3
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' dv/mutants/mutants.tsv)
work=build/mutants/equiv-$id
mkdir -p "$work"
cp "$mutant" "$work/mutant.sv"

# Design sources, and the same list with the mutated copy in place of its file
gold=$(grep -v '^#' rtl/dfy.f | tr '\n' ' ')
gate=$(grep -v '^#' rtl/dfy.f | sed "s|^$file\$|$work/mutant.sv|" | tr '\n' ' ')
grep -q "$work/mutant.sv" <<<"$gate" || { echo "MUTANT $id: $file is not in rtl/dfy.f" >&2; exit 1; }

TMPDIR=/tmp yosys -q -l "$work/equiv.log" -p "
  read_slang --top $module $gold; proc; flatten; memory; opt_clean; rename $module gold; design -stash gold
  read_slang --top $module $gate; proc; flatten; memory; opt_clean; rename $module gate; design -stash gate
  design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
  equiv_make gold gate equiv; hierarchy -top equiv; equiv_struct; equiv_simple -seq 2; equiv_induct; equiv_status -assert"
grep -q "Equivalence successfully proven" "$work/equiv.log"
echo "MUTANT $id equivalent to the design"
