from dataclasses import dataclass, field

import numpy as np

from . import params as P

K_DM = 4148.808  # dispersion constant, s MHz^2 cm^3 / pc
SPECTRUM_SECONDS = 64e-6


@dataclass
class Band:
    f_lo: float  # MHz, lowest channel centre is above this edge
    f_hi: float
    nchan: int

    def centres(self):
        """Channel centre frequencies, channel 0 at the top of the band."""
        width = (self.f_hi - self.f_lo) / self.nchan
        return self.f_hi - (np.arange(self.nchan) + 0.5) * width


def cold_plasma_coef(band, dm_step, decim):
    """Delay per DM step in decimated samples (float), zero for the lowest channel."""
    f = band.centres()
    f_low = f.min()
    lead = K_DM * dm_step * (f_low**-2.0 - f**-2.0)
    return lead / (SPECTRUM_SECONDS * decim)


def dm_step_for(band, decim, max_delay, last_trial):
    """DM step that puts the deepest delay of the last trial at max_delay samples."""
    unit = cold_plasma_coef(band, 1.0, decim).max()
    return max_delay / (unit * last_trial)


def coef_words(coef_float):
    words = np.round(np.asarray(coef_float) * 65536.0).astype(np.int64)
    return np.clip(words, 0, (1 << 24) - 1)


@dataclass
class Pulse:
    at: int  # input slot in which the pulse ends in the channel with delay 0
    trial: int  # DM trial index of the plan
    width: int  # decimated samples
    amplitude: float  # per-channel, per input spectrum, in noise sigmas


@dataclass
class Sky:
    nchan: int
    n: int
    mean: float
    sigma: float
    rng: np.random.Generator
    data: np.ndarray = field(init=False)
    signal: np.ndarray = field(init=False)

    def __post_init__(self):
        self.data = self.rng.normal(self.mean, self.sigma, size=(self.n, self.nchan))
        self.signal = np.zeros((self.n, self.nchan))

    def add_pulse(self, pulse, delays_in, decim):
        """Add a dispersed top-hat pulse, delays_in in input spectra per channel."""
        width_in = pulse.width * decim
        for channel in range(self.nchan):
            end = pulse.at - int(delays_in[channel])
            start = end - width_in + 1
            lo = max(start, 0)
            hi = min(end + 1, self.n)
            if lo < hi:
                self.signal[lo:hi, channel] += pulse.amplitude * self.sigma

    def add_cw(self, channels, amplitude, period, duty):
        """On-off modulated carriers in the given channels."""
        phase = (np.arange(self.n) % period) < duty * period
        for channel in channels:
            self.data[phase, channel] += amplitude * self.sigma

    def add_impulses(self, every, amplitude, offset=0):
        """Broadband impulses of one input spectrum."""
        rows = np.arange(offset, self.n, every)
        self.data[rows, :] += amplitude * self.sigma
        return rows

    def kill_channel(self, channel, start):
        self.data[start:, channel] = self.mean
        self.signal[start:, channel] = 0.0

    def powers(self, row):
        values = np.round(self.data[row] + self.signal[row])
        return np.clip(values, 0, 255).astype(np.uint8)


def beats_of(slot_powers, count, nbeats_exact, beats, idle_first, beat_idle, rng):
    """Beats (idle, tlast, tuser, tdata) of one spectrum."""
    words = slot_powers.view(np.uint64) if slot_powers.size % 8 == 0 else None
    nbeats = beats or nbeats_exact
    out = []
    for index in range(nbeats):
        word = int(words[index]) if index < nbeats_exact else int(rng.integers(0, 1 << 63))
        idle = idle_first if index == 0 else (int(rng.integers(0, beat_idle + 1)) if beat_idle else 0)
        tuser = count if index == 0 else int(rng.integers(0, 1 << 48))
        out.append((idle, int(index == nbeats - 1), tuser & P.COUNT_MASK, word))
    return out
