"""Channel profiles, line and AFE as the testbench applies them."""

import pathlib

import numpy as np
from scipy import signal

SYMBOL_PERIOD = 15e-9
TICKS_PER_UI = 128
ADC_SCALE = 512.0
SAMPLE_PER_CODE = 4.0
AFE_LATENCY = 2
SYMBOL_VARIANCE = 2.0 / 3.0


class Profile:
    def __init__(self, path):
        self.path = pathlib.Path(path)
        self.keys = {}
        fe = []
        echo = []
        target = None
        for line in self.path.read_text().splitlines():
            if not line or line.startswith("#"):
                continue
            if line in ("fe", "echo"):
                target = fe if line == "fe" else echo
                continue
            if target is not None:
                target.append(float(line))
                continue
            key, _, value = line.partition(" ")
            self.keys[key] = value.strip()
        self.fe = np.array(fe)
        self.echo = np.array(echo)
        self.name = self.keys["name"]
        self.hp_corner_hz = float(self.keys["hp_corner_hz"])
        self.adc_offset = float(self.keys["adc_offset"])
        self.noise_rms = float(self.keys["noise_rms"])
        self.xtalk_rms = float(self.keys["xtalk_rms"])
        self.xtalk_pole = float(self.keys["xtalk_pole"])

    @property
    def hp_alpha(self):
        return 1.0 - np.exp(-2 * np.pi * self.hp_corner_hz * SYMBOL_PERIOD)

    def high_pass(self, samples):
        alpha = self.hp_alpha
        return signal.lfilter([1 - alpha, -(1 - alpha)], [1, -(1 - alpha)], samples)

    def tail_length(self):
        # Long enough for the coupling tail to fall 80 dB
        return int(min(400000, max(4096, 9.2 / self.hp_alpha)))

    def cursor(self):
        """Peak tick of the far-end response: sampling phase and cursor symbol index."""
        peak = int(np.argmax(np.abs(self.fe)))
        return peak % TICKS_PER_UI, peak // TICKS_PER_UI

    def far_taps(self, phase, with_high_pass=True, length=None):
        """Far-end response in ADC codes, one value per UI at the given tick phase."""
        taps = self.fe[phase::TICKS_PER_UI] * ADC_SCALE
        length = length or (self.tail_length() if with_high_pass else len(taps))
        out = np.zeros(length)
        out[: min(length, len(taps))] = taps[:length]
        return self.high_pass(out) if with_high_pass else out

    def echo_lags(self, echo_phase, with_high_pass=True, length=None):
        """Echo in ADC codes against the lag in clocks from tx_symbol to adc_data.

        tx_symbol in cycle t is launched at edge t+1 and the sample of cycle j is on adc_data in
        cycle j+2, so lag n reads the response (n - 3) UI plus the echo phase after launch.
        """
        length = length or (self.tail_length() if with_high_pass else len(self.echo) // TICKS_PER_UI + 4)
        out = np.zeros(length)
        first = 1 + AFE_LATENCY
        taps = self.echo[echo_phase::TICKS_PER_UI] * ADC_SCALE
        count = min(len(taps), length - first)
        out[first : first + count] = taps[:count]
        return self.high_pass(out) if with_high_pass else out

    def xtalk_taps(self, length=None):
        length = length or self.tail_length()
        pole = self.xtalk_pole
        impulse = np.zeros(length)
        impulse[0] = 1.0
        shaped = signal.lfilter([np.sqrt(1 - pole * pole)], [1, -pole], impulse)
        return self.high_pass(shaped) * self.xtalk_rms * ADC_SCALE


def autocorrelation(taps, lags):
    """sum_n taps[n] taps[n+k] for k in 0..lags-1."""
    size = 1 << int(np.ceil(np.log2(2 * len(taps))))
    spectrum = np.fft.rfft(taps, size)
    full = np.fft.irfft(np.abs(spectrum) ** 2, size)
    return full[:lags]


def simulate_line(profile, far_symbols, tx_symbols, far_phase, echo_phase, seed):
    """Fixed-phase line and ADC with the testbench's noise model, for self-checks of the model."""
    count = len(tx_symbols)
    rng = np.random.default_rng(seed)
    far = signal.lfilter(profile.far_taps(far_phase, with_high_pass=False), 1, far_symbols)
    echo = signal.lfilter(profile.echo_lags(echo_phase, with_high_pass=False), 1, tx_symbols)
    pole = profile.xtalk_pole
    xtalk = signal.lfilter([np.sqrt(1 - pole * pole)], [1, -pole], rng.standard_normal(count))
    line = far + echo + xtalk * profile.xtalk_rms * ADC_SCALE
    volts = (profile.high_pass(line) / ADC_SCALE + profile.adc_offset
             + profile.noise_rms * rng.standard_normal(count))
    codes = np.clip(np.round(volts * ADC_SCALE), -512, 511).astype(int)
    return codes, profile.high_pass(echo)
