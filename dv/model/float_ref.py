"""Double-precision references for the reference model's tests."""

import numpy as np


def window_value(entries):
    """Window entries in signed 1.15 as floating point."""
    return np.asarray(entries, dtype=np.float64) / 32768.0


def chirp_fft(samples, window=None):
    """Spectrum of one chirp, optionally windowed with 1.15 entries."""
    x = np.asarray(samples, dtype=np.complex128)
    if window is not None:
        x = x * window_value(window)[: len(x)]
    return np.fft.fft(x)


def range_doppler_map(frame, range_window, doppler_window, n_tx, loops, n_d, scale_log2=0):
    """Range-Doppler-channel cube of a TDM frame.

    frame holds complex samples indexed [chirp, receiver, sample], chirp c being
    loop c // n_tx of transmitter c % n_tx. The result is indexed [r, d, v] with
    v = 16 t + rx, like the range-Doppler cube in memory, and divided by
    2 ** scale_log2.
    """
    frame = np.asarray(frame, dtype=np.complex128)
    chirps, receivers, range_bins = frame.shape
    spectra = np.fft.fft(frame * window_value(range_window)[:range_bins], axis=2)
    channels = receivers * n_tx
    cube = np.zeros((range_bins, n_d, channels), dtype=np.complex128)
    w = window_value(doppler_window)[:loops]
    for t in range(n_tx):
        loop_data = spectra[t::n_tx][:loops]
        padded = np.zeros((n_d, receivers, range_bins), dtype=np.complex128)
        padded[:loops] = loop_data * w[:, None, None]
        doppler = np.fft.fft(padded, axis=0)
        cube[:, :, receivers * t : receivers * (t + 1)] = np.transpose(doppler, (2, 0, 1))
    return cube / float(2**scale_log2)


def sqnr_db(reference, test):
    """Signal to quantization-noise ratio of test against reference, in dB."""
    reference = np.asarray(reference, dtype=np.complex128)
    error = np.asarray(test, dtype=np.complex128) - reference
    noise = np.sum(np.abs(error) ** 2)
    if noise == 0:
        return float("inf")
    return 10.0 * np.log10(np.sum(np.abs(reference) ** 2) / noise)
