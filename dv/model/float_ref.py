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


def ddm_range_doppler_map(frame, range_window, doppler_window, loops, n_d, scale_log2=0):
    """Range-Doppler cube of a DDM frame, indexed [r, d, rx].

    frame holds complex samples indexed [chirp, receiver, sample], chirp l being
    loop l with every transmitter sending on it.
    """
    frame = np.asarray(frame, dtype=np.complex128)
    chirps, receivers, range_bins = frame.shape
    spectra = np.fft.fft(frame * window_value(range_window)[:range_bins], axis=2)
    padded = np.zeros((n_d, receivers, range_bins), dtype=np.complex128)
    padded[:loops] = spectra[:loops] * window_value(doppler_window)[:loops, None, None]
    doppler = np.fft.fft(padded, axis=0)
    return np.transpose(doppler, (2, 0, 1)) / float(2**scale_log2)


def signed_bin(d, n_d):
    """Signed Doppler bin of natural index d."""
    return d - n_d if d >= n_d // 2 else d


def tdm_compensate(samples, d, n_tx, n_d):
    """Removes the transmitter-slot phase 2 pi d_s t / (N_d n_tx) from the V samples of one cell."""
    x = np.asarray(samples, dtype=np.complex128)
    t = np.arange(len(x)) // 16
    return x * np.exp(-2j * np.pi * signed_bin(d, n_d) * t / (n_d * n_tx))


def power_map(cube):
    """Non-coherent sum over the channel axis of a cube indexed [r, d, v]."""
    return np.sum(np.abs(np.asarray(cube)) ** 2, axis=2)


def fold(power, bands):
    """Folded map F[r, u] = sum over the bands of M[r, u + k W], without saturation."""
    power = np.asarray(power, dtype=np.float64)
    range_bins, n_d = power.shape
    return power.reshape(range_bins, bands, n_d // bands).sum(axis=1)


def band_search(power, r, u, bands, shifts):
    """Band shift q and the residues E(q) of a detection at (r, u) for band table entries shifts."""
    power = np.asarray(power, dtype=np.float64)
    width = power.shape[1] // bands
    offsets = [s // width for s in shifts]
    residues = []
    for q in range(bands):
        occupied = {(q + b) % bands for b in offsets}
        residues.append(sum(power[r, u + k * width] for k in range(bands) if k not in occupied))
    return int(np.argmin(residues)), residues


def gather(cube, r, d, n_tx, ddm, shifts=()):
    """The V = 16 n_tx samples of a detection at true Doppler bin d, TDM-compensated in TDM."""
    cube = np.asarray(cube)
    n_d = cube.shape[1]
    if ddm:
        return np.array([cube[r, (d + shifts[v // 16]) % n_d, v % 16] for v in range(16 * n_tx)])
    return tdm_compensate(cube[r, d, : 16 * n_tx], d, n_tx, n_d)
