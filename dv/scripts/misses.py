#!/usr/bin/env python3
"""List every missed figure of the tests in a make log, from each test's own log."""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
LOGS = ROOT / "build" / "logs"
MISS = re.compile(r"\bMISS(ED)?\b|^TEST \S+ FAIL|^\S+: \d+ miss\(es\)|^KNOWN \S+ not granted")


def main():
    text = pathlib.Path(sys.argv[1]).read_text()
    results = re.findall(r"^RESULT (\S+) (PASS|FAIL|KNOWN)", text, re.M)
    listed = 0
    for name, verdict in results:
        if verdict == "PASS":
            continue
        log = LOGS / f"{name}.log"
        lines = log.read_text().splitlines() if log.exists() else [f"no log {log.name}"]
        misses = [line.strip() for line in lines if MISS.search(line.strip())]
        print(f"{name} ({verdict}):")
        for line in misses or ["no figure marked MISS, see the log"]:
            print(f"    {line}")
        listed += 1
    print(f"misses: {listed} of {len(results)} tests")


if __name__ == "__main__":
    main()
