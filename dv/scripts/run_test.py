#!/usr/bin/env python3
"""Run one test command, keep its log and decide pass, fail or known failure."""
import os
import pathlib
import re
import resource
import subprocess
import sys
import textwrap

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "doc" / "known_issues.rst"
ENTRY_START = re.compile(r"^- ``test:([\w.-]+)``")
ENTRY = re.compile(r"^- ``test:([\w.-]+)``((?: ``check:[^`]+``)+) (\S.*)$")
CHECK = re.compile(r"``check:([^`]+)``")
NUMBER = r"[-+]?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?"

VERDICT = re.compile(r"^TEST (\S+) (PASS|FAIL):?\s*(.*)$")
MODEL_SUMMARY = re.compile(r"^([\w-]+): (?:all figures on target|(\d+) miss\(es\))$")
MODEL_MISS = re.compile(r"^  MISS (.*)$")
MODEL_CALL = re.compile(r"dfy_model\.py\s+([\w-]+)")
SIM_MESSAGE = re.compile(r"^(?:\[\S+\] )?%(Error|Fatal)\S*: (.*)$")
SIM_STOP = re.compile(r"^\S+: Verilog \$stop$")
SCRIPT_STOP = re.compile(r"^Traceback \(most recent call last\)|^\S+\.py: error: ")


def check_pattern(text):
    # '#' in a listed check stands for one number, so an entry holds while its figure moves
    parts = [re.escape(part) for part in text.split("#")]
    return re.compile(NUMBER.join(parts) + "$")


def known_failures():
    entries = {}
    lines = KNOWN.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        if not line.startswith("- ``test:"):
            continue
        start = ENTRY_START.match(line)
        if not start:
            sys.exit(f"run_test: cannot parse {KNOWN.name} line {number}: {line}")
        match = ENTRY.match(line)
        checks = CHECK.findall(match.group(2)) if match else []
        if not match or not all(re.search(r"[A-Za-z]", check) for check in checks):
            error = f"{KNOWN.name} line {number} is not in the form ``test:NAME`` ``check:TEXT`` REASON"
            entries[start.group(1)] = {"error": error}
            continue
        reason = [match.group(3)]
        for more in lines[number:]:
            if not more.startswith("  "):
                break
            reason.append(more.strip())
        entries[start.group(1)] = {"checks": checks, "reason": textwrap.shorten(" ".join(reason), 100)}
    return entries


def failed_checks(lines, name):
    """Failed checks by test, and what kept the run from ending normally."""
    checks = {}
    problems = []
    for index, line in enumerate(lines):
        verdict = VERDICT.match(line)
        if verdict and verdict.group(2) == "FAIL":
            # A test that misses several checks prints them on one line, parted by '; '
            reasons = [reason.strip() for reason in verdict.group(3).split("; ")]
            checks.setdefault(verdict.group(1), []).extend(reasons)
            continue
        summary = MODEL_SUMMARY.match(line)
        if summary and summary.group(2):
            count = int(summary.group(2))
            misses = [MODEL_MISS.match(text) for text in lines[index + 1:index + 1 + count]]
            if len(misses) < count or not all(misses):
                problems.append(f"{summary.group(1)} reported {count} misses but listed fewer")
            checks.setdefault(name, []).extend(f"{summary.group(1)}: {miss.group(1).strip()}"
                                               for miss in misses if miss)
            continue
        message = SIM_MESSAGE.match(line)
        if message:
            # The testbench's fail() prints its verdict and then calls $fatal, which ends in $stop
            before = lines[index - 1] if index > 0 else ""
            verdict = VERDICT.match(before)
            if message.group(1) == "Fatal" and verdict and verdict.group(2) == "FAIL":
                continue
            if SIM_STOP.match(message.group(2)) and SIM_MESSAGE.match(before):
                continue
            problems.append(f"simulator stopped: {line.strip()}")
        elif SCRIPT_STOP.match(line):
            problems.append(f"script stopped: {line.strip()}")
    return checks, problems


def waiver_result(entry, test, name, command, lines, returncode):
    """Reasons against KNOWN: an abnormal end, a missing verdict or a failed check the entry does not list."""
    if "error" in entry:
        return [entry["error"]]
    checks, notes = failed_checks(lines, name)
    if returncode not in (0, 1):
        notes.append(f"exit code {returncode}")
    verdicts = [match for match in map(VERDICT.match, lines) if match]
    if not any(verdict.group(1) == test for verdict in verdicts):
        notes.append("no verdict line")
    calls = MODEL_CALL.findall(" ".join(command))
    for call in sorted(set(calls)):
        closing = [line for line in lines if line.startswith(f"{call}: ") and MODEL_SUMMARY.match(line)]
        if len(closing) < calls.count(call):
            notes.append(f"model check {call} gave no verdict")

    patterns = [(check, check_pattern(check)) for check in entry["checks"]]
    failed = checks.get(test, [])
    for check in failed:
        if not any(pattern.match(check) for _, pattern in patterns):
            notes.append(f"check not listed: {check or '(no reason given)'}")
    for text, pattern in patterns:
        if not any(pattern.match(check) for check in failed):
            notes.append(f"listed check did not fail: {text}")
    return notes


def main():
    if len(sys.argv) < 4 or sys.argv[2] != "--":
        sys.exit("usage: run_test.py NAME -- COMMAND...")
    name, command = sys.argv[1], sys.argv[3:]
    log_dir = pathlib.Path(os.environ.get("DFY_LOG_DIR", ROOT / "build" / "logs"))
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
    sys.stdout.write(result.stdout)
    lines = result.stdout.splitlines()
    notes = []
    verdicts = [(match.group(1), match.group(2)) for match in map(VERDICT.match, lines) if match]
    if not verdicts:
        verdicts = [(name, "FAIL")]
        notes.append(f"TEST {name} FAIL: no verdict line, exit code {result.returncode}")
    elif result.returncode != 0 and all(v == "PASS" for _, v in verdicts):
        verdicts.append((name, "FAIL"))
        notes.append(f"TEST {name} FAIL: exit code {result.returncode} after passing checks")

    # A test whose simulation passed and whose model check failed has failed
    final = {}
    for test, verdict in verdicts:
        final[test] = "FAIL" if "FAIL" in (verdict, final.get(test)) else "PASS"
    results = []
    status = 0
    for test, verdict in final.items():
        if verdict == "PASS":
            if test in known:
                results.append(f"RESULT {test} PASS (listed as known issue, remove the entry)")
                status = 1
            else:
                results.append(f"RESULT {test} PASS")
            continue
        if test in known:
            reasons = waiver_result(known[test], test, name, command, lines, result.returncode)
            if not reasons:
                results.append(f"RESULT {test} KNOWN: {known[test]['reason']}")
                continue
            notes.extend(f"KNOWN {test} not granted: {reason}" for reason in reasons)
        results.append(f"RESULT {test} FAIL")
        status = 1

    (log_dir / f"{name}.log").write_text(result.stdout + "".join(f"{note}\n" for note in notes))
    for line in notes + [f"CPU {name} {cpu_seconds:.1f} s"] + results:
        print(line)
    return status


if __name__ == "__main__":
    sys.exit(main())
