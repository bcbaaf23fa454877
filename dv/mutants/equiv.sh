#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the design: equiv.sh ID MODULE MUTATED_FILE
# MODULE is the smallest module above the mutated line with flat ports, because the Yosys front end
# does not take interface ports at the top. A unit with interface ports has a flat wrapper in flat/
# or, for the units laid out alone, in syn/.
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
wrappers=$(ls dv/mutants/flat/*.sv syn/dfy_pnr_*.sv | tr '\n' ' ')
gold="$(grep -v '^#' rtl/dfy.f | tr '\n' ' ') $wrappers"
gate="$(grep -v '^#' rtl/dfy.f | sed "s|^$file\$|$work/mutant.sv|" | tr '\n' ' ') $wrappers"
grep -q "$work/mutant.sv" <<<"$gate" || { echo "MUTANT $id: $file is not in rtl/dfy.f" >&2; exit 1; }

# A mutant can change an internal signal that never reaches a port (a step of zero that is now
# applied, say). Such a signal stays unproven, so we leave it unmatched and try again: the proof then
# has to carry the difference to the ports. Only names below a submodule instance are unmatched,
# never a signal of MODULE itself, and fewer matches can only make the proof harder.
: >"$work/unmatched.txt"
for round in 1 2 3 4 5 6 7 8; do
  TMPDIR=/tmp yosys -q -l "$work/equiv.log" -p "
    read_slang --top $module $gold; proc; flatten; memory; opt_clean; rename $module gold; design -stash gold
    read_slang --top $module $gate; proc; flatten; memory; opt_clean; rename $module gate; design -stash gate
    design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
    equiv_make -blacklist $work/unmatched.txt gold gate equiv; hierarchy -top equiv
    equiv_struct; equiv_simple -seq 2; equiv_induct; equiv_status -assert" >/dev/null 2>&1 && break
  grep -q "Found [0-9]* unproven" "$work/equiv.log" || { echo "MUTANT $id: proof did not run" >&2; exit 1; }
  unproven=$(sed -n 's/^ *Unproven \$equiv [^ ]*: \\\([^ ]*\)_gold .*/\1/p' "$work/equiv.log" | sort -u)
  internal=$(grep '\.' <<<"$unproven" || true)
  fresh=$(grep -vxF -f "$work/unmatched.txt" <<<"$internal" || true)
  if [ -z "$internal" ] || [ "$internal" != "$unproven" ] || [ -z "$fresh" ]; then
    echo "MUTANT $id: unproven at $(tr '\n' ' ' <<<"$unproven")" >&2
    exit 1
  fi
  echo "$fresh" >>"$work/unmatched.txt"
done
grep -q "Equivalence successfully proven" "$work/equiv.log"
echo "MUTANT $id equivalent to the design$([ -s "$work/unmatched.txt" ] && echo ", unmatched: $(tr '\n' ' ' <"$work/unmatched.txt")")"
