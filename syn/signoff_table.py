#!/usr/bin/env python3
"""Sign-off figures of the routed units, one table row each, from the results of syn/pnr.sh."""
import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
FIGURES = ("setup_slow", "setup_fast", "hold_slow", "hold_fast", "unrouted_nets", "cells",
           "area_um2", "core_um2", "utilization", "clock_pins") + tuple(
               f"insertion_{kind}_{corner}" for corner in CORNERS for kind in ("min", "mean", "max"))
SLACKS = ("setup_slow", "setup_fast", "hold_slow", "hold_fast")
CONSTRAINTS = Path(__file__).resolve().parent / "constraint.sdc"


def read_signoff(log: Path) -> dict:
    figures = {}
    for line in log.read_text().splitlines():
        if not line.startswith("signoff"):
            continue
        match = re.fullmatch(r"signoff (\w+) (\S+)", line)
        if not match:
            raise ValueError(f"unparsed line: {line}")
        value = float(match.group(2))
        if not math.isfinite(value):
            raise ValueError(f"no finite value: {line}")
        figures[match.group(1)] = value
    missing = [key for key in FIGURES if key not in figures]
    if missing:
        raise ValueError(f"missing in {log.name}: {' '.join(missing)}")
    return figures


def read_drc(logs: Path) -> float:
    route = logs / "5_2_route.json"
    metrics = json.loads(route.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise ValueError(f"no DRC count in {route.name}")
    return float(metrics["detailedroute__route__drc_errors"])


def sdc_figure(name: str) -> float:
    match = re.search(rf"^set {name} (\S+)\s*$", CONSTRAINTS.read_text(), re.M)
    if not match:
        raise ValueError(f"no {name} in {CONSTRAINTS.name}")
    return float(match.group(1))


def hold_buffers(logs: Path) -> int:
    """Hold buffers from the repair after clock-tree synthesis and after global routing."""
    metrics = json.loads((logs / "4_1_cts.json").read_text())
    key = "cts__design__instance__count__hold_buffer"
    if key not in metrics:
        raise ValueError("no hold buffer count in 4_1_cts.json")
    count = int(metrics[key])

    # Global routing has its own repair unless SKIP_INCREMENTAL_REPAIR is set
    metrics = json.loads((logs / "5_1_grt.json").read_text())
    key = "globalroute__design__instance__count__hold_buffer"
    if key in metrics:
        count += int(metrics[key])
    elif "Repair setup and hold violations" in (logs / "5_1_grt.log").read_text():
        raise ValueError("no hold buffer count in 5_1_grt.json")
    return count


def port_bits(netlist: Path, module: str) -> set:
    """Every bit of every port but the clock, from the routed netlist."""
    text = netlist.read_text()
    body = text[text.index(f"module {module}"):]
    body = body[:body.index("endmodule")]
    bits = set()
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", body, re.M):
        if name == "clk":
            continue
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits.update((direction, f"{name}[{bit}]") for bit in range(low, high + 1))
        else:
            bits.add((direction, name))
    if not bits:
        raise ValueError(f"no ports of {module} in {netlist.name}")
    return bits


def ports_without_delays(sdc: Path, bits: set) -> list:
    """Ports that lack a separate minimum or maximum delay in the final constraints."""
    found = set()
    for kind, corner, port in re.findall(
            r"^set_(input|output)_delay .*?-(min|max) .*?\[get_ports \{([^}]+)\}\]",
            sdc.read_text(), re.M):
        found.add((kind, corner, port))
    return sorted(name for direction, name in bits
                  if not {(direction, "min", name), (direction, "max", name)} <= found)


def gls_result(run_log: Path) -> str:
    if not run_log.exists():
        raise ValueError("no gate-level run log")
    return "passed" if re.search(r"^gls: PASS", run_log.read_text(), re.M) else "failed"


def main() -> int:
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = False
    insertion = {corner: sdc_figure(f"unit_insertion_delay_{corner}") for corner in CORNERS}
    margin = sdc_figure("unit_insertion_margin")
    print(f"Clock insertion delay in the unit port delays: {insertion['slow']:.2f} ns slow, "
          f"{insertion['fast']:.2f} ns fast, mean of each corner within {margin:.2f} ns")
    print("| Unit | Cells | Area, utilization | Setup slow, fast | Hold slow, fast | DRC, unrouted "
          "| Hold buffers | Insertion delay slow, fast (min, mean, max) "
          "| Ports without min and max delay | Reset check |")
    print("|---|---|---|---|---|---|---|---|---|---|")
    for unit in units:
        work = out / unit
        results = work / "results" / "ihp-sg13g2" / unit / "base"
        logs = work / "logs" / "ihp-sg13g2" / unit / "base"
        try:
            figures = read_signoff(work / "signoff.log")
            drc = read_drc(logs)
            buffers = hold_buffers(logs)
            bits = port_bits(results / "6_final.v", f"dfy_pnr_{unit}")
            bare = ports_without_delays(results / "6_final.sdc", bits)
            gls = gls_result(work / "gls" / "run.log")
        except (OSError, ValueError) as error:
            print(f"| {unit} | missing: {error} | | | | | | | | |")
            failed = True
            continue
        # Mean insertion delay at each corner, with half a unit of the log's last digit to spare
        off = [corner for corner in CORNERS
               if abs(figures[f"insertion_mean_{corner}"] - insertion[corner]) > margin + 5e-4]
        passes = (all(figures[key] >= 0 for key in SLACKS) and drc == 0
                  and figures["unrouted_nets"] == 0 and not bare and not off
                  and gls == "passed")
        failed |= not passes
        spread = "; ".join(
            f"{figures[f'insertion_min_{corner}']:.2f}, {figures[f'insertion_mean_{corner}']:.2f}, "
            f"{figures[f'insertion_max_{corner}']:.2f}" for corner in CORNERS)
        verdict = f", off at {' and '.join(off)}" if off else ""
        print(f"| {unit} | {figures['cells']:,.0f} | {figures['area_um2']:,.0f} um2, "
              f"{100 * figures['utilization']:.1f} % | {figures['setup_slow']:+.2f}, "
              f"{figures['setup_fast']:+.2f} ns | {figures['hold_slow']:+.2f}, "
              f"{figures['hold_fast']:+.2f} ns | {drc:.0f}, {figures['unrouted_nets']:.0f} "
              f"| {buffers:,} | {spread} ns{verdict} | {len(bare)} of {len(bits)} | {gls} |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
