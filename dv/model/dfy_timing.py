"""Timing loop on the model's own line: Mueller-Muller detector, loop filter and slew limiter."""

import math
import re
from dataclasses import dataclass

import numpy as np
from scipy import signal

from dfy_chain import PACKAGE
from dfy_channel import ADC_SCALE, TICKS_PER_UI

CODES = 128
DFE_PAD = 32
FREQUENCY_LIMIT_SHIFT = 17

# Phase register: 7-bit code over 24 fraction bits, frequency of 24 bits in phase LSBs per clock
PHASE_FRAC = 24
PHASE_BITS = 31
FREQUENCY_BITS = 24
CODE_ONE = 1 << PHASE_FRAC
PHASE_MASK = (1 << PHASE_BITS) - 1

# Full-duplex rules of the timing recovery document
DEAD_BAND = 1
TR_BAND_DWELL = 4096
TR_ONE_WAY_FREQ = 1 << 16
TR_FREQ_NUDGE = 512
HYSTERESIS = 3

# Sample of cycle t: decision on the error bus in t + 13 + p, phase in t + 15 + p, code in t + 16 + p
PHASE_LATENCY = 15

TRACK = "track"
TRACK_FD = "track_fd"
HOLD = "hold"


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
    """Half width L of the frequency window in LSBs from the package's TR_FREQ_LIMIT_DEF, 0 for none."""
    match = re.search(r"TR_FREQ_LIMIT_DEF\s*=\s*4'd(\d+)", package.read_text())
    if not match:
        raise ValueError(f"no TR_FREQ_LIMIT_DEF in {package}")
    return int(match.group(1)) << FREQUENCY_LIMIT_SHIFT


def saturate(value, bits):
    return min(max(value, -(1 << (bits - 1))), (1 << (bits - 1)) - 1)


def signed_phase(value):
    value &= PHASE_MASK
    return value - (1 << PHASE_BITS) if value >> (PHASE_BITS - 1) else value


def phase_code(phase):
    """Phase rounded to the nearest code, a half up."""
    return ((phase + (CODE_ONE >> 1)) >> PHASE_FRAC) % CODES


class TimingLoop:
    """Loop filter and slew limiter of the timing unit in its integer formats, one call per clock.

    Outside TRACK_FD the phase integrates freq + prop and freq integrates inc inside its window. In
    TRACK_FD the phase is a reference that advances by freq in the slave and stands in the master, the
    filtered error follows the detector error over 2^kp symbols, and a code step of the reference is due when
    its rounded level leaves the dead band at once or for TR_BAND_DWELL cycles on one side. Each such step
    nudges the slave's freq by TR_FREQ_NUDGE one cycle later, also in a TRACK or HOLD cycle right after
    TRACK_FD, where inc is zero instead. A held code, cold_start or clear_int drops it.
    """

    def __init__(self, master, limit, dead_band=DEAD_BAND, dwell=TR_BAND_DWELL, hysteresis=HYSTERESIS, code=0):
        self.master = master
        self.limit = limit
        self.dead_band = dead_band
        self.dwell = dwell
        self.hysteresis = hysteresis
        self.code = code
        self.phase = code * CODE_ONE
        self.freq = 0
        self.centre = 0
        self.filtered = 0
        self.count = 0
        self.side = 0
        self.nudge = 0
        self.step = 0
        self.update = False
        self.kp = 0
        self.ki = 0
        self.held = False
        self.full_duplex = False
        self.steps_due = 0

    def clip(self, value):
        if self.limit:
            value = min(max(value, self.centre - self.limit), self.centre + self.limit)
        return saturate(value, FREQUENCY_BITS)

    def step_due(self, level):
        """Direction of a reference step in a TRACK_FD cycle after the first, and the dwell count."""
        side = (level > 0) - (level < 0)
        if abs(level) <= self.dead_band:
            self.count = 0
            return 0
        if side != self.side:
            self.count = 0
        self.side = side
        self.count += 1
        if abs(level) > self.dead_band + 1 or self.count >= self.dwell:
            self.count = 0
            return side
        return 0

    def clock(self, mode, kp, ki, error, freeze=False, clear_int=False, cold_start=False):
        """One edge: error is the detector error whose registered steps reach the loop now, None for none.

        The steps were registered at the edge before, so the mode, freeze and shifts of the cycle before decide
        them. The last update before HOLD or freeze still reaches the loop, and the first cycle after it has none.
        """
        registered = error is not None and self.update
        prop = saturate((error << PHASE_FRAC) >> self.kp, PHASE_BITS) if registered else 0
        inc = saturate((error << PHASE_FRAC) >> self.ki, FREQUENCY_BITS) if registered else 0

        # Slew limiter toward the phase code of this cycle
        target = phase_code(self.phase)
        distance = (target - self.code) % CODES
        move = 0 if distance == 0 else (1 if distance <= CODES // 2 else -1)
        magnitude = min(distance, CODES - distance)
        kept = False
        if self.master and mode == TRACK and not freeze and move and magnitude <= self.hysteresis:
            kept = (self.code == CODES - 1 and move > 0) or (self.code == 0 and move < 0)
        if not self.master and mode == TRACK_FD and abs(self.freq) >= TR_ONE_WAY_FREQ and move:
            kept = (move > 0) != (self.freq > 0)
        code_next = self.code if kept else (self.code + move) % CODES
        held = self.held
        freq = self.freq
        step = 0

        # Loop filter
        if mode == TRACK_FD:
            if cold_start:
                self.phase = code_next * CODE_ONE
                self.filtered = 0
                self.count = 0
            elif not self.full_duplex:
                self.filtered = signed_phase(self.phase - code_next * CODE_ONE)
                self.phase = code_next * CODE_ONE
                self.count = 0
                self.side = 0
            else:
                advance = 0 if self.master else freq
                if not freeze:
                    level = (self.filtered + (CODE_ONE >> 1)) >> PHASE_FRAC
                    step = self.step_due(level)
                    self.steps_due += step != 0
                    leak = self.filtered >> self.kp
                    self.filtered = saturate(self.filtered + prop - leak - step * CODE_ONE, PHASE_BITS)
                self.phase = (self.phase + advance + step * CODE_ONE) & PHASE_MASK
                if not self.master:
                    self.freq = self.clip(freq + self.nudge)
            self.full_duplex = True
        else:
            if self.full_duplex:
                inc = 0
            self.filtered = 0
            self.count = 0
            self.full_duplex = False
            if cold_start:
                self.phase = code_next * CODE_ONE
            elif held:
                leak = signed_phase(self.phase - self.code * CODE_ONE) >> kp
                self.phase = (self.phase + prop - leak) & PHASE_MASK
            else:
                self.phase = (self.phase + freq + prop) & PHASE_MASK
            if not held:
                self.freq = self.clip(freq + inc + self.nudge)

        # Integrator clear and the window centre
        if cold_start or clear_int:
            self.freq = 0
            self.centre = 0
        elif mode in (HOLD, TRACK_FD) or freeze:
            self.centre = freq
        self.nudge = TR_FREQ_NUDGE * step if mode == TRACK_FD and not (cold_start or self.master) else 0
        self.step = step
        self.update = mode != HOLD and not freeze
        self.kp = kp
        self.ki = ki
        self.held = kept
        self.code = code_next
        return code_next


@dataclass
class TimingRun:
    codes: np.ndarray
    ticks: np.ndarray
    frequency: np.ndarray
    decisions: np.ndarray
    errors: np.ndarray
    steps: np.ndarray
    filtered: np.ndarray
    counts: np.ndarray
    frozen: np.ndarray
    full_duplex_start: int
    steps_due: int


def gear_schedule(count, full_duplex_start):
    """(kp, ki, mode) of every cycle: gears 0 to 3 at their default dwells in TRACK, TRACK_FD from the start."""
    gears = timing_gears()
    rows = []
    edge = 0
    for gear in range(3):
        length = 16 * gears[gear][2]
        rows += [(gears[gear][0], gears[gear][1], TRACK)] * length
        edge += length
    rows += [(gears[3][0], gears[3][1], TRACK)] * max(full_duplex_start - edge, 0)
    rows = rows[:full_duplex_start]
    rows += [(gears[3][0], gears[3][1], TRACK_FD)] * (count - len(rows))
    return rows


def run_timing(profile, scenario, count, ppm, full_duplex_start, master=False, start_code=0, seed=1,
               freq_error=0, freeze_count=0, freeze_length=0):
    """Timing loop on fixed equalizer coefficients and the model's own line, far end only.

    The gears step from 0 to 3 at their default dwells in TRACK, and TRACK_FD starts at full_duplex_start.
    The slave's clock phase is its code, so its sample of cycle t is taken 128 t + (sum of code steps)
    ticks after the start. The master samples pi_code ticks after its edge, and its far end runs on its
    own clock (ppm is 0). freq_error LSBs are added to the magnitude of freq as TRACK_FD starts, as if
    gear 3 had overestimated the far end's rate. With freeze_count, freeze is set for freeze_length cycles
    from the first TRACK_FD cycle whose dwell count has reached freeze_count.
    """
    rng = np.random.default_rng(seed)
    schedule = gear_schedule(count, full_duplex_start)
    loop = TimingLoop(master, frequency_limit(), code=start_code)
    p = scenario.ffe_main_pos
    level = scenario.slicer_level
    threshold = level // 2
    gain = scenario.gain()
    ffe = np.floor(np.array(scenario.ffe, float) / 256)
    dfe = np.floor(np.array(scenario.dfe, float) / 64)
    taps = len(ffe)
    dfe_taps = len(dfe)

    # Every product below is of whole numbers, so the reversed coefficients change no result
    ffe_reversed = ffe[::-1].copy()
    dfe_reversed = dfe[::-1].copy()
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
    detector = np.zeros(count, dtype=np.int64)
    detector_valid = np.zeros(count, dtype=bool)
    steps = np.zeros(count, dtype=np.int8)
    filtered = np.zeros(count, dtype=np.int64)
    counts = np.zeros(count, dtype=np.int64)
    frozen = np.zeros(count, dtype=bool)
    freeze_end = -1

    # Scalars of the loop below stay Python floats, which is several times faster than NumPy scalars
    xtalk_values = xtalk.tolist()
    noise_values = noise.tolist()
    launch_ticks = np.arange(span + 1) * symbol_ticks

    unwrapped = start_code
    line_in = 0.0
    line_out = 0.0
    for c in range(count):
        kp, ki, mode = schedule[c]

        # The phase of this cycle carries the detector error of the sample 15 + p cycles back
        source = c - PHASE_LATENCY - p
        error = int(detector[source]) if source >= 0 and detector_valid[source] else None
        if c == full_duplex_start and freq_error:
            loop.freq += freq_error if loop.freq >= 0 else -freq_error
        if freeze_count and freeze_end < 0 and mode == TRACK_FD and loop.count >= freeze_count:
            freeze_end = c + freeze_length
        frozen[c] = c < freeze_end
        before = loop.code
        code = loop.clock(mode, kp, ki, error, freeze=frozen[c])
        steps[c] = loop.step
        filtered[c] = loop.filtered
        counts[c] = loop.count
        step = (code - before + CODES // 2) % CODES - CODES // 2
        unwrapped += step
        codes[c] = code
        frequency_out[c] = loop.freq

        # Line at the sampling instant, coupling high-pass, offset, noise and ADC
        tick = TICKS_PER_UI * c + (code if master else unwrapped)
        ticks[c] = tick
        newest = math.floor((tick - first_launch) / symbol_ticks)
        value = xtalk_values[c]
        if newest >= 0:
            oldest = max(newest - span, 0)
            offsets = (tick - first_launch - newest * symbol_ticks) + launch_ticks[: newest - oldest + 1]
            shape = np.interp(offsets, response_ticks, response, left=0.0, right=0.0)
            value += float(far[oldest : newest + 1][::-1] @ shape)
        line_out = (1 - alpha) * (line_out + value - line_in)
        line_in = value
        adc = min(max(float(round(line_out + offset_codes + noise_values[c])), -512.0), 511.0)

        # Front end with the offset removed, fixed FFE, DFE and slicer
        x = min(max(math.floor((adc - offset_codes) * gain + 0.5), -512), 511)
        x_line[c + taps] = x
        y = math.floor(float(ffe_reversed @ x_line[c + 1 : c + taps + 1]) / 4096)
        feedback = float(dfe_reversed @ decisions[c - p - dfe_taps + DFE_PAD : c - p + DFE_PAD])
        z = y - feedback
        decision = 1.0 if z > threshold else (-1.0 if z < -threshold else 0.0)
        decisions[c - p + DFE_PAD] = decision
        errors[c] = z - level * decision

        # Detector on the FE sample at the main tap
        cursor = c - p
        if cursor >= 1:
            current = x_line[cursor + taps]
            previous = x_line[cursor - 1 + taps]
            detector[cursor] = int(current * decisions[cursor - 1 + DFE_PAD] - previous * decision)
            detector_valid[cursor] = True

    return TimingRun(codes, ticks, frequency_out, decisions[DFE_PAD - p : DFE_PAD - p + count], errors, steps,
                     filtered, counts, frozen, full_duplex_start, loop.steps_due)


def sampling_phase(run, ppm, scenario):
    """Sampling instant of every cycle against the far-end symbol grid, in ticks (0 to 127)."""
    symbol_ticks = TICKS_PER_UI / (1.0 + ppm * 1e-6)
    first_launch = scenario.fe_offset_ui * TICKS_PER_UI
    return np.mod(run.ticks - first_launch, symbol_ticks) * TICKS_PER_UI / symbol_ticks


def circular_mean(ticks):
    angle = np.angle(np.mean(np.exp(2j * np.pi * ticks / TICKS_PER_UI)))
    return (angle % (2 * np.pi)) * TICKS_PER_UI / (2 * np.pi)
