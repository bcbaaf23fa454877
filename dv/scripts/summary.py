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
if known:
    print(f"{known} known failures are listed in doc/known_issues.rst and counted as skipped")
print(f"{passed} passed, {failed} failed, {known} skipped")
sys.exit(1 if failed else 0)
