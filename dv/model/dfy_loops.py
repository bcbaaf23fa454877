"""Echo canceller and baseline-wander loops in echo training, far end silent."""

import numpy as np
from scipy import signal

from dfy_chain import gear_shifts
from dfy_design import EC_TAPS

# Training residual reaches the canceller LAT_FE_RESIDUAL cycles after its sample
TRAIN_DELAY = 3


def train_echo(tx_symbols, echo, gear_cycles, bulk=2, wander=True):
    """Residual in ADC LSBs of the canceller plus wander correction, gears stepped as the test does.

    The canceller is the delayed LMS of the unit document, w_k += 2^-s r[m] s[m - bulk - k], with the
    residual of the sample TRAIN_DELAY + 1 cycles back. The wander correction is a first-order LMS on
    the same residual, bw += 2^-s r, subtracted with the estimate.
    """
    ec_shifts = gear_shifts("SCHED_EC_TRAIN")
    bw_shifts = gear_shifts("SCHED_BW")
    count = len(tx_symbols)
    gear_of = np.full(count, len(gear_cycles), dtype=int)
    edge = 0
    for gear, cycles in enumerate(gear_cycles):
        gear_of[edge : edge + cycles] = gear
        edge += cycles
    gear_of = np.minimum(gear_of, 3)

    taps = np.zeros(EC_TAPS)
    history = np.zeros(EC_TAPS + bulk + TRAIN_DELAY + 2)
    pending = []
    correction = 0.0
    residual = np.zeros(count)
    for m in range(count):
        history = np.roll(history, 1)
        history[0] = tx_symbols[m]
        regressor = history[bulk : bulk + EC_TAPS]
        value = echo[m] - taps @ regressor - correction
        residual[m] = value

        # Delayed update
        pending.append((value, regressor.copy()))
        if len(pending) > TRAIN_DELAY:
            error, old_regressor = pending.pop(0)
            taps += 2.0 ** -ec_shifts[gear_of[m]] * error * old_regressor
        if wander:
            correction += 2.0 ** -bw_shifts[gear_of[m]] * value
    return residual


def synthetic_echo(profile, symbols, seed):
    rng = np.random.default_rng(seed)
    tx_symbols = rng.integers(-1, 2, symbols).astype(float)
    return tx_symbols, signal.lfilter(profile.echo_lags(0), 1, tx_symbols)
