import numpy as np
from scipy.signal import lfilter


def dedisperse_float(data, delays):
    """Sum over channels of data[t - delay[c], c] for every t, zero before the start.

    data is [time, channel] float, delays an integer sample delay per channel.
    """
    n, nchan = data.shape
    out = np.zeros(n)
    for channel in range(nchan):
        shift = int(delays[channel])
        if shift < n:
            out[shift:] += data[: n - shift, channel]
    return out


def boxcar_peak(series, width, lo, hi):
    """Largest sum of width consecutive samples ending in lo..hi-1."""
    sums = lfilter(np.ones(width), [1.0], series)  # sums[t] covers series[t - width + 1 .. t]
    return float(np.max(sums[lo:hi]))


def matched_filter_snr(data, mean, sigma, delays, width, lo, hi):
    """Ideal S/N of a top-hat pulse: exact delays, true width, true noise."""
    nchan = data.shape[1]
    series = dedisperse_float((data - mean) / sigma, delays)
    return boxcar_peak(series, width, lo, hi) / np.sqrt(nchan * width)
