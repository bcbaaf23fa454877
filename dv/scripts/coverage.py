#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL from a merged Verilator coverage file."""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 90.0
EXCLUDE = ROOT / "dv" / "coverage_exclusions.txt"
KNOWN = ROOT / "doc" / "known_issues.rst"


def shipped_files():
    files = set()
    for line in (ROOT / "rtl" / "dfy.f").read_text().splitlines():
        line = line.split("#")[0].strip()
        # The package, the interfaces and the top hold no statements of their own
        if line and not line.startswith("rtl/if/") and line not in ("rtl/dfy_pkg.sv", "rtl/dfy_top.sv"):
            files.add(line)
    return files


def exclusions():
    ranges = []
    for number, line in enumerate(EXCLUDE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)-(\d+)\s+(\S.*)$", line)
        if not match:
            sys.exit(f"coverage: cannot parse {EXCLUDE.name} line {number}: {line}")
        ranges.append((match.group(1), int(match.group(2)), int(match.group(3))))
    return ranges


def main():
    files = shipped_files()
    excluded = exclusions()
    lines, branches = {}, {}
    current = None
    for record in pathlib.Path(sys.argv[1]).read_text().splitlines():
        if record.startswith("SF:"):
            path = pathlib.Path(record[3:])
            current = str(path.resolve().relative_to(ROOT)) if path.is_absolute() else str(path)
        elif current in files and record.startswith("DA:"):
            number, hits = map(int, record[3:].split(",")[:2])
            key = (current, number)
            lines[key] = lines.get(key, 0) + hits
        elif current in files and record.startswith("BRDA:"):
            number, block, branch, taken = record[5:].split(",")
            key = (current, int(number), block, branch)
            branches[key] = branches.get(key, 0) + (0 if taken == "-" else int(taken))

    def kept(key):
        return not any(key[0] == f and lo <= key[1] <= hi for f, lo, hi in excluded)

    # A file of instances and continuous assignments has no coverage points of its own
    procedural = re.compile(r"\balways(_ff|_comb|_latch)?\b")
    missing = {f for f in files - {key[0] for key in lines} if procedural.search((ROOT / f).read_text())}
    if missing:
        sys.exit(f"coverage: no data for {', '.join(sorted(missing))}")
    line_keys = [k for k in lines if kept(k)]
    branch_keys = [k for k in branches if kept(k)]
    line_pct = 100.0 * sum(lines[k] > 0 for k in line_keys) / len(line_keys)
    branch_pct = 100.0 * sum(branches[k] > 0 for k in branch_keys) / len(branch_keys)

    for name in sorted(files):
        file_lines = [k for k in line_keys if k[0] == name]
        hit = sum(lines[k] > 0 for k in file_lines)
        print(f"  {name:36s} lines {hit:5d}/{len(file_lines):5d}")
    print(f"line coverage   {line_pct:6.2f} %   target {TARGET:.0f} %")
    print(f"branch coverage {branch_pct:6.2f} %   target {TARGET:.0f} %")
    met = line_pct >= TARGET and branch_pct >= TARGET

    # Cover points of the test plan, counted by the testbench into every summary.txt
    plan = (ROOT / "doc" / "test_plan.rst").read_text()
    section = plan.split("\nCover points\n", 1)[1].split("\n\n\n", 1)[0]
    points = re.findall(r"``(\w+)``", "\n".join(l for l in section.splitlines() if l.startswith("   * - ")))
    if not points:
        sys.exit("coverage: no cover points found in the test plan")
    counts = dict.fromkeys(points, 0)
    for summary in pathlib.Path(sys.argv[2]).glob("*/summary.txt"):
        for entry in summary.read_text().splitlines():
            key, _, value = entry.partition(" ")
            if key.startswith("cover_") and key[6:] in counts:
                counts[key[6:]] += int(value)
    for name, count in counts.items():
        print(f"  cover point {name:20s} {count:8d}")
    unmet = [name for name, count in counts.items() if count == 0]
    if unmet:
        print(f"cover points never reached: {', '.join(unmet)}")
        met = False
    listed = "``target:coverage``" in KNOWN.read_text()
    if met and listed:
        print("coverage: target met but still listed in doc/known_issues.rst, remove the entry")
        return 1
    if not met and listed:
        print("coverage: below target, listed in doc/known_issues.rst")
        return 0
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
