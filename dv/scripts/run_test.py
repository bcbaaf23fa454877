#!/usr/bin/env python3
"""Run one test command, keep its log and decide pass, fail or known failure."""
import os
import pathlib
import re
import resource
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "doc" / "known_issues.rst"
ENTRY = re.compile(r"^- ``test:([\w.-]+)``\s+(\S.*)$")


def known_failures():
    names = {}
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        if line.startswith("- ``test:"):
            match = ENTRY.match(line)
            if not match:
                sys.exit(f"run_test: cannot parse {KNOWN.name} line {number}: {line}")
            names[match.group(1)] = match.group(2)
    return names


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--":
        sys.exit("usage: run_test.py NAME -- COMMAND...")
    name, command = sys.argv[1], sys.argv[3:]
    log_dir = ROOT / "build" / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    known = known_failures()
    run_dir = ROOT
    coverage_dir = os.environ.get("DFY_COVERAGE_DIR")
    if coverage_dir:
        # Verilator writes coverage.dat into the working folder, so every run gets its own
        # folder whose entries link back to the tree
        run_dir = pathlib.Path(coverage_dir) / name
        run_dir.mkdir(parents=True, exist_ok=True)
        for entry in ROOT.iterdir():
            link = run_dir / entry.name
            if not link.exists():
                link.symlink_to(entry)
        # A run that stops before writing its data must not leave the data of an earlier run behind
        (run_dir / "coverage.dat").unlink(missing_ok=True)
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            cwd=run_dir)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu_seconds = usage.ru_utime + usage.ru_stime
    (log_dir / f"{name}.log").write_text(result.stdout)
    sys.stdout.write(result.stdout)
    verdicts = re.findall(r"^TEST (\S+) (PASS|FAIL)", result.stdout, re.M)
    if not verdicts:
        verdicts = [(name, "FAIL")]
        print(f"TEST {name} FAIL: no verdict line, exit code {result.returncode}")
    elif result.returncode != 0 and all(v == "PASS" for _, v in verdicts):
        verdicts.append((name, "FAIL"))
        print(f"TEST {name} FAIL: exit code {result.returncode} after passing checks")
    # A test whose simulation passed and whose model check failed has failed
    final = {}
    for test, verdict in verdicts:
        final[test] = "FAIL" if "FAIL" in (verdict, final.get(test)) else "PASS"
    print(f"CPU {name} {cpu_seconds:.1f} s")
    status = 0
    for test, verdict in final.items():
        if verdict == "PASS":
            if test in known:
                print(f"RESULT {test} PASS (listed as known issue, remove the entry)")
                status = 1
            else:
                print(f"RESULT {test} PASS")
        elif test in known:
            print(f"RESULT {test} KNOWN: {known[test]}")
        else:
            print(f"RESULT {test} FAIL")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
