#!/usr/bin/env python3
"""Count the RESULT lines of a test log and print the closing line."""
import re
import sys

text = open(sys.argv[1]).read()
make_status = int(sys.argv[2]) if len(sys.argv) > 2 else 0
results = re.findall(r"^RESULT (\S+) (PASS|FAIL|KNOWN)", text, re.M)
if not results:
    sys.exit("summary: no test results found")
passed = sum(1 for _, v in results if v == "PASS")
failed = sum(1 for _, v in results if v == "FAIL")
known = sum(1 for _, v in results if v == "KNOWN")
for name, verdict in results:
    if verdict != "PASS":
        print(f"  {verdict:5s} {name}")
if make_status and not failed:
    print(f"a test recipe failed outside its checks (make exit {make_status}), see the log above")
    failed = 1
cpu = [(float(seconds), name) for name, seconds in re.findall(r"^CPU (\S+) ([\d.]+) s$", text, re.M)]
if cpu:
    print(f"CPU time of the test runs: {sum(s for s, _ in cpu) / 60:.1f} core-minutes, the longest:")
    for seconds, name in sorted(cpu, reverse=True)[:12]:
        print(f"  {seconds:7.1f} s {name}")
if known:
    print(f"{known} known failures are listed in doc/known_issues.rst and counted as skipped")
print(f"{passed} passed, {failed} failed, {known} skipped")
sys.exit(1 if failed else 0)
