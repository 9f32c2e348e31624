# ============================================================================
# channel.py : multipath, fading, noise and offset channel models
# ============================================================================

from dataclasses import dataclass

import numpy as np

# ----------------------------------------------------------------------------
# Tapped-delay profiles
# ----------------------------------------------------------------------------
# Powers in dB and delays in microseconds as listed in Table I of "A Channel
# Estimation Using Least Square Fitting for OFDMA Downlink Partial Usage of
# Subchannels" (Section IV). The paper's text labels row 1 Pedestrian A and
# its figure captions label it Pedestrian B. Its figures match ITU Pedestrian B.
PROFILES = {
    "pedestrian": {
        "power_db": (-3.9, -4.8, -8.8, -11.9, -11.7, -27.8),
        "delay_us": (0.0, 0.2, 0.8, 1.2, 2.3, 3.7),
        "doppler_hz": 25.56,
    },
    "vehicular_a": {
        "power_db": (-3.1, -4.1, -12.1, -13.1, -18.1, -23.1),
        "delay_us": (0.0, 0.31, 0.71, 1.09, 1.73, 2.51),
        "doppler_hz": 255.56,
    },
    "flat": {
        "power_db": (0.0,),
        "delay_us": (0.0,),
        "doppler_hz": 0.0,
    },
}

# Subcarrier spacing of the reference document's system (10 MHz, 1024 points)
REFERENCE_SPACING_HZ = 10e6 / 1024

INTERP_HALF = 8


def profile_taps(name):
    """Linear tap powers (normalized to a total of one) and delays in seconds."""
    profile = PROFILES[name]
    power = 10 ** (np.asarray(profile["power_db"]) / 10)
    return power / power.sum(), np.asarray(profile["delay_us"]) * 1e-6


def fractional_delay(delay):
    """Windowed-sinc kernel for a delay in samples, offset by INTERP_HALF."""
    taps = np.arange(2 * INTERP_HALF + 1)
    offset = taps - INTERP_HALF - (delay - np.floor(delay))
    window = 0.5 + 0.5 * np.cos(np.pi * offset / (INTERP_HALF + 1))
    kernel = np.sinc(offset) * window
    return int(np.floor(delay)), kernel


# ----------------------------------------------------------------------------
# Fading
# ----------------------------------------------------------------------------
def jakes_gains(doppler_hz, sample_rate, count, rng, sinusoids=16):
    """Unit-power Rayleigh gain by a sum of sinusoids with random arrival angles."""
    if doppler_hz == 0:
        phase = rng.uniform(0, 2 * np.pi)
        return np.full(count, np.exp(1j * phase))
    time = np.arange(count) / sample_rate
    angle = rng.uniform(0, 2 * np.pi, sinusoids)
    phase = rng.uniform(0, 2 * np.pi, sinusoids)
    doppler = 2 * np.pi * doppler_hz * np.cos(angle)
    gains = np.exp(1j * (np.outer(time, doppler) + phase)).sum(axis=1)
    return gains / np.sqrt(sinusoids)


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------
@dataclass
class ChannelConfig:
    profile: str = "flat"
    sample_rate: float = None
    doppler_hz: float = None
    static: bool = False
    rayleigh: bool = True
    snr_db: float = None
    cfo_subcarriers: float = 0.0
    timing_offset: int = 0
    rank_one: bool = False
    seed: int = 11


class Channel:
    """Per receive antenna and layer tapped-delay channel.

    The impulse response of each antenna-layer pair is a set of fractional
    delay kernels, delayed by INTERP_HALF samples so it is causal. Gains fade
    sample by sample. Reference responses are the mean gain over a window,
    which is the part of a time-varying channel that reaches the diagonal of
    the FFT output."""

    def __init__(self, config, num_ant, num_layer, fft_size):
        self.config = config
        self.num_ant = num_ant
        self.num_layer = num_layer
        self.fft_size = fft_size
        self.rng = np.random.default_rng(config.seed)
        if config.sample_rate is None:
            self.sample_rate = fft_size * REFERENCE_SPACING_HZ
        else:
            self.sample_rate = config.sample_rate
        power, delay = profile_taps(config.profile)
        self.tap_power = power
        self.tap_delay = delay * self.sample_rate
        doppler = PROFILES[config.profile]["doppler_hz"] if config.doppler_hz is None else config.doppler_hz
        self.doppler_hz = 0.0 if config.static else doppler
        self.bulk_delay = INTERP_HALF if config.profile != "flat" else 0
        self.gains = None

    def _draw_gains(self, count):
        shape = (self.num_ant, self.num_layer, len(self.tap_power), count)
        gains = np.zeros(shape, dtype=complex)
        for ant in range(self.num_ant):
            for layer in range(self.num_layer):
                for tap, power in enumerate(self.tap_power):
                    if self.config.rayleigh:
                        fading = jakes_gains(self.doppler_hz, self.sample_rate, count, self.rng)
                    else:
                        fading = np.full(count, np.exp(1j * self.rng.uniform(0, 2 * np.pi)))
                    gains[ant, layer, tap] = np.sqrt(power) * fading
        if self.config.rank_one:
            gains[:, 1:] = gains[:, :1]
        return gains

    def apply(self, layers):
        """Received samples (antennas x samples) before noise, offset and delay."""
        layers = np.atleast_2d(layers)
        count = layers.shape[1]
        self.gains = self._draw_gains(count)
        received = np.zeros((self.num_ant, count), dtype=complex)
        for tap, delay in enumerate(self.tap_delay):
            if self.config.profile == "flat":
                shift, kernel = 0, np.array([1.0])
            else:
                shift, kernel = fractional_delay(delay)
            for layer in range(self.num_layer):
                delayed = np.convolve(layers[layer], kernel)[:count]
                delayed = np.concatenate([np.zeros(shift, dtype=complex), delayed])[:count]
                for ant in range(self.num_ant):
                    received[ant] += self.gains[ant, layer, tap] * delayed
        return received

    def impair(self, received):
        """Add AWGN (unit RE power reference), frequency offset and timing offset."""
        config = self.config
        received = np.array(received, dtype=complex)
        count = received.shape[1]
        if config.cfo_subcarriers:
            phase = 2 * np.pi * config.cfo_subcarriers / self.fft_size * np.arange(count)
            received *= np.exp(1j * phase)[None, :]
        if config.snr_db is not None:
            sigma = np.sqrt(10 ** (-config.snr_db / 10) / 2)
            received += sigma * (self.rng.standard_normal(received.shape) + 1j * self.rng.standard_normal(received.shape))
        if config.timing_offset:
            lead = np.zeros((self.num_ant, config.timing_offset), dtype=complex)
            if config.snr_db is not None:
                lead += sigma * (self.rng.standard_normal(lead.shape) + 1j * self.rng.standard_normal(lead.shape))
            received = np.concatenate([lead, received], axis=1)
        return received

    def noise_variance(self):
        if self.config.snr_db is None:
            return 0.0
        return 10 ** (-self.config.snr_db / 10)

    def response(self, useful_start, window_start):
        """Reference response (antennas x layers x subcarriers) of a symbol whose
        useful part starts at useful_start, seen through an FFT window that
        starts at window_start. Both are transmit sample indices, before the
        timing offset."""
        size = self.fft_size
        bins = np.arange(size)
        sc_bins = (np.arange(size) + size // 2) % size
        start = max(window_start, 0)
        stop = min(start + size, self.gains.shape[-1])
        mean_gain = self.gains[..., start:stop].mean(axis=-1)
        freq = np.zeros((self.num_ant, self.num_layer, size), dtype=complex)
        for tap, delay in enumerate(self.tap_delay):
            if self.config.profile == "flat":
                kernel_response = np.ones(size, dtype=complex)
            else:
                shift, kernel = fractional_delay(delay)
                taps = np.zeros(size, dtype=complex)
                positions = (np.arange(len(kernel)) + shift) % size
                np.add.at(taps, positions, kernel)
                kernel_response = np.fft.fft(taps)
            freq += mean_gain[:, :, tap, None] * kernel_response[None, None, :]

        # window position against the useful part
        ramp = np.exp(2j * np.pi * bins * (window_start - useful_start) / size)
        return freq[..., sc_bins] * ramp[sc_bins]


def flat_response(num_ant, num_layer, fft_size, seed=3):
    """A random static flat channel, useful where only the chain's arithmetic matters."""
    rng = np.random.default_rng(seed)
    values = (rng.standard_normal((num_ant, num_layer)) + 1j * rng.standard_normal((num_ant, num_layer))) / np.sqrt(2)
    return np.repeat(values[:, :, None], fft_size, axis=2)
