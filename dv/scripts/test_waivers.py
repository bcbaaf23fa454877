#!/usr/bin/env python3
"""Known-issue waivers of run_test.py, tried on a listed test."""
import os
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
LISTED = "leak-slave-len15_con3"
CASES = [
    ("another check", f'echo "TEST {LISTED} FAIL: link_ok_falls 1, target 0"; exit 1', "FAIL"),
    ("stop without a verdict", "exit 134", "FAIL"),
    ("the listed figure", f'echo "TEST {LISTED} FAIL: erle_db 27.30, target >= 40 dB"; exit 1', "KNOWN"),
]


def main():
    wrong = []
    with tempfile.TemporaryDirectory() as logs:
        # Keep these runs out of the suite's logs and coverage folders
        environment = {key: value for key, value in os.environ.items() if key != "DFY_COVERAGE_DIR"}
        environment["DFY_LOG_DIR"] = logs
        for case, script, expected in CASES:
            run = subprocess.run([sys.executable, str(ROOT / "dv" / "scripts" / "run_test.py"), LISTED, "--",
                                  "bash", "-c", script], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True, env=environment)
            found = re.findall(rf"^RESULT {re.escape(LISTED)} (\w+)", run.stdout, re.M)
            verdict = found[0] if len(found) == 1 else "none"
            good = verdict == expected and (run.returncode == 0) == (expected == "KNOWN")
            print(f"  {case}: {verdict}, status {run.returncode}, expected {expected}")
            if not good:
                wrong.append(case)
    if wrong:
        print(f"TEST run_test-waivers FAIL: {', '.join(wrong)}")
        return 1
    print("TEST run_test-waivers PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
