#!/usr/bin/env python3
"""Self-check of the model's step rounding against the scalers of the loop documents."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from dfy_chain import loop_step, step_offset  # noqa: E402
from dfy_loops import STEP_PRESCALE, SYMMETRIC_STEP  # noqa: E402

SHIFTS = range(32)
ERROR_SPAN = 1 << 12
RESIDUE_BITS = 12
# The offset loop runs the shared scaler in its integer format
OFFSET_PRESCALE = 10


def half_up_step(value, shift, prescale):
    """Scaler of the echo taps and the DFE: value 2^(K-s) rounded half up."""
    if shift == 0:
        return value << prescale
    return ((value << prescale) + (1 << (shift - 1))) >> shift


def check_loop(name, prescale, symmetric, misses):
    positive = list(range(1, ERROR_SPAN + 1))
    errors = [-value for value in positive] + [0] + positive
    scaler = loop_step if symmetric else half_up_step
    for shift in SHIFTS:
        where = f"{name} (K = {prescale}) at shift {shift}"
        offset = step_offset(shift, prescale, symmetric)

        # Shared scaler: odd in its input, so a zero-mean symmetric error gives a zero-mean step
        if symmetric:
            total = sum(loop_step(error, shift, prescale) for error in errors)
            if total != 0:
                misses.append(f"{where}: steps of a symmetric error sum to {total}")
            odd = [value for value in positive
                   if loop_step(-value, shift, prescale) != -loop_step(value, shift, prescale)]
            if odd:
                misses.append(f"{where}: the step of -e is not minus the step of e for e = {odd[0]}")
            model = sum(error + offset for error in errors)
            if model != 0:
                misses.append(f"{where}: model steps of a symmetric error sum to {model}")

        # Over whole sets of residues the model's mean c is the scaler's mean exactly
        if prescale < shift <= prescale + RESIDUE_BITS:
            grid = 1 << (shift - prescale)
            span = range(-2 * grid, 2 * grid)
            scaled = sum(scaler(error, shift, prescale) for error in span) * grid
            expected = sum(error + offset for error in span)
            if scaled != expected:
                misses.append(f"{where}: scaler mean {scaled / len(span)} against the model's "
                              f"{expected / len(span)} error LSB")

    # A half LSB of the shared scaler rounds away from zero
    if symmetric:
        shift = prescale + 1
        if loop_step(1, shift, prescale) != 1 or loop_step(-1, shift, prescale) != -1:
            misses.append(f"{name}: a half LSB gives {loop_step(1, shift, prescale)} and "
                          f"{loop_step(-1, shift, prescale)}, not +1 and -1")


def main():
    misses = []
    loops = [(name, STEP_PRESCALE[name], SYMMETRIC_STEP[name]) for name in sorted(STEP_PRESCALE)]
    loops.append(("offset", OFFSET_PRESCALE, True))
    for name, prescale, symmetric in loops:
        check_loop(name, prescale, symmetric, misses)
    for miss in misses:
        print(f"  MISS {miss}")
    shared = ", ".join(name for name, _, symmetric in loops if symmetric)
    if misses:
        print(f"TEST model_step_rounding FAIL: {len(misses)} miss(es)")
        return 1
    print(f"TEST model_step_rounding PASS: zero-mean step for a symmetric error at shifts {SHIFTS.start} to "
          f"{SHIFTS.stop - 1} ({shared}), and the model's rounding mean equals each scaler's")
    return 0


if __name__ == "__main__":
    sys.exit(main())
