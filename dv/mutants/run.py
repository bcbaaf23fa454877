#!/usr/bin/env python3
"""Apply each mutant of the enabled units to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
# Signals that come from outside the run (hang-up, interrupt, kill, terminate), as Python and as a shell
# wrapper report them
OUTSIDE_SIGNALS = ("-1", "-2", "-9", "-15", "129", "130", "137", "143")


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_one(row, timeout, reuse):
    copy = WORK / row["id"]
    if copy.exists() and not reuse:
        shutil.rmtree(copy)
    if not copy.exists():
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = copy / row["file"]
        lines = target.read_text().splitlines(keepends=True)
        # Edits above a drawn line move it, so the nearest line with the same text is taken
        drawn = int(row["line"]) - 1
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            shutil.rmtree(copy)
            return row, "LINE-GONE", "the table's old text is no longer in the file"
        index = min(matches, key=lambda i: abs(i - drawn))
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
    elif not any(text.strip() == row["new"] for text in (copy / row["file"]).read_text().splitlines()):
        return row, "NO-VERDICT", "the kept copy does not hold the mutant"
    try:
        result = subprocess.run(["make", "--no-print-directory", row["test"], "JOBS=2"], cwd=copy,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", f"no verdict within {timeout} s"
    (copy / "mutant.log").write_text(result.stdout)
    if result.returncode == 0:
        return row, "SURVIVED", ""

    # Only a test's own failure is a kill, never a build error or a run stopped from outside
    failed = re.findall(r"^RESULT (\S+) FAIL", result.stdout, re.M)
    stopped = [name for name, code in re.findall(r"^TEST (\S+) FAIL: no verdict line, exit code (-?\d+)",
                                                 result.stdout, re.M) if code in OUTSIDE_SIGNALS]
    if str(result.returncode) in OUTSIDE_SIGNALS or (failed and set(failed) <= set(stopped)):
        return row, "NO-VERDICT", "the run was stopped by a signal from outside"
    if not failed:
        return row, "NO-BUILD", "make failed before any test failed"
    return row, "KILLED", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="comma-separated units whose mutants run")
    parser.add_argument("--waived", default="", help="comma-separated mutant ids waived in the table's doc")
    parser.add_argument("--equivalent", default="",
                        help="comma-separated ID:MODULE pairs proved equivalent by equiv.sh")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=2400)
    parser.add_argument("--ids", default="", help="comma-separated mutant ids, all rows of the units if empty")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a copy that already holds its mutant, so make rebuilds only what changed")
    args = parser.parse_args()
    enabled = set(args.units.split(","))
    waived = set(filter(None, args.waived.split(",")))
    equivalent = dict(pair.split(":") for pair in filter(None, args.equivalent.split(",")))
    ids = set(filter(None, args.ids.split(",")))
    rows = [row for row in load_rows() if row["unit"] in enabled and (not ids or row["id"] in ids)]
    if not rows:
        sys.exit("mutants: no rows for the enabled units")
    WORK.mkdir(parents=True, exist_ok=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, args.timeout, args.reuse), rows):
            if verdict == "SURVIVED" and row["id"] in equivalent:
                proof = subprocess.run(["bash", str(ROOT / "dv" / "mutants" / "equiv.sh"), row["id"],
                                        equivalent[row["id"]], str(WORK / row["id"] / row["file"])],
                                       cwd=ROOT)
                verdict = "EQUIVALENT" if proof.returncode == 0 else "SURVIVED"
            if verdict == "SURVIVED" and row["id"] in waived:
                verdict = "WAIVED"
            print(f"MUTANT {row['id']} {row['unit']} {row['test']} {verdict} {note}".rstrip())
            bad += verdict not in ("KILLED", "EQUIVALENT", "WAIVED")
    print(f"mutants: {len(rows) - bad} of {len(rows)} killed, proved equivalent or waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
