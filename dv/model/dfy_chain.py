"""Double-precision receive chain with fixed coefficients."""

import pathlib
import re

import numpy as np
from scipy import signal

from dfy_channel import SAMPLE_PER_CODE

SAMPLE_LIMIT = 8192.0
ACC_LIMIT = 1 << 23
X_LIMIT = 512.0
Z_LIMIT = 8192.0


def round_half_up(values):
    return np.floor(values + 0.5)


def echo_estimate(scenario, tx_symbols):
    """est[m] = sum_k w_k s[m - bulk - k] in SAMPLE units."""
    taps = np.concatenate([np.zeros(scenario.bulk_delay), scenario.echo_sample_units()])
    return round_half_up(signal.lfilter(taps, 1, tx_symbols))


PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "dfy_pkg.sv"


def gear_rows(schedule, package=PACKAGE):
    """(shift, dwell) of gears 0 to 3 of one schedule from the package's default gear table."""
    lines = package.read_text().splitlines()
    for index, line in enumerate(lines):
        if line.strip().startswith(schedule + ":"):
            body = " ".join(lines[index : index + 7])
            rows = re.findall(r"gear\(5'd(\d+),\s*5'd\d+,\s*16'd(\d+)\)", body)[:4]
            if len(rows) == 4:
                return [(int(shift), int(dwell)) for shift, dwell in reversed(rows)]
    raise ValueError(f"no {schedule} row in {package}")


class OffsetLoop:
    """Offset accumulator in its own integer format: 10 fraction bits in SAMPLE units, 24 bits.

    The corrected sample 4 adc - ofs sits on a grid of four SAMPLE LSBs offset by ofs, so the mean that the
    step's rounding constant adds depends on the integer part of the offset. Only the exact arithmetic
    settles where the RTL does.
    """

    def __init__(self, shift, start=0.0):
        self.shift = shift
        self.accumulator = int(round(start * 1024))
        self.history = [0, 0]

    @property
    def offset(self):
        return self.accumulator >> 10

    def correct(self, sample, adapt=True):
        """Corrected sample of this clock; the update it drives shows two samples later."""
        if adapt:
            self.accumulator = min(max(self.accumulator + loop_step(self.history[0], self.shift, 10), -ACC_LIMIT),
                                   ACC_LIMIT - 1)
        value = min(max(int(sample) - self.offset, -int(SAMPLE_LIMIT)), int(SAMPLE_LIMIT) - 1)
        self.history = [self.history[1], value]
        return value


def loop_step(value, shift, prescale):
    """Power-of-two step scaler of every loop: value 2^(K-s) rounded to nearest, a tie away from zero."""
    if shift == 0:
        return value << prescale
    magnitude = ((abs(value) << prescale) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def offset_estimate(samples, mode, gear, start=0.0):
    """Offset in SAMPLE units that each corrected sample sees, from start."""
    if mode == 0:
        return np.zeros(len(samples))
    loop = OffsetLoop(gear_rows("SCHED_OFS")[gear][0], start)
    offsets = np.zeros(len(samples))
    for index, sample in enumerate(np.asarray(samples).tolist()):
        offsets[index] = sample - loop.correct(sample)
    return offsets


def front_end(scenario, adc, tx_symbols):
    samples = SAMPLE_PER_CODE * np.asarray(adc, float)
    offset = offset_estimate(samples, scenario.ofs_mode, scenario.gear, scenario.offset)
    residual = np.clip(samples - offset - echo_estimate(scenario, tx_symbols), -SAMPLE_LIMIT, SAMPLE_LIMIT)
    x = np.clip(round_half_up(residual * scenario.gain() / SAMPLE_PER_CODE), -X_LIMIT, X_LIMIT - 1)
    return x, residual, offset


def ffe(scenario, x):
    coefficients = scenario.ffe_values()
    return np.clip(np.floor(signal.lfilter(coefficients, 1, x) / 4096.0), -Z_LIMIT, Z_LIMIT - 1)


def dfe_slicer(scenario, y):
    """Direct-form DFE: z[n] = y[n] - sum b_k d[n-k]; returns slicer input, decision and error."""
    level = scenario.slicer_level
    taps = list(scenario.dfe_values())
    count = len(y)
    z = np.empty(count)
    decisions = np.zeros(count, dtype=int)
    history = [0] * len(taps)
    half = level / 2
    y_list = y.tolist()
    for n in range(count):
        feedback = 0.0
        for tap, past in zip(taps, history):
            if past:
                feedback += tap if past > 0 else -tap
        value = y_list[n] - feedback
        decision = 1 if value > half else (-1 if value < -half else 0)
        z[n] = value
        decisions[n] = decision
        history.pop()
        history.insert(0, decision)
    return z, decisions, z - level * decisions


def run_fixed(scenario, adc, tx_symbols):
    x, residual, offset = front_end(scenario, adc, tx_symbols)
    y = ffe(scenario, x)
    z, decisions, error = dfe_slicer(scenario, y)
    return {"x": x, "residual": residual, "offset": offset, "y": y, "z": z, "d": decisions, "e": error}


def slicer_snr_db(decisions, error, level):
    signal_power = np.mean((level * np.asarray(decisions, float)) ** 2)
    noise_power = np.mean(np.asarray(error, float) ** 2)
    return 10 * np.log10(signal_power / max(noise_power, 1e-30))
