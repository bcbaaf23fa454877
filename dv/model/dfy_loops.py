"""Adaptation loops: step rule, gear schedules, echo tail pole and echo training."""

import math

import numpy as np
from scipy import signal

from dfy_chain import SAMPLE_LIMIT, gear_rows
from dfy_channel import SYMBOL_PERIOD
from dfy_design import EC_COEF_FRAC, EC_TAPS

EC_TAIL_K1_BITS = 4
EC_TAIL_K2_BITS = 5
EC_TAIL_SHIFT_MARGIN = 3
EC_TAIL_OFFSET_TRAIN = 3
EC_TAIL_OFFSET_TRACK = -4
# 2 E of the normalized step is taken as at least K1 minus this
EC_TAIL_NORM_FLOOR = 1
# Error bound of g: 2^CLIP_SHIFT times the mean magnitude of the bounded errors, at least CLIP_MIN
EC_TAIL_CLIP_SHIFT = 2
EC_TAIL_CLIP_MIN = 8
EC_TAIL_LEVEL_SHIFT = 8
EC_TAIL_LEVEL_FRAC = 8
EC_TAIL_LEVEL_RESET = 1 << 21
EC_COEF_LIMIT = 8192.0
# Training wander shift is at least K1 minus this while the tail section is on
EC_TAIL_WANDER_OCTAVES = 2

# Tail gain accumulator has 12 fraction bits below g, so e u_r (4 fraction bits) adds exactly up to
# shift_g = 18
EC_TAIL_GAIN_EXTRA = 12
EC_TAIL_PRODUCT_FRAC = 4
EC_TAIL_EXACT_SHIFT = EC_COEF_FRAC + EC_TAIL_GAIN_EXTRA - EC_TAIL_PRODUCT_FRAC

# Training residual reaches the canceller LAT_FE_RESIDUAL cycles after its sample
TRAIN_DELAY = 3

# The tail gain's step pipeline adds two cycles, and T[n] uses g of cycle n - 1
TAIL_PIPELINE = 2
TAIL_PRODUCT_LAG = 2


def gear_shift_per_cycle(schedule, count, start_gear=0):
    """Shift in every cycle for a loop that starts on start_gear and steps as the sequencer does."""
    rows = gear_rows(schedule)
    shifts = np.full(count, rows[3][0], dtype=int)
    edge = 0
    for gear in range(start_gear, 3):
        length = max(1, 16 * rows[gear][1])
        shifts[edge : edge + length] = rows[gear][0]
        edge += length
    return shifts[:count]


def wander_train_shift(shift, k1):
    """Shift of the training wander step: the gear's, but at least K1 - 2 with the tail section on."""
    return max(shift, k1 - EC_TAIL_WANDER_OCTAVES) if k1 else shift


def magnitude_bits(u):
    """Bit length of floor(|u_r| / 16), u_r being u rounded half up to 4 fraction bits."""
    whole = np.floor(np.abs(np.floor(16 * np.asarray(u, float) + 0.5)) / 16)
    return np.frexp(whole)[1]


def ec_tail_word(corner_hz):
    """EC_TAIL word whose 2^-K1 -/+ 2^-K2 is nearest to 1 - exp(-2 pi f_c T) in relative error."""
    target = 1.0 - np.exp(-2 * np.pi * corner_hz * SYMBOL_PERIOD)
    best = (np.inf, 1, 0, 0)
    for k1 in range(1, 1 << EC_TAIL_K1_BITS):
        for k2 in range(0, 1 << EC_TAIL_K2_BITS):
            if k2 and k2 <= k1:
                continue
            for add in (0, 1):
                if k2 == 0 and add:
                    continue
                value = 2.0**-k1
                if k2:
                    value = value - 2.0**-k2 if add else value + 2.0**-k2
                error = abs(value - target) / target
                if error < best[0]:
                    best = (error, k1, k2, add)
    _, k1, k2, add = best
    return k1 | (k2 << 8) | (add << 16)


class TailPole:
    """Pole of the tail section from an EC_TAIL word."""

    def __init__(self, word):
        self.k1 = word & 0xF
        self.k2 = (word >> 8) & 0x1F
        self.add = (word >> 16) & 1

    @property
    def enabled(self):
        return self.k1 != 0

    @property
    def pole(self):
        if not self.enabled:
            return 0.0
        value = 1.0 - 2.0**-self.k1
        if self.k2 and self.k2 > self.k1:
            value += 2.0**-self.k2 if self.add else -(2.0**-self.k2)
        return value

    def shift(self, loop_shift, u, training):
        """shift_g = max(shift + max(2 E, K1 - 1) - O, K1 + margin), E the bit length of whole symbols
        in |u_r|.

        O is 3 for a training step and -4 for a tracking step.
        """
        offset = EC_TAIL_OFFSET_TRAIN if training else EC_TAIL_OFFSET_TRACK
        power = np.maximum(2 * magnitude_bits(u), self.k1 - EC_TAIL_NORM_FLOOR)
        return np.maximum(loop_shift + power - offset, self.k1 + EC_TAIL_SHIFT_MARGIN)

    def step(self, loop_shift, u, training):
        """Step factor 2^-shift_g of g.

        Below shift_g = 19 the product e u_r lands on the accumulator's 12 extra fraction bits exactly, and
        above it the shared scaler rounds it with a tie away from zero, which adds no mean.
        """
        return 2.0 ** -self.shift(loop_shift, u, training).astype(float)

    def regressor(self, symbols, bulk):
        """u[m] = a u[m-1] + s[m - B - TAPS], zero while the section is off."""
        if not self.enabled:
            return np.zeros(len(symbols))
        lag = bulk + EC_TAPS
        delayed = np.concatenate([np.zeros(lag), symbols[: len(symbols) - lag]])
        return signal.lfilter([1.0], [1.0, -self.pole], delayed)

    def response(self, length):
        """Tail section's echo response per unit g at lags B + TAPS onwards."""
        return self.pole ** np.arange(length) if self.enabled else np.zeros(length)


class TailErrorClip:
    """Bound on the error of g's update, from a running mean of the bounded error magnitudes.

    clip() bounds the error taken in one cycle. update() takes the bounded error taken two cycles
    earlier, as the unit's level register does.
    """

    def __init__(self):
        self.level = EC_TAIL_LEVEL_RESET

    def bound(self):
        return max(self.level >> (EC_TAIL_LEVEL_FRAC - EC_TAIL_CLIP_SHIFT), EC_TAIL_CLIP_MIN)

    def clip(self, error):
        bound = self.bound()
        return min(max(error, -bound), bound)

    def update(self, clipped):
        target = math.floor(abs(clipped) * (1 << EC_TAIL_LEVEL_FRAC))
        self.level += (target - self.level) >> EC_TAIL_LEVEL_SHIFT


def train_echo(tx_symbols, echo, gear_cycles, bulk=2, wander=True, tail_word=0):
    """Residual after the canceller, the tail section and the training wander correction, with the final
    taps and tail gain, all in ADC LSBs.

    The loops run in SAMPLE units with the unit documents' timing: tap k of est[m] has seen the residuals
    up to m - k - 4, the tail gain those up to m - 8, and the wander correction those up to m - 2. The
    gears step as the echo_train test steps them, and the wander shift has the floor of the tail pole.
    """
    ec_rows = gear_rows("SCHED_EC_TRAIN")
    bw_rows = gear_rows("SCHED_BW")
    count = len(tx_symbols)
    gear_of = np.full(count, 3, dtype=int)
    edge = 0
    for gear, cycles in enumerate(gear_cycles[:3]):
        gear_of[edge : edge + cycles] = gear
        edge += cycles

    tail = TailPole(tail_word)
    pad = bulk + EC_TAPS + TRAIN_DELAY + 2
    symbols = np.concatenate([np.zeros(pad), np.asarray(tx_symbols, float)])
    u = np.concatenate([np.zeros(pad), tail.regressor(np.asarray(tx_symbols, float), bulk)])
    target = 4.0 * np.asarray(echo, float)

    # Tail step of the residual of sample j, with the shift of the cycle it is taken in and its own u
    taken = np.minimum(np.arange(count) + TRAIN_DELAY, count - 1)
    error_shift = np.array([ec_rows[gear][0] for gear in range(4)])[gear_of[taken]]
    tail_factor = tail.step(error_shift, u[pad : pad + count], training=True)

    taps = np.zeros(EC_TAPS)
    partial = np.zeros(count + EC_TAPS + 1)
    clip = TailErrorClip()
    clipped = np.zeros(count)
    gain = 0.0
    correction = 0.0
    residual = np.zeros(count)
    for m in range(count):
        # Taps of cycle m + 1 carry the updates of the residuals up to sample m - 4
        source = m - TRAIN_DELAY - 1
        if source >= 0:
            step = 2.0 ** -ec_rows[gear_of[m]][0] * residual[source]
            first = pad + source - bulk
            taps += step * symbols[first - EC_TAPS + 1 : first + 1][::-1]
            np.clip(taps, -EC_COEF_LIMIT, EC_COEF_LIMIT, out=taps)
        source = m - TRAIN_DELAY - 1 - TAIL_PIPELINE - TAIL_PRODUCT_LAG
        if tail.enabled and source >= 0:
            step = tail_factor[source] * clipped[source] * u[pad + source]
            gain = min(max(gain + step, -EC_COEF_LIMIT), EC_COEF_LIMIT)

        # Transposed chain: every tap adds its term for the newest symbol
        newest = symbols[pad + m - bulk]
        if newest:
            partial[m : m + EC_TAPS] += taps * newest
        estimate = min(max(np.floor(partial[m] + gain * u[pad + m] + 0.5), -SAMPLE_LIMIT), SAMPLE_LIMIT - 1)

        # Training wander correction has seen the residuals up to m - 2
        if wander and m >= 2:
            correction += 2.0 ** -wander_train_shift(bw_rows[gear_of[m]][0], tail.k1) * residual[m - 2]
            correction = min(max(correction, -SAMPLE_LIMIT), SAMPLE_LIMIT)
        residual[m] = min(max(target[m] - estimate - correction, -SAMPLE_LIMIT), SAMPLE_LIMIT - 1)

        # Bound of g's error, with the level of the bounded errors up to m - 2
        clipped[m] = clip.clip(residual[m])
        if m >= 1:
            clip.update(clipped[m - 1])
    return residual / 4.0, taps / 4.0, gain / 4.0


def synthetic_echo(profile, symbols, seed):
    rng = np.random.default_rng(seed)
    tx_symbols = rng.integers(-1, 2, symbols).astype(float)
    # The response of a low corner is 4e5 lags long, so convolve by FFT
    return tx_symbols, signal.fftconvolve(tx_symbols, profile.echo_lags(0))[:symbols]
