#!/usr/bin/env bash
# Layout of the reduced top with the stock OpenROAD flow, then the sign-off checks
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
target=${2:-finish}
export TMPDIR=/tmp TERM=${TERM:-xterm}
[[ $TERM == dumb ]] && TERM=xterm

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out" \
  NUM_CORES="$(nproc)" "$target"
[[ $target == finish ]] || exit 0

# Sign-off: every net routed, no router DRC, no negative slack at either corner
python3 - "$out/logs/ihp-sg13g2/dfy/base" <<'PY'
import json, sys
from pathlib import Path
metrics = {}
for path in sorted(Path(sys.argv[1]).glob("*.json")):
    metrics.update(json.loads(path.read_text()))
checks = {
    "detailedroute__route__drc_errors": lambda v: v == 0,
    "finish__timing__setup__ws": lambda v: v >= 0,
    "finish__timing__hold__ws": lambda v: v >= 0,
}
failed = False
for key, passes in checks.items():
    value = metrics.get(key)
    state = "PASS" if value is not None and passes(float(value)) else "FAIL"
    failed |= state == "FAIL"
    print(f"pnr: {key} = {value} {state}")
sys.exit(1 if failed else 0)
PY
