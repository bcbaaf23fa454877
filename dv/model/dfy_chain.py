"""Double-precision receive chain with fixed coefficients."""

import pathlib
import re

import numpy as np
from scipy import signal

from dfy_channel import SAMPLE_PER_CODE

SAMPLE_LIMIT = 8192.0
X_LIMIT = 512.0
Z_LIMIT = 8192.0


def round_half_up(values):
    return np.floor(values + 0.5)


def echo_estimate(scenario, tx_symbols):
    """est[m] = sum_k w_k s[m - bulk - k] in SAMPLE units."""
    taps = np.concatenate([np.zeros(scenario.bulk_delay), scenario.echo_sample_units()])
    return round_half_up(signal.lfilter(taps, 1, tx_symbols))


PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "dfy_pkg.sv"


def gear_shifts(schedule, package=PACKAGE):
    """Default shifts of one gear schedule, gear 0 first, from the package's gear table."""
    for line in package.read_text().splitlines():
        if line.strip().startswith(schedule + ":"):
            shifts = [int(value) for value in re.findall(r"gear\((?:5'd)?(\d+)", line)]
            return tuple(reversed(shifts))
    raise ValueError(f"no {schedule} row in {package}")


def offset_estimate(samples, mode, gear, start=0.0):
    """Offset loop in SAMPLE units: ofs[m+1] = ofs[m] + 2^-shift (sample[m] - ofs[m]), from start."""
    if mode == 0:
        return np.zeros(len(samples))
    step = 2.0 ** -gear_shifts("SCHED_OFS")[gear]
    return start + signal.lfilter([0.0, step], [1.0, -(1.0 - step)], samples - start)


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
