#!/usr/bin/env python3
"""Apply each mutant of the enabled units to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def run_one(row, timeout):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    # Edits above a drawn line move it, so the nearest line with the same text is taken
    drawn = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return row, "LINE-GONE", "the table's old text is no longer in the file"
    index = min(matches, key=lambda i: abs(i - drawn))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    try:
        result = subprocess.run(["make", "--no-print-directory", row["test"], "JOBS=2"], cwd=copy,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", f"no verdict within {timeout} s"
    (copy / "mutant.log").write_text(result.stdout)
    if "%Error" in result.stdout and "TEST " not in result.stdout:
        return row, "NO-BUILD", "the mutated design does not build"
    verdict = "KILLED" if result.returncode != 0 else "SURVIVED"
    return row, verdict, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="comma-separated units whose mutants run")
    parser.add_argument("--waived", default="", help="comma-separated mutant ids waived in the table's doc")
    parser.add_argument("--equivalent", default="",
                        help="comma-separated ID:MODULE pairs proved equivalent by equiv.sh")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    enabled = set(args.units.split(","))
    waived = set(filter(None, args.waived.split(",")))
    equivalent = dict(pair.split(":") for pair in filter(None, args.equivalent.split(",")))
    rows = [row for row in load_rows() if row["unit"] in enabled]
    if not rows:
        sys.exit("mutants: no rows for the enabled units")
    WORK.mkdir(parents=True, exist_ok=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, args.timeout), rows):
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
