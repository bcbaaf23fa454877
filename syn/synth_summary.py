"""Summary of make synth: cells, flops, cells per unit and worst slacks."""

import json
import re
import sys
from pathlib import Path

UNITS = [
    "dfy_frontend",
    "dfy_echo_canceller",
    "dfy_ffe",
    "dfy_dfe_slicer",
    "dfy_timing_recovery",
    "dfy_sequencer",
    "dfy_apb_regs",
]
SLACKS = ["setup_slack_slow", "setup_tns_slow", "hold_slack_fast", "hold_tns_fast"]
FLOP = re.compile(r"sg13g2_(s?df|dl)")


def fail(message):
    print(f"synth: FAIL: {message}")
    sys.exit(1)


def main():
    out = Path(sys.argv[1])
    for name in ["repair.log", "cells_by_unit.json", "cells.json", "slack.rpt", "setup_slow.rpt", "hold_fast.rpt"]:
        if not (out / name).is_file() or (out / name).stat().st_size == 0:
            fail(f"{name} missing or empty")

    flat = json.loads((out / "cells.json").read_text())["design"]
    cells = int(flat["num_cells"])
    flops = sum(int(v) for k, v in flat["num_cells_by_type"].items() if FLOP.match(k))
    print(f"cells {cells}, flops {flops}, area {float(flat['area']):.0f} um2")
    buffers = re.search(r"Inserted (\d+) buffers", (out / "repair.log").read_text())
    print(f"buffers added by the pre-placement repair {buffers.group(1) if buffers else 0}")

    modules = json.loads((out / "cells_by_unit.json").read_text())["modules"]
    for unit in UNITS:
        found = [v for k, v in modules.items() if k.lstrip("\\").split("$")[0] == unit]
        if len(found) != 1:
            fail(f"no hierarchical statistics for {unit}")
        unit_cells = int(found[0]["num_cells"]["count"])
        unit_flops = sum(
            int(v["count"]) for k, v in found[0]["num_cells_by_type"].items() if FLOP.match(k)
        )
        print(f"  {unit:<22} {unit_cells:>7} cells {unit_flops:>6} flops")

    values = dict(line.split() for line in (out / "slack.rpt").read_text().splitlines() if line)
    for key in SLACKS:
        if key not in values:
            fail(f"{key} missing from slack.rpt")
    for report in ["setup_slow.rpt", "hold_fast.rpt"]:
        if "slack" not in (out / report).read_text():
            fail(f"{report} holds no path")
    print(f"worst setup slack (slow) {values['setup_slack_slow']} ns, TNS {values['setup_tns_slow']} ns")
    print(f"worst hold slack (fast)  {values['hold_slack_fast']} ns, TNS {values['hold_tns_fast']} ns")


if __name__ == "__main__":
    main()
