"""Adaptive receive chain in full-duplex tracking, with a least-squares start."""

import math
import pathlib
from dataclasses import dataclass

import numpy as np
from scipy import linalg

from dfy_chain import OffsetLoop, gear_rows
from dfy_design import DFE_TAPS, EC_TAPS, FFE_TAPS
from dfy_loops import TAIL_PIPELINE, TAIL_PRODUCT_LAG, TailErrorClip, TailPole, gear_shift_per_cycle

LAT_FE = 5
LAT_FFE_PIPE = 4
LAT_DFE = 2
SAMPLE_LIMIT = 8192.0
Z_LIMIT = 8192.0
X_LIMIT = 512.0
AGC_GAIN_LIMIT = 16.0
FFE_COEF_LIMIT = 2.0
DFE_TAP_LIMIT = 8192.0
WANDER_LIMIT = 8192.0
EC_COEF_LIMIT = 8192.0
EC_COEF_ONE = 1024
# g is the top 24 bits of its accumulator, which has 12 more fraction bits
EC_TAIL_GAIN_ONE = 4096
FAR_LAGS = range(-8, 41)
OPTIMUM_LINES = 100000

# Index of the error that a loop has seen last, behind the index it serves
BW_DELAY = 3
DFE_DELAY = 4
FFE_DELAY = 7
AGC_DELAY = 10
AGC_BLIND_DELAY = 4
EC_DELAY = LAT_FE + LAT_FFE_PIPE + LAT_DFE + 1
TAIL_DELAY = EC_DELAY + TAIL_PIPELINE + TAIL_PRODUCT_LAG


@dataclass
class ReceiverConfig:
    main_pos: int = 3
    slicer_level: int = 512
    bulk_delay: int = 2
    tail_word: int = 0
    agc_target: int = 100
    agc_gain_init: float = 1.0
    leak_shift: int = 0
    leak_interval: int = 256


@dataclass
class StartPoint:
    echo_taps: np.ndarray
    tail_gain: float
    offset: float
    gain: float
    ffe: np.ndarray
    dfe: np.ndarray
    wander: float
    training_wander: float = 0.0


def snapshot_start(path):
    """Start from the RTL's own state: start.txt with the window words and the front-end loop words."""
    words = {}
    for line in pathlib.Path(path).read_text().splitlines():
        key, *values = line.split()
        words[key] = [int(value) for value in values]
    missing = {"line", "ec", "ffe", "dfe", "agc_gain", "offset", "bw", "bw_train"} - set(words)
    if missing:
        raise ValueError(f"{path}: no {', '.join(sorted(missing))}")
    if len(words["ec"]) not in (EC_TAPS, EC_TAPS + 1) or len(words["ffe"]) != FFE_TAPS \
            or len(words["dfe"]) != DFE_TAPS:
        raise ValueError(f"{path}: expected {EC_TAPS} or {EC_TAPS + 1} ec, {FFE_TAPS} ffe and {DFE_TAPS} dfe words")
    ec = np.array(words["ec"], float) / 1024
    start = StartPoint(
        echo_taps=ec[:EC_TAPS],
        tail_gain=ec[EC_TAPS] if len(ec) > EC_TAPS else 0.0,
        offset=words["offset"][0] / 1024,
        gain=words["agc_gain"][0] / 1024,
        ffe=np.floor(np.array(words["ffe"], float) / 256) / 16384,
        dfe=np.array(words["dfe"], float) / 64,
        wander=words["bw"][0] / 1024,
        training_wander=np.floor(words["bw_train"][0] / 1024),
    )
    return start, words["line"][0]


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


def least_squares_start(samples, tx_symbols, cursor_decisions, config, train, first=0):
    """Echo, tail gain and offset from the ADC samples, then AGC, FFE and DFE from the echo-free residual.

    samples are 4 adc_data (SAMPLE units), cursor_decisions[m] the decision whose cursor is sample m.
    Without decisions the far end stays in the echo fit's noise and the equalizer starts from the
    defaults of a restart: unit AGC gain, the main tap alone and no DFE taps. The fit uses the lines from
    first to train.
    """
    tail = TailPole(config.tail_word)
    bulk = config.bulk_delay
    x = samples[:train]
    s = tx_symbols[:train]

    # The record starts in mid-stream, so leave out the lines whose taps or tail state miss their history
    settle = bulk + EC_TAPS
    if tail.enabled:
        settle += min(int(5 / (1 - tail.pole)), train // 4)
    rows = slice(max(first, settle), train)

    echo_columns = lagged(s, range(bulk, bulk + EC_TAPS))
    u = tail.regressor(s, bulk)
    columns = [echo_columns, np.ones((train, 1))]
    if cursor_decisions is not None:
        columns.append(lagged(cursor_decisions[:train], FAR_LAGS))
    if tail.enabled:
        columns.insert(1, u[:, None])
    design = np.hstack(columns)
    solution = linalg.lstsq(design[rows], x[rows])[0]
    echo_taps = solution[:EC_TAPS]
    tail_gain = solution[EC_TAPS] if tail.enabled else 0.0
    offset = solution[EC_TAPS + (1 if tail.enabled else 0)]

    if cursor_decisions is None:
        ffe = np.zeros(FFE_TAPS)
        ffe[config.main_pos] = 1.0
        return StartPoint(echo_taps, tail_gain, offset, config.agc_gain_init, ffe, np.zeros(DFE_TAPS), 0.0)

    d = cursor_decisions[:train]
    residual = x - echo_columns @ echo_taps - tail_gain * u - offset
    p = config.main_pos
    target = config.slicer_level * np.concatenate([np.zeros(p), d[: train - p]])
    ffe_columns = lagged(residual, range(FFE_TAPS))
    dfe_columns = -lagged(d, range(p + 1, p + 1 + DFE_TAPS))
    design = np.hstack([ffe_columns, dfe_columns, -np.ones((train, 1))])
    first = max(first, FFE_TAPS + DFE_TAPS + p)
    weights = linalg.lstsq(design[first:], target[first:])[0]
    gain = weights[p]
    return StartPoint(echo_taps, tail_gain, offset, gain, weights[:FFE_TAPS] / gain,
                      weights[FFE_TAPS : FFE_TAPS + DFE_TAPS], weights[-1])


def restart_start(state, config):
    """Equalizer loops at their restart values, echo path and offset kept as a warm retrain keeps them."""
    ffe = np.zeros(FFE_TAPS)
    ffe[config.main_pos] = 1.0
    return StartPoint(state.echo_taps, state.tail_gain, state.offset, config.agc_gain_init, ffe,
                      np.zeros(DFE_TAPS), 0.0, state.training_wander)


def equalizer_optimum(samples, tx_symbols, cursor_decisions, config, first, last):
    """Slicer SNR of the least-squares FFE, DFE and constant on lines first to last, and their weights.

    The echo, tail gain and offset are fitted first as in the least-squares start. The weights are those
    of the slicer target L d, so the main-tap weight is the AGC gain. A long record is cut to its last
    OPTIMUM_LINES lines before last to bound the memory, and then the first quarter of the cut only fills
    the echo and tail history.
    """
    origin = max(0, last - OPTIMUM_LINES)
    if origin:
        first = max(first, origin + (last - origin) // 4)
    x = np.asarray(samples, float)[origin:last]
    s = np.asarray(tx_symbols, float)[origin:last]
    d = np.asarray(cursor_decisions, float)[origin:last]
    count = last - origin
    first -= origin
    start = least_squares_start(x, s, d, config, count)
    tail = TailPole(config.tail_word)
    echo_columns = lagged(s, range(config.bulk_delay, config.bulk_delay + EC_TAPS))
    residual = x - echo_columns @ start.echo_taps - start.tail_gain * tail.regressor(s, config.bulk_delay) \
        - start.offset
    p = config.main_pos
    target = config.slicer_level * np.concatenate([np.zeros(p), d[: count - p]])
    feedback = -lagged(d, range(p + 1, p + 1 + DFE_TAPS))
    design = np.hstack([lagged(residual, range(FFE_TAPS)), feedback, -np.ones((count, 1))])
    first = max(first, FFE_TAPS + DFE_TAPS + p)
    weights = linalg.lstsq(design[first:], target[first:])[0]
    error = target[first:] - design[first:] @ weights
    snr = 10 * np.log10(np.mean(target[first:] ** 2) / max(np.mean(error**2), 1e-30))
    return snr, weights


def phase_shifts(schedule, count, blind_lines, holds_in_blind, hold_lines=0, start_gear=0):
    """Shift per line (0 holds): held, then gears from 0 in the blind phase and from start_gear in tracking."""
    tracking = gear_shift_per_cycle(schedule, count - blind_lines, start_gear)
    blind = gear_shift_per_cycle(schedule, blind_lines)
    if holds_in_blind:
        blind[:] = 0
    shifts = np.concatenate([blind, tracking])
    shifts[:hold_lines] = 0
    return shifts


def run_receiver(samples, tx_symbols, start, config, blind_lines=0, hold_lines=0, start_gear=0,
                 snapshot_lines=()):
    """Whole receive chain in double precision, blind for the first blind_lines lines, then as in LINK_UP.

    With hold_lines every loop holds its start value for that many lines, which fills the delay lines
    before a start from the RTL's own state, and start_gear is then the gear the loops run on.

    The blind phase has the loop modes of ACQ_BLIND (FFE and AGC blind, DFE adapting, echo canceller and
    slicer wander held). At its end every loop restarts its gears from 0 in its LINK_UP mode, as it does
    on the way through ACQ_DD.

    Index m is the ADC line. Entry m of the outputs belongs to the FFE output whose newest sample is
    line m, so its decision is for the cursor on line m - p. Every loop sees the error of index j first at
    the index the unit documents give: offset j + 2 (of its own corrected sample), slicer wander j + 3,
    DFE j + 4 (tap k of the symbol j + 3 + k), FFE j + 7, AGC j + 10 (blind: X of line j + 4), echo tap k
    j + 12 + k and the tail gain j + 16. Counted to the error of the cursor that the change reaches, these
    are the documents' loop delays (AGC 10 + p, echo tap k 12 + p + k).

    With a leak shift the echo canceller leaks as its unit document states: one coefficient per leak step
    in round robin, taps 0 to 79 and then g, a tap by floor(w / 2^l) of its own LSBs and g by floor(g / 2^l)
    LSBs of its accumulator. The schedule runs from line 0, as the RTL's does once the leakage is on, but a
    held loop takes no leak. The words of taps and g after each of snapshot_lines are returned, with the
    largest step magnitudes D and D_g of the drift bound.
    """
    count = len(samples)
    blind_lines = min(blind_lines, count)
    p = config.main_pos
    level = float(config.slicer_level)
    threshold = float(config.slicer_level // 2)
    target = float(config.agc_target)
    bulk = config.bulk_delay
    tail = TailPole(config.tail_word)

    shifts = {
        "ec": phase_shifts("SCHED_EC_TRACK", count, blind_lines, True, hold_lines, start_gear),
        "ffe": phase_shifts("SCHED_FFE", count, blind_lines, False, hold_lines, start_gear),
        "dfe": phase_shifts("SCHED_DFE", count, blind_lines, False, hold_lines, start_gear),
        "agc": phase_shifts("SCHED_AGC", count, blind_lines, False, hold_lines, start_gear),
        "bw": phase_shifts("SCHED_BW", count, blind_lines, True, hold_lines, start_gear),
    }
    steps = {name: np.where(values > 0, 2.0 ** -values.astype(float), 0.0).tolist()
             for name, values in shifts.items()}
    ec_step = steps["ec"]
    error_shift = shifts["ec"][np.minimum(np.arange(count) + EC_DELAY - 1, count - 1)]
    ffe_step = steps["ffe"]
    dfe_step = steps["dfe"]
    agc_step = steps["agc"]
    bw_step = steps["bw"]
    pad = bulk + EC_TAPS + 32
    symbols = np.concatenate([np.zeros(pad), np.asarray(tx_symbols, float)])
    u = np.concatenate([np.zeros(pad), tail.regressor(np.asarray(tx_symbols, float), bulk)])

    # Tail step of the error of index j, on the u of its cursor sample j - p
    tail_factor = tail.step(error_shift, u[pad - p : pad - p + count], training=False)
    tail_factor = np.where(error_shift > 0, tail_factor, 0.0).tolist()
    x_line = np.zeros(count + pad)
    x_sign = np.zeros(count + pad)
    decisions = np.zeros(count + pad)
    partial = np.zeros(count + EC_TAPS + 1)
    feedback = np.zeros(count + DFE_TAPS + 1)

    taps = np.array(start.echo_taps, float)
    tail_gain = float(start.tail_gain)
    offset_loop = OffsetLoop(gear_rows("SCHED_OFS")[3][0], start.offset)
    gain = float(start.gain)
    ffe = np.array(start.ffe, float)
    ffe[p] = 1.0
    dfe = np.array(start.dfe, float)
    wander = float(start.wander)
    training_wander = float(start.training_wander)

    leak_shift = config.leak_shift
    leak_count = 0
    leak_pointer = 0
    leak_reload = max(config.leak_interval - 1, 0)
    largest_step = 0.0
    largest_tail_step = 0.0
    snapshots = {}
    wanted = set(snapshot_lines)

    z_out = np.zeros(count)
    e_out = np.zeros(count)
    estimate_out = np.zeros(count)
    gain_out = np.zeros(count)
    sample_list = np.asarray(samples, float).tolist()
    u_list = u[pad:].tolist()
    symbol_list = symbols.tolist()
    errors = [0.0] * count
    clip = TailErrorClip()
    bounded = [0.0] * count
    x_list = [0.0] * count
    decision_list = [0.0] * (count + 1)

    for m in range(count):
        value = offset_loop.correct(sample_list[m], m >= hold_lines)

        # Leak step: one coefficient per leak_interval adaptation cycles, which skips its LMS term
        leaked = -1
        if leak_shift and m >= blind_lines:
            if leak_count == 0:
                leaked = leak_pointer
                leak_pointer = (leak_pointer + 1) % (EC_TAPS + 1)
                leak_count = leak_reload
            else:
                leak_count -= 1
            if ec_step[m] == 0:
                leaked = -1

        # Echo canceller update from the error of index m - 12, regressor of its cursor sample
        j = m - EC_DELAY
        if j >= blind_lines:
            error = errors[j]
            cursor = pad + j - p - bulk
            kept = taps[leaked] if 0 <= leaked < EC_TAPS else 0.0
            step = ec_step[m] * error
            largest_step = max(largest_step, abs(step))
            taps += step * symbols[cursor - EC_TAPS + 1 : cursor + 1][::-1]
            if 0 <= leaked < EC_TAPS:
                taps[leaked] = kept - math.floor(kept * EC_COEF_ONE / 2**leak_shift) / EC_COEF_ONE
            np.minimum(taps, EC_COEF_LIMIT, out=taps)
            np.maximum(taps, -EC_COEF_LIMIT, out=taps)
        j = m - TAIL_DELAY
        if tail.enabled and leaked == EC_TAPS:
            tail_gain -= math.floor(tail_gain * EC_COEF_ONE / 2**leak_shift) / (EC_COEF_ONE * EC_TAIL_GAIN_ONE)
        elif tail.enabled and j >= max(p, blind_lines):
            step = tail_factor[j] * bounded[j] * u_list[j - p]
            largest_tail_step = max(largest_tail_step, abs(step))
            tail_gain += step
        tail_gain = min(max(tail_gain, -EC_COEF_LIMIT), EC_COEF_LIMIT)
        if m in wanted:
            snapshots[m] = (taps * EC_COEF_ONE, tail_gain * EC_COEF_ONE)

        # Transposed chain and tail term
        newest = symbol_list[pad + m - bulk]
        if newest > 0:
            partial[m : m + EC_TAPS] += taps
        elif newest < 0:
            partial[m : m + EC_TAPS] -= taps
        estimate = math.floor(float(partial[m]) + tail_gain * u_list[m] + 0.5)
        estimate = min(max(estimate, -SAMPLE_LIMIT), SAMPLE_LIMIT - 1)
        estimate_out[m] = estimate
        residual = min(max(value - estimate - training_wander, -SAMPLE_LIMIT), SAMPLE_LIMIT - 1)

        # AGC: blind on the level of X, decision-directed on the error of index m - 10
        blind = m < blind_lines
        if blind:
            j = m - AGC_BLIND_DELAY
            if j >= 0:
                level_error = 4.0 * (abs(x_list[j]) - target)
                gain -= agc_step[m] * level_error / 512.0
        else:
            j = m - AGC_DELAY
            if j >= blind_lines:
                gain -= agc_step[m] * errors[j] * decision_list[max(j - p, 0)] / 512.0
        gain = min(max(gain, 0.0), AGC_GAIN_LIMIT)
        gain_out[m] = gain
        x = min(max(math.floor(residual * gain / 4.0 + 0.5), -X_LIMIT), X_LIMIT - 1)
        x_line[pad + m] = x
        x_list[m] = x
        x_sign[pad + m] = 1.0 if x > 0 else (-1.0 if x < 0 else 0.0)

        # FFE: sign-data LMS with the anchored main tap, blind on the outer decisions only
        j = m - FFE_DELAY
        if j >= 0 and (j >= blind_lines or decision_list[max(j - p, 0)]):
            regressor = x_sign[pad + j - FFE_TAPS + 1 : pad + j + 1][::-1]
            ffe -= ffe_step[m] * errors[j] / 512.0 * regressor
            np.minimum(ffe, FFE_COEF_LIMIT, out=ffe)
            np.maximum(ffe, -FFE_COEF_LIMIT, out=ffe)
            ffe[p] = 1.0
        y = math.floor(4.0 * float(ffe @ x_line[pad + m - FFE_TAPS + 1 : pad + m + 1][::-1]))
        y = min(max(y, -Z_LIMIT), Z_LIMIT - 1)

        # Slicer wander and DFE taps
        j = m - BW_DELAY
        if j >= blind_lines:
            wander += bw_step[m] * errors[j]
            wander = min(max(wander, -WANDER_LIMIT), WANDER_LIMIT)
        j = m - DFE_DELAY
        if j >= 0:
            increment = dfe_step[m] * errors[j]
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

        # Bound of g's error, with the level of the bounded errors up to m - 2
        bounded[m] = clip.clip(error)
        if m >= 1:
            clip.update(bounded[m - 1])

    return {
        "z": z_out,
        "d": decisions[pad - p : pad - p + count],
        "e": e_out,
        "gain": gain_out,
        "taps": taps,
        "tail_gain": tail_gain,
        "offset": offset_loop.accumulator / 1024,
        "ffe": ffe,
        "dfe": dfe,
        "wander": wander,
        "snapshots": snapshots,
        "estimate": estimate_out,
        "largest_step": largest_step * EC_COEF_ONE,
        "largest_tail_step": largest_tail_step * EC_COEF_ONE * EC_TAIL_GAIN_ONE,
    }
