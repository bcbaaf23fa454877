#!/usr/bin/env python3
"""Self-check of the model's exact loop steps against the shared step scaler of every loop."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dfy_chain import loop_step  # noqa: E402
from dfy_loops import EC_TAIL_EXACT_SHIFT  # noqa: E402

SHIFTS = range(32)
ERROR_SPAN = 1 << 12
RESIDUE_BITS = 12
ERROR_MIN = -8192

# Pre-scale K of each loop's scaler, from the unit documents
STEP_PRESCALE = {
    "echo taps": 10,
    "tail gain": EC_TAIL_EXACT_SHIFT,
    "dfe": 6,
    "ffe": 13,
    "agc": 11,
    "wander": 10,
    "offset": 10,
}

# (loop, error, shift, step) examples that the unit documents give
DOCUMENT_STEPS = [
    ("echo taps", 12, 13, 2),
    ("echo taps", -12, 13, -2),
    ("echo taps", 3, 13, 0),
    ("echo taps", -8192, 24, -1),
    ("dfe", 2, 8, 1),
    ("dfe", -2, 8, -1),
    ("dfe", 1, 8, 0),
    ("dfe", -8192, 20, -1),
    ("tail gain", 128000, 20, 32000),
    ("tail gain", 128000, 27, 250),
    ("tail gain", -256, 27, -1),
    ("tail gain", 960, 9, 491520),
    ("wander", 3, 13, 0),
    ("wander", 4, 13, 1),
    ("wander", -4, 13, -1),
]

# Shift from which every 14-bit error gives a zero step, and the shift below it where only ERROR_MIN moves
ZERO_FROM = {"echo taps": 25, "dfe": 21}


def check_loop(name, prescale, misses):
    positive = list(range(1, ERROR_SPAN + 1))
    errors = [-value for value in positive] + [0] + positive
    for shift in SHIFTS:
        where = f"{name} (K = {prescale}) at shift {shift}"

        # Odd in its input, so a zero-mean symmetric error gives a zero-mean step
        total = sum(loop_step(error, shift, prescale) for error in errors)
        if total != 0:
            misses.append(f"{where}: steps of a symmetric error sum to {total}")
        odd = [value for value in positive if loop_step(-value, shift, prescale) != -loop_step(value, shift, prescale)]
        if odd:
            misses.append(f"{where}: the step of -e is not minus the step of e for e = {odd[0]}")

        # Exact up to the pre-scale, and above it no mean over whole sets of residues, as the model assumes
        if shift <= prescale:
            wrong = [error for error in errors if loop_step(error, shift, prescale) != error << (prescale - shift)]
            if wrong:
                misses.append(f"{where}: the step of e = {wrong[0]} is not exact")
        elif shift <= prescale + RESIDUE_BITS:
            grid = 1 << (shift - prescale)
            span = range(-2 * grid, 2 * grid)
            scaled = sum(loop_step(error, shift, prescale) for error in span) * grid
            if scaled != sum(span):
                misses.append(f"{where}: mean step {scaled / len(span)} against the model's exact "
                              f"{sum(span) / len(span)} error LSB")

    # A half LSB rounds away from zero
    shift = prescale + 1
    if loop_step(1, shift, prescale) != 1 or loop_step(-1, shift, prescale) != -1:
        misses.append(f"{name}: a half LSB gives {loop_step(1, shift, prescale)} and "
                      f"{loop_step(-1, shift, prescale)}, not +1 and -1")

    if name in ZERO_FROM:
        last = ZERO_FROM[name]
        moving = [error for error in range(ERROR_MIN, -ERROR_MIN) if loop_step(error, last, prescale)]
        if moving:
            misses.append(f"{name}: e = {moving[0]} moves at shift {last}")
        moving = [error for error in range(ERROR_MIN, -ERROR_MIN) if loop_step(error, last - 1, prescale)]
        if moving != [ERROR_MIN]:
            misses.append(f"{name}: at shift {last - 1} the errors {moving[:3]} move, not {ERROR_MIN} alone")


def main():
    misses = []
    for name, prescale in STEP_PRESCALE.items():
        check_loop(name, prescale, misses)
    for name, error, shift, expected in DOCUMENT_STEPS:
        step = loop_step(error, shift, STEP_PRESCALE[name])
        if step != expected:
            misses.append(f"{name}: e = {error} at shift {shift} gives {step}, the document gives {expected}")
    for miss in misses:
        print(f"  MISS {miss}")
    if misses:
        print(f"TEST model_step_rounding FAIL: {len(misses)} miss(es)")
        return 1
    print(f"TEST model_step_rounding PASS: {', '.join(STEP_PRESCALE)} round to nearest with a tie away from zero "
          f"at shifts {SHIFTS.start} to {SHIFTS.stop - 1}, with no mean for the model's exact steps, and the "
          f"{len(DOCUMENT_STEPS)} steps of the documents' examples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
