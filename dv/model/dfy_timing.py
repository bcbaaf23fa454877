"""Slave timing loop on the model's own line: Mueller-Muller detector, PI loop filter and slew limiter."""

import re
from dataclasses import dataclass

import numpy as np
from scipy import signal

from dfy_chain import PACKAGE
from dfy_channel import ADC_SCALE, TICKS_PER_UI

CODES = 128
DFE_PAD = 32
STEP_LIMIT = 64.0
FREQUENCY_LSB = 2.0**-24
FREQUENCY_LIMIT_SHIFT = 17

# Sample of cycle t: decision on the error bus in t + 13 + p, phase in t + 15 + p, code in t + 16 + p
PHASE_LATENCY = 15


def timing_gears(package=PACKAGE):
    """(kp_shift, ki_shift, dwell) of the SCHED_TR gears 0 to 3 from the package's default gear table."""
    lines = package.read_text().splitlines()
    for index, line in enumerate(lines):
        if line.strip().startswith("SCHED_TR:"):
            body = " ".join(lines[index : index + 7])
            rows = re.findall(r"gear\(5'd(\d+),\s*5'd(\d+),\s*16'd(\d+)\)", body)[:4]
            if len(rows) == 4:
                return [tuple(int(value) for value in row) for row in reversed(rows)]
    raise ValueError(f"no SCHED_TR row in {package}")


def frequency_limit(package=PACKAGE):
    """Frequency limit in codes per clock from the package's TR_FREQ_LIMIT_DEF, full range for 0."""
    match = re.search(r"TR_FREQ_LIMIT_DEF\s*=\s*4'd(\d+)", package.read_text())
    if not match:
        raise ValueError(f"no TR_FREQ_LIMIT_DEF in {package}")
    steps = int(match.group(1))
    return 0.5 if steps == 0 else steps * 2.0**FREQUENCY_LIMIT_SHIFT * FREQUENCY_LSB


@dataclass
class TimingRun:
    codes: np.ndarray
    ticks: np.ndarray
    frequency: np.ndarray
    decisions: np.ndarray
    errors: np.ndarray


def run_slave_timing(profile, scenario, count, ppm, pull_in, gear, seed=1):
    """Slave in TRACK on fixed equalizer coefficients: gear 0 for pull_in cycles, then the given gear.

    The loop has the timing unit's structure in double precision: e[n] = x[n] d[n-1] - x[n-1] d[n] on the
    FE output at the FFE main tap, phase += freq + e 2^-kp and freq += e 2^-ki (within the default
    frequency limit) on the next edges, and pi_code one step per clock toward the phase rounded to a code. The slave's clock phase is its code, so the sample of
    cycle t is taken 128 t + (sum of code steps) ticks after the start.
    """
    rng = np.random.default_rng(seed)
    gears = timing_gears()
    limit = frequency_limit()
    p = scenario.ffe_main_pos
    level = scenario.slicer_level
    threshold = level // 2
    gain = scenario.gain()
    ffe = np.floor(np.array(scenario.ffe, float) / 256)
    dfe = np.floor(np.array(scenario.dfe, float) / 64)
    taps = len(ffe)
    alpha = profile.hp_alpha
    offset_codes = profile.adc_offset * ADC_SCALE

    symbol_ticks = TICKS_PER_UI / (1.0 + ppm * 1e-6)
    first_launch = scenario.fe_offset_ui * TICKS_PER_UI
    span = len(profile.fe) // TICKS_PER_UI + 2
    far_count = int(count * TICKS_PER_UI / symbol_ticks) + span + 8
    far = rng.integers(-1, 2, far_count).astype(float)
    response = np.asarray(profile.fe, float) * ADC_SCALE
    response_ticks = np.arange(len(response), dtype=float)
    pole = profile.xtalk_pole
    xtalk = signal.lfilter([np.sqrt(1 - pole * pole)], [1, -pole], rng.standard_normal(count))
    xtalk *= profile.xtalk_rms * ADC_SCALE
    noise = rng.standard_normal(count) * profile.noise_rms * ADC_SCALE

    codes = np.zeros(count, dtype=int)
    ticks = np.zeros(count)
    frequency_out = np.zeros(count)
    x_line = np.zeros(count + taps)
    decisions = np.zeros(count + DFE_PAD)
    errors = np.zeros(count)
    detector = np.zeros(count)
    detector_valid = np.zeros(count, dtype=bool)

    code = 0
    unwrapped = 0
    phase = 0.0
    frequency = 0.0
    line_in = 0.0
    line_out = 0.0
    for c in range(count):
        kp, ki, _ = gears[0] if c < pull_in else gears[gear]

        # Loop filter: the phase of this cycle carries the detector error of the sample 15 + p cycles back
        source = c - PHASE_LATENCY - p
        proportional = 0.0
        integral = 0.0
        if source >= 0 and detector_valid[source]:
            proportional = min(max(detector[source] * 2.0**-kp, -STEP_LIMIT), STEP_LIMIT)
            integral = detector[source] * 2.0**-ki
        target = int(np.floor(phase + 0.5)) % CODES
        phase = (phase + frequency + proportional) % CODES
        frequency = min(max(frequency + integral, -limit), limit)

        # Slew limiter toward the phase code of the previous cycle, shortest way round
        distance = (target - code) % CODES
        step = 0 if distance == 0 else (1 if distance <= CODES // 2 else -1)
        code = (code + step) % CODES
        unwrapped += step
        codes[c] = code
        frequency_out[c] = frequency

        # Line at the rotated sampling instant, coupling high-pass, offset, noise and ADC
        tick = TICKS_PER_UI * c + unwrapped
        ticks[c] = tick
        newest = int(np.floor((tick - first_launch) / symbol_ticks))
        indices = np.arange(max(newest - span, 0), newest + 1)
        offsets = tick - (first_launch + indices * symbol_ticks)
        value = float(far[indices] @ np.interp(offsets, response_ticks, response, left=0.0, right=0.0))
        value += xtalk[c]
        line_out = (1 - alpha) * (line_out + value - line_in)
        line_in = value
        adc = min(max(np.round(line_out + offset_codes + noise[c]), -512), 511)

        # Front end with the offset removed, fixed FFE, DFE and slicer
        x = min(max(np.floor((adc - offset_codes) * gain + 0.5), -512), 511)
        x_line[c + taps] = x
        y = np.floor(ffe @ x_line[c + 1 : c + taps + 1][::-1] / 4096)
        feedback = dfe @ decisions[c - p - 1 + DFE_PAD - len(dfe) + 1 : c - p + DFE_PAD][::-1]
        z = y - feedback
        decision = 1.0 if z > threshold else (-1.0 if z < -threshold else 0.0)
        decisions[c - p + DFE_PAD] = decision
        errors[c] = z - level * decision

        # Detector on the FE sample at the main tap
        cursor = c - p
        if cursor >= 1:
            current = x_line[cursor + taps]
            previous = x_line[cursor - 1 + taps]
            detector[cursor] = current * decisions[cursor - 1 + DFE_PAD] - previous * decision
            detector_valid[cursor] = True

    return TimingRun(codes, ticks, frequency_out, decisions[DFE_PAD - p : DFE_PAD - p + count], errors)


def sampling_phase(run, ppm, scenario):
    """Sampling instant of every cycle against the far-end symbol grid, in ticks (0 to 127)."""
    symbol_ticks = TICKS_PER_UI / (1.0 + ppm * 1e-6)
    first_launch = scenario.fe_offset_ui * TICKS_PER_UI
    return np.mod(run.ticks - first_launch, symbol_ticks) * TICKS_PER_UI / symbol_ticks


def circular_mean(ticks):
    angle = np.angle(np.mean(np.exp(2j * np.pi * ticks / TICKS_PER_UI)))
    return (angle % (2 * np.pi)) * TICKS_PER_UI / (2 * np.pi)
