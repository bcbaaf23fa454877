#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL, and the test plan's cover points."""
import fnmatch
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


def plan_cover_points():
    """Names and name patterns in the first column of the test plan's cover point tables."""
    plan = (ROOT / "doc" / "test_plan.rst").read_text()
    if "\nCover points\n" not in plan:
        sys.exit("coverage: the test plan has no section Cover points")
    section = plan.split("\nCover points\n", 1)[1]
    section = re.split(r"\n[^\n]+\n-{3,}\n", section, maxsplit=1)[0]

    # First cells of every list-table whose header reads "Cover point", continuation lines included
    tables, rows, cell = [], None, None
    for line in section.splitlines():
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and line.startswith("   * - "):
            cell = [line[7:]]
            rows.append(cell)
        elif rows is not None and line.startswith("     - "):
            cell = None
        elif cell is not None and line.startswith("       "):
            cell.append(line.strip())
    patterns = []
    for rows in tables:
        if rows and rows[0] == ["Cover point"]:
            for first in rows[1:]:
                patterns += re.findall(r"``([\w*]+)``", " ".join(first))
    if not patterns:
        sys.exit("coverage: no cover points found in the test plan")
    return patterns


def add_count(counts, reached_by, name, count, run):
    counts[name] = counts.get(name, 0) + count
    if count > 0:
        reached_by.setdefault(name, set()).add(run)


def read_cover_properties(runs, patterns, counts, reached_by):
    """Cover properties labelled c_<name>, summed over every run: all of the cover modules, and those of
    the checkers that the test plan names exactly."""
    files = sorted(runs.glob("*/coverage.dat"))
    if not files:
        sys.exit(f"coverage: no coverage.dat under {runs}")
    design = set()
    for data in files:
        for number, record in enumerate(data.read_text(errors="replace").splitlines(), 1):
            if not record.startswith("C '"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", record)
            if not match:
                sys.exit(f"coverage: cannot parse {data} line {number}")
            fields = dict(f.split("\x02", 1) for f in match.group(1).split("\x01") if "\x02" in f)
            module = fields.get("page", "").removeprefix("v_user/")
            label = fields.get("o", "")
            if fields.get("t") != "user" or not label.startswith("c_"):
                continue
            name = label[2:]
            if re.fullmatch(r"dfy_\w+_cov", module):
                design.add(name)
            elif not (re.fullmatch(r"dfy_\w+_chk", module) and name in patterns):
                continue
            add_count(counts, reached_by, name, int(match.group(2)), data.parent.name)
    return design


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

    # Cover points of the test plan: testbench counts in every summary.txt, cover properties in the
    # coverage data of every run
    summaries = pathlib.Path(sys.argv[2])
    runs = pathlib.Path(sys.argv[3]) if len(sys.argv) > 3 else summaries.parent / "run"
    patterns = plan_cover_points()
    counts, reached_by = {}, {}
    for summary in sorted(summaries.glob("*/summary.txt")):
        for entry in summary.read_text().splitlines():
            key, _, value = entry.partition(" ")
            if key.startswith("cover_"):
                if not value.strip().isdigit():
                    sys.exit(f"coverage: cannot parse {summary}: {entry}")
                add_count(counts, reached_by, key[6:], int(value), summary.parent.name)
    design = read_cover_properties(runs, patterns, counts, reached_by)

    unmatched = [p for p in patterns if not any(fnmatch.fnmatchcase(n, p) for n in counts)]
    if unmatched:
        sys.exit(f"coverage: no data for the cover points {', '.join(unmatched)}")
    unlisted = sorted(n for n in design if not any(fnmatch.fnmatchcase(n, p) for p in patterns))
    if unlisted:
        sys.exit(f"coverage: cover properties missing from the test plan: {', '.join(unlisted)}")
    planned = sorted(n for n in counts if any(fnmatch.fnmatchcase(n, p) for p in patterns))
    for name in planned:
        tests = ", ".join(sorted(reached_by.get(name, set()))[:3])
        print(f"  cover point {name:34s} {counts[name]:10d}  {tests}")
    unmet = [name for name in planned if counts[name] == 0]
    print(f"cover points reached {len(planned) - len(unmet)} of {len(planned)}")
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
