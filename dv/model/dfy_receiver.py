"""Adaptive receive chain in full-duplex tracking, with a least-squares start."""

import math
from dataclasses import dataclass

import numpy as np
from scipy import linalg

from dfy_chain import gear_rows, round_half_up, step_offset
from dfy_design import DFE_TAPS, EC_TAPS, FFE_TAPS
from dfy_loops import STEP_PRESCALE, TailPole, gear_shift_per_cycle

LAT_FE = 5
LAT_FFE_PIPE = 4
LAT_DFE = 2
SAMPLE_LIMIT = 8192.0
Z_LIMIT = 8192.0
X_LIMIT = 512.0
AGC_GAIN_LIMIT = 16.0
FFE_COEF_LIMIT = 2.0
DFE_TAP_LIMIT = 8192.0
ACC_SAMPLE_LIMIT = 8192.0
FAR_LAGS = range(-8, 41)

# Index of the error that a loop has seen last, behind the index it serves
OFS_DELAY = 2
BW_DELAY = 3
DFE_DELAY = 4
FFE_DELAY = 7
AGC_DELAY = 10
EC_DELAY = LAT_FE + LAT_FFE_PIPE + LAT_DFE + 1


@dataclass
class ReceiverConfig:
    main_pos: int = 3
    slicer_level: int = 512
    bulk_delay: int = 2
    tail_word: int = 0


@dataclass
class StartPoint:
    echo_taps: np.ndarray
    tail_gain: float
    offset: float
    gain: float
    ffe: np.ndarray
    dfe: np.ndarray
    wander: float


def lagged(values, lags, pad=0.0):
    """Columns values[m - lag] for each lag, zero outside the record."""
    count = len(values)
    columns = np.full((count, len(lags)), pad)
    for column, lag in enumerate(lags):
        if lag >= 0:
            columns[lag:, column] = values[: count - lag]
        else:
            columns[: count + lag, column] = values[-lag:]
    return columns


def least_squares_start(samples, tx_symbols, cursor_decisions, config, train):
    """Echo, tail gain and offset from the ADC samples, then AGC, FFE and DFE from the echo-free residual.

    samples are 4 adc_data (SAMPLE units), cursor_decisions[m] the decision whose cursor is sample m.
    """
    tail = TailPole(config.tail_word)
    bulk = config.bulk_delay
    x = samples[:train]
    s = tx_symbols[:train]
    d = cursor_decisions[:train]

    echo_columns = lagged(s, range(bulk, bulk + EC_TAPS))
    u = tail.regressor(s, bulk)
    far_columns = lagged(d, FAR_LAGS)
    columns = [echo_columns, np.ones((train, 1)), far_columns]
    if tail.enabled:
        columns.insert(1, u[:, None])
    design = np.hstack(columns)
    solution = linalg.lstsq(design, x)[0]
    echo_taps = solution[:EC_TAPS]
    tail_gain = solution[EC_TAPS] if tail.enabled else 0.0
    offset = solution[EC_TAPS + (1 if tail.enabled else 0)]

    residual = x - echo_columns @ echo_taps - tail_gain * u - offset
    p = config.main_pos
    target = config.slicer_level * np.concatenate([np.zeros(p), d[: train - p]])
    ffe_columns = lagged(residual, range(FFE_TAPS))
    dfe_columns = -lagged(d, range(p + 1, p + 1 + DFE_TAPS))
    design = np.hstack([ffe_columns, dfe_columns, -np.ones((train, 1))])
    first = FFE_TAPS + DFE_TAPS + p
    weights = linalg.lstsq(design[first:], target[first:])[0]
    gain = weights[p]
    return StartPoint(echo_taps, tail_gain, offset, gain, weights[:FFE_TAPS] / gain,
                      weights[FFE_TAPS : FFE_TAPS + DFE_TAPS], weights[-1])


def run_tracking(samples, tx_symbols, start, config):
    """Whole receive chain with every loop as in LINK_UP, in double precision.

    Index m is the ADC line. Entry m of the outputs belongs to the FFE output whose newest sample is
    line m, so its decision is for the cursor on line m - p. Every loop sees the error of index j first at
    the index the unit documents give: offset j + 2 (of its own corrected sample), slicer wander j + 3,
    DFE j + 4 (tap k of the symbol j + 3 + k), FFE j + 7, AGC j + 10 and echo tap k j + 12 + k. Counted
    to the error of the cursor that the change reaches, these are the documents' loop delays (AGC 10 + p,
    echo tap k 12 + p + k).
    """
    count = len(samples)
    p = config.main_pos
    level = float(config.slicer_level)
    threshold = float(config.slicer_level // 2)
    bulk = config.bulk_delay
    tail = TailPole(config.tail_word)

    shifts = {
        "ec": gear_shift_per_cycle("SCHED_EC_TRACK", count),
        "ffe": gear_shift_per_cycle("SCHED_FFE", count),
        "dfe": gear_shift_per_cycle("SCHED_DFE", count),
        "agc": gear_shift_per_cycle("SCHED_AGC", count),
        "bw": gear_shift_per_cycle("SCHED_BW", count),
    }
    ofs_shift = gear_rows("SCHED_OFS")[3][0]
    steps = {}
    for name, values in shifts.items():
        offsets = np.array([step_offset(value, STEP_PRESCALE[name]) for value in values])
        steps[name] = ((2.0 ** -values.astype(float)).tolist(), offsets.tolist())
    ec_step, ec_offset = steps["ec"]
    tail_step = [2.0 ** -tail.shift(value) for value in shifts["ec"]]
    tail_offset = [step_offset(tail.shift(value), STEP_PRESCALE["ec"]) for value in shifts["ec"]]
    ffe_step, ffe_offset = steps["ffe"]
    dfe_step, dfe_offset = steps["dfe"]
    agc_step, agc_offset = steps["agc"]
    bw_step, bw_offset = steps["bw"]
    ofs_step = 2.0**-ofs_shift
    ofs_offset = step_offset(ofs_shift, STEP_PRESCALE["ofs"])

    pad = bulk + EC_TAPS + 32
    symbols = np.concatenate([np.zeros(pad), np.asarray(tx_symbols, float)])
    u = np.concatenate([np.zeros(pad), tail.regressor(np.asarray(tx_symbols, float), bulk)])
    x_line = np.zeros(count + pad)
    x_sign = np.zeros(count + pad)
    decisions = np.zeros(count + pad)
    partial = np.zeros(count + EC_TAPS + 1)
    feedback = np.zeros(count + DFE_TAPS + 1)

    taps = np.array(start.echo_taps, float)
    tail_gain = float(start.tail_gain)
    offset = float(start.offset)
    gain = float(start.gain)
    ffe = np.array(start.ffe, float)
    ffe[p] = 1.0
    dfe = np.array(start.dfe, float)
    wander = float(start.wander)

    corrected = np.zeros(count)
    z_out = np.zeros(count)
    e_out = np.zeros(count)
    gain_out = np.zeros(count)
    sample_list = np.asarray(samples, float).tolist()
    u_list = u[pad:].tolist()
    symbol_list = symbols.tolist()
    errors = [0.0] * count
    decision_list = [0.0] * (count + 1)

    for m in range(count):
        # Offset: corrected sample m sees the updates up to sample m - 2
        if m >= OFS_DELAY:
            offset += ofs_step * (corrected[m - OFS_DELAY] + ofs_offset)
            offset = min(max(offset, -ACC_SAMPLE_LIMIT), ACC_SAMPLE_LIMIT)
        value = sample_list[m] - offset
        corrected[m] = value

        # Echo canceller update from the error of index m - 12, regressor of its cursor sample
        j = m - EC_DELAY
        if j >= 0:
            error = errors[j]
            cursor = pad + j - p - bulk
            taps += ec_step[m] * (error + ec_offset[m]) * symbols[cursor - EC_TAPS + 1 : cursor + 1][::-1]
            if tail.enabled:
                tail_gain += tail_step[m] * (error + tail_offset[m]) * u[pad + j - p]

        # Transposed chain and tail term
        newest = symbol_list[pad + m - bulk]
        if newest > 0:
            partial[m : m + EC_TAPS] += taps
        elif newest < 0:
            partial[m : m + EC_TAPS] -= taps
        estimate = math.floor(float(partial[m]) + tail_gain * u_list[m] + 0.5)
        residual = min(max(value - estimate, -SAMPLE_LIMIT), SAMPLE_LIMIT - 1)

        # AGC: decision-directed error of index m - 10
        j = m - AGC_DELAY
        if j >= 0:
            gain -= agc_step[m] * (errors[j] * decision_list[max(j - p, 0)] + agc_offset[m]) / 512.0
            gain = min(max(gain, 0.0), AGC_GAIN_LIMIT)
        gain_out[m] = gain
        x = min(max(math.floor(residual * gain / 4.0 + 0.5), -X_LIMIT), X_LIMIT - 1)
        x_line[pad + m] = x
        x_sign[pad + m] = 1.0 if x > 0 else (-1.0 if x < 0 else 0.0)

        # FFE: sign-data LMS with the anchored main tap
        j = m - FFE_DELAY
        if j >= 0:
            ffe -= ffe_step[m] * (errors[j] + ffe_offset[m]) / 512.0 * x_sign[pad + j - FFE_TAPS + 1 : pad + j + 1][::-1]
            np.minimum(ffe, FFE_COEF_LIMIT, out=ffe)
            np.maximum(ffe, -FFE_COEF_LIMIT, out=ffe)
            ffe[p] = 1.0
        y = math.floor(4.0 * float(ffe @ x_line[pad + m - FFE_TAPS + 1 : pad + m + 1][::-1]))
        y = min(max(y, -Z_LIMIT), Z_LIMIT - 1)

        # Slicer wander and DFE taps
        j = m - BW_DELAY
        if j >= 0:
            wander += bw_step[m] * (errors[j] + bw_offset[m])
            wander = min(max(wander, -ACC_SAMPLE_LIMIT), ACC_SAMPLE_LIMIT)
        j = m - DFE_DELAY
        if j >= 0:
            increment = dfe_step[m] * (errors[j] + dfe_offset[m])
            first = pad + j - p - 1
            dfe += increment * decisions[first - DFE_TAPS + 1 : first + 1][::-1]
            np.minimum(dfe, DFE_TAP_LIMIT, out=dfe)
            np.maximum(dfe, -DFE_TAP_LIMIT, out=dfe)
        previous = decision_list[m - p - 1] if m - p - 1 >= 0 else 0.0
        if previous > 0:
            feedback[m : m + DFE_TAPS] += dfe
        elif previous < 0:
            feedback[m : m + DFE_TAPS] -= dfe

        z = min(max(y - wander - float(feedback[m]), -Z_LIMIT), Z_LIMIT - 1)
        decision = 1.0 if z > threshold else (-1.0 if z < -threshold else 0.0)
        decisions[pad + m - p] = decision
        if m >= p:
            decision_list[m - p] = decision
        z_out[m] = z
        error = min(max(z - level * decision, -Z_LIMIT), Z_LIMIT - 1)
        errors[m] = error
        e_out[m] = error

    return {
        "z": z_out,
        "d": decisions[pad - p : pad - p + count],
        "e": e_out,
        "gain": gain_out,
        "taps": taps,
        "tail_gain": tail_gain,
        "offset": offset,
        "ffe": ffe,
        "dfe": dfe,
        "wander": wander,
    }
