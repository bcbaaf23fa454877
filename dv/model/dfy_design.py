"""Ideal fixed coefficients: Wiener echo taps and the MMSE FFE, DFE and AGC gain."""

from dataclasses import dataclass, field

import numpy as np
from scipy import linalg
from scipy.signal import fftconvolve as signal_fftconvolve

from dfy_channel import SAMPLE_PER_CODE, SYMBOL_VARIANCE, TICKS_PER_UI, autocorrelation

EC_TAPS = 80
FFE_TAPS = 16
DFE_TAPS = 12
EC_COEF_FRAC = 10
EC_COEF_MAX = (1 << 23) - 1
FFE_COEF_ONE = 16384
FFE_COEF_MAX = (1 << 15) - 1
FFE_ACC_SHIFT = 8
DFE_ACC_SHIFT = 6
DFE_ACC_MAX = (1 << 19) - 1
AGC_GAIN_ONE = 1024
AGC_GAIN_MAX = (1 << 14) - 1
X_MAX = 511
SLICER_LEVEL = 512
AGC_TARGET = 100
FFE_MAIN_POS = 3
EC_BULK = 2


@dataclass
class Scenario:
    role: str = "slave"
    pi_code: int = 0
    fe_offset_ui: float = 0.0
    ppm: float = 0.0
    agc_gain: int = AGC_GAIN_ONE
    agc_blind_gain: int = AGC_GAIN_ONE
    ffe_main_pos: int = FFE_MAIN_POS
    ffe_main_value: int = FFE_COEF_ONE
    slicer_level: int = SLICER_LEVEL
    bulk_delay: int = EC_BULK
    ofs_mode: int = 1
    gear: int = 3
    lock_phase: float = 0.0
    offset: float = 0.0
    detector_slope: float = 0.0
    ec: list = field(default_factory=lambda: [0] * EC_TAPS)
    ffe: list = field(default_factory=lambda: [0] * FFE_TAPS)
    dfe: list = field(default_factory=lambda: [0] * DFE_TAPS)

    # Real-valued views of the coefficient words
    def echo_sample_units(self):
        return np.array(self.ec, float) / (1 << EC_COEF_FRAC)

    # The filters use the top bits of each accumulator, an arithmetic shift that rounds down
    def ffe_values(self):
        return np.floor(np.array(self.ffe, float) / (1 << FFE_ACC_SHIFT))

    def dfe_values(self):
        return np.floor(np.array(self.dfe, float) / (1 << DFE_ACC_SHIFT))

    def gain(self):
        return self.agc_gain / AGC_GAIN_ONE

    def write(self, path, header):
        lines = [header]
        for key in ("role", "pi_code", "fe_offset_ui", "ppm", "agc_gain", "agc_blind_gain", "ffe_main_pos", "ffe_main_value",
                    "slicer_level", "bulk_delay", "ofs_mode", "gear", "offset", "lock_phase", "detector_slope"):
            value = getattr(self, key)
            lines.append(f"{key} {value:.6f}" if isinstance(value, float) else f"{key} {value}")
        for key in ("ec", "ffe", "dfe"):
            lines.append(key + " " + " ".join(str(int(word)) for word in getattr(self, key)))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    @classmethod
    def read(cls, path):
        scenario = cls()
        with open(path) as handle:
            for line in handle:
                if not line.strip() or line.startswith("#"):
                    continue
                key, *values = line.split()
                if key in ("ec", "ffe", "dfe"):
                    setattr(scenario, key, [int(value) for value in values])
                elif key == "role":
                    scenario.role = values[0]
                elif key in ("fe_offset_ui", "ppm", "offset", "lock_phase", "detector_slope"):
                    setattr(scenario, key, float(values[0]))
                elif hasattr(scenario, key):
                    setattr(scenario, key, int(values[0]))
        return scenario


def wiener_taps(symbol_autocorr, cross, taps):
    """Wiener FIR for a Toeplitz regressor: symbol autocorrelation and symbol-to-target correlation."""
    return linalg.solve_toeplitz(symbol_autocorr[:taps], cross[:taps])


def mm_lock_tick(profile, span=40):
    """Stable zero of the Mueller-Muller S-curve nearest the far-end peak, in ticks after launch.

    With correct decisions the detector mean at a sampling instant t is 2/3 (h(t + T) - h(t - T)) on the
    front-end output, so the loop settles where the first pre- and postcursor are equal and the curve falls.
    """
    full = np.zeros(TICKS_PER_UI * span)
    for phase in range(TICKS_PER_UI):
        full[phase::TICKS_PER_UI] = profile.far_taps(phase, length=span)
    curve = np.zeros_like(full)
    curve[TICKS_PER_UI:-TICKS_PER_UI] = full[2 * TICKS_PER_UI:] - full[: -2 * TICKS_PER_UI]
    peak = int(np.argmax(np.abs(profile.fe)))
    zeros = []
    for tick in range(max(TICKS_PER_UI, peak - TICKS_PER_UI), min(len(full) - TICKS_PER_UI - 1, peak + TICKS_PER_UI)):
        if curve[tick] > 0 >= curve[tick + 1]:
            zeros.append(tick + curve[tick] / (curve[tick] - curve[tick + 1]))
    if not zeros:
        raise ValueError(f"{profile.name}: no stable Mueller-Muller zero within one UI of the peak")
    lock = min(zeros, key=lambda tick: abs(tick - peak))
    slope = (curve[int(lock) - 2] - curve[int(lock) + 3]) / 5 * SYMBOL_VARIANCE
    return lock, slope


def master_pi_code(seed):
    # Keep the code below the wrap so the force walks up from 0 without a slip
    return 8 + (23 * seed) % 56


@dataclass
class Design:
    scenario: Scenario
    far_phase: int
    cursor_index: int
    echo_phase: int
    echo_sample: np.ndarray
    lock_tick: float
    detector_slope: float
    predicted_snr_db: float
    unquantized_snr_db: float
    residual_echo_db: float
    x_peak: float
    notes: list


def noise_autocorrelation(profile, echo_residual, gain, lags):
    white = (profile.noise_rms * 512) ** 2 + 1 / 12 + 1 / (12 * gain * gain)
    xtalk = autocorrelation(profile.xtalk_taps(), lags)
    echo = SYMBOL_VARIANCE * autocorrelation(echo_residual, lags)
    total = xtalk + echo
    total[0] += white
    return total


def equalizer_normal_equations(far, noise, delay, level):
    """Covariance of [u(n..n-15), -a(n-delay-1..n-delay-12)] and its correlation with level * a(n-delay)."""
    lags = FFE_TAPS
    far_corr = SYMBOL_VARIANCE * autocorrelation(far, lags)
    r_uu = linalg.toeplitz(far_corr + noise[:lags])
    r_ua = np.zeros((FFE_TAPS, DFE_TAPS))
    for k in range(FFE_TAPS):
        for j in range(DFE_TAPS):
            index = delay + 1 + j - k
            r_ua[k, j] = -SYMBOL_VARIANCE * far[index] if 0 <= index < len(far) else 0.0
    r_aa = SYMBOL_VARIANCE * np.eye(DFE_TAPS)
    matrix = np.block([[r_uu, r_ua], [r_ua.T, r_aa]])
    cross = np.zeros(FFE_TAPS + DFE_TAPS)
    for k in range(FFE_TAPS):
        index = delay - k
        cross[k] = level * SYMBOL_VARIANCE * far[index] if 0 <= index < len(far) else 0.0
    target_power = level * level * SYMBOL_VARIANCE
    return matrix, cross, target_power


def blind_gain_word(profile, far, echo_residual, target=AGC_TARGET):
    """AGC gain at which the mean of abs(X) equals the blind target.

    The far end is drawn as random ternary symbols through its response, and the noise, crosstalk and
    residual echo as one Gaussian of the same power. The draw has a fixed seed, so the word is repeatable.
    """
    rng = np.random.default_rng(1)
    count = 200000
    symbols = rng.integers(-1, 2, count + len(far) - 1).astype(float)
    signal = signal_fftconvolve(symbols, far, mode="valid")[:count]
    noise_power = noise_autocorrelation(profile, echo_residual, 1.0, 1)[0]
    level = np.mean(np.abs(signal + rng.normal(0.0, np.sqrt(noise_power), count)))
    return int(np.clip(round(target / level * AGC_GAIN_ONE), 1, AGC_GAIN_MAX))


def mse_of(theta, matrix, cross, target_power):
    return float(theta @ matrix @ theta - 2 * theta @ cross + target_power)


def solve_ideal(profile, role, ppm=0.0, seed=None, phase_rule="peak"):
    scenario = Scenario(role=role, ppm=ppm)
    notes = []
    level = scenario.slicer_level
    main_pos = scenario.ffe_main_pos

    # Sampling phase at the far-end peak, or where the timing loop will settle
    far_phase, cursor_index = profile.cursor()
    lock_tick, detector_slope = mm_lock_tick(profile)
    if phase_rule == "mm":
        far_phase = int(round(lock_tick)) % TICKS_PER_UI
        cursor_index = int(round(lock_tick)) // TICKS_PER_UI
    scenario.lock_phase = lock_tick % TICKS_PER_UI
    scenario.offset = profile.adc_offset * 512 * SAMPLE_PER_CODE
    if role == "master":
        scenario.pi_code = master_pi_code(int(profile.keys.get("seed", seed or 0)))
        echo_phase = scenario.pi_code
    else:
        scenario.pi_code = 0
        echo_phase = 0
    scenario.fe_offset_ui = ((scenario.pi_code - far_phase) % TICKS_PER_UI) / TICKS_PER_UI

    # Echo taps: Wiener solution on white ternary symbols, in SAMPLE units
    echo = profile.echo_lags(echo_phase) * SAMPLE_PER_CODE
    bulk = scenario.bulk_delay
    symbol_autocorr = np.zeros(EC_TAPS)
    symbol_autocorr[0] = SYMBOL_VARIANCE
    echo_taps = wiener_taps(symbol_autocorr, SYMBOL_VARIANCE * echo[bulk : bulk + EC_TAPS], EC_TAPS)
    words = np.clip(np.round(echo_taps * (1 << EC_COEF_FRAC)), -EC_COEF_MAX - 1, EC_COEF_MAX)
    scenario.ec = [int(word) for word in words]
    residual = echo.copy()
    residual[bulk : bulk + EC_TAPS] -= words / (1 << EC_COEF_FRAC)
    residual /= SAMPLE_PER_CODE
    residual_echo_db = 10 * np.log10(np.sum(residual**2) / np.sum(echo**2) * SAMPLE_PER_CODE**2)

    # Joint FFE and DFE, free scale first, then the AGC gain from the anchored main tap
    far = profile.far_taps(far_phase)
    delay = main_pos + cursor_index
    gain = 1.0
    for _ in range(2):
        noise = noise_autocorrelation(profile, residual, gain, FFE_TAPS)
        matrix, cross, target_power = equalizer_normal_equations(far, noise, delay, level)
        theta = linalg.solve(matrix, cross, assume_a="pos")
        main_gamma = scenario.ffe_main_value / FFE_COEF_ONE
        gain = theta[main_pos] / (4 * main_gamma)
    unquantized_snr = 10 * np.log10(target_power / mse_of(theta, matrix, cross, target_power))

    agc_word = int(np.clip(round(gain * AGC_GAIN_ONE), 1, AGC_GAIN_MAX))
    if agc_word != round(gain * AGC_GAIN_ONE):
        notes.append(f"AGC gain {gain:.3f} saturated")
    scenario.agc_gain = agc_word
    scenario.agc_blind_gain = blind_gain_word(profile, far, residual)
    gain_q = agc_word / AGC_GAIN_ONE

    # Re-solve with the quantized gain, main tap held
    free = [k for k in range(FFE_TAPS + DFE_TAPS) if k != main_pos]
    fixed_value = 4 * gain_q * main_gamma
    reduced = matrix[np.ix_(free, free)]
    reduced_cross = cross[free] - matrix[free, main_pos] * fixed_value
    theta_free = linalg.solve(reduced, reduced_cross, assume_a="pos")
    theta = np.zeros(FFE_TAPS + DFE_TAPS)
    theta[free] = theta_free
    theta[main_pos] = fixed_value

    ffe = np.round(theta[:FFE_TAPS] / (4 * gain_q) * FFE_COEF_ONE)
    ffe[main_pos] = scenario.ffe_main_value
    if np.any(np.abs(ffe) > FFE_COEF_MAX):
        notes.append("FFE coefficient saturated")
    ffe = np.clip(ffe, -FFE_COEF_MAX - 1, FFE_COEF_MAX)
    dfe = np.clip(np.round(theta[FFE_TAPS:] * (1 << DFE_ACC_SHIFT)), -DFE_ACC_MAX - 1, DFE_ACC_MAX)
    scenario.ffe = [int(value) << FFE_ACC_SHIFT for value in ffe]
    scenario.dfe = [int(value) for value in dfe]

    quantized = np.concatenate([ffe / FFE_COEF_ONE * 4 * gain_q, dfe / (1 << DFE_ACC_SHIFT)])
    predicted = 10 * np.log10(target_power / mse_of(quantized, matrix, cross, target_power))

    # Peak at the AGC output: far end plus residual echo, worst-case sum of magnitudes
    x_peak = gain_q * (np.sum(np.abs(far)) + np.sum(np.abs(residual)))
    if x_peak > X_MAX:
        notes.append(f"AGC output can reach {x_peak:.0f} LSB on a worst-case pattern")

    scenario.detector_slope = detector_slope * gain_q
    return Design(scenario, far_phase, cursor_index, echo_phase, echo_taps, lock_tick, detector_slope * gain_q, predicted, unquantized_snr,
                  residual_echo_db, x_peak, notes)
