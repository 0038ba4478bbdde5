#!/usr/bin/env python3
"""SQNR of the design's range-Doppler cube against a double-precision NumPy model."""
import os
import sys

import numpy as np

REQUIRED_DB = 60.0


def load(folder):
    meta = {}
    with open(os.path.join(folder, "meta.txt")) as fh:
        for line in fh:
            key, value = line.split()
            meta[key] = int(value)
    r, nc, n_d, loops, n_tx = (meta[k] for k in ("range_bins", "chirps", "doppler", "loops", "n_tx"))
    channels = 16 * n_tx

    raw = np.fromfile(os.path.join(folder, "input.bin"), dtype="<i2")
    if raw.size != nc * 16 * r * 2:
        raise ValueError("input.bin holds %d values, expected %d" % (raw.size, nc * 16 * r * 2))
    samples = (raw[0::2] + 1j * raw[1::2]).reshape(nc, 16, r)

    windows = np.fromfile(os.path.join(folder, "windows.bin"), dtype="<i2")
    if windows.size != r + loops:
        raise ValueError("windows.bin holds %d values, expected %d" % (windows.size, r + loops))

    words = np.fromfile(os.path.join(folder, "cube.bin"), dtype="<u4")
    if words.size != r * n_d * channels:
        raise ValueError("cube.bin holds %d samples, expected %d" % (words.size, r * n_d * channels))
    i = (words & 0xFFFF).astype(np.uint16).view(np.int16).astype(np.float64)
    q = (words >> 16).astype(np.uint16).view(np.int16).astype(np.float64)
    cube = (i + 1j * q).reshape(r, n_d, channels)
    return meta, samples, windows[:r] / 32768.0, windows[r:] / 32768.0, cube


def reference(meta, samples, range_window, doppler_window):
    r, n_d, loops, n_tx = (meta[k] for k in ("range_bins", "doppler", "loops", "n_tx"))
    spectra = np.fft.fft(samples * range_window, axis=2)
    out = np.zeros((r, n_d, 16 * n_tx), dtype=np.complex128)
    for t in range(n_tx):
        padded = np.zeros((n_d, 16, r), dtype=np.complex128)
        padded[:loops] = spectra[t::n_tx][:loops] * doppler_window[:, None, None]
        out[:, :, 16 * t : 16 * (t + 1)] = np.transpose(np.fft.fft(padded, axis=0), (2, 0, 1))
    return out / 2.0 ** (meta["max_exponent"] + meta["dop_shift"])


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "."
    try:
        meta, samples, range_window, doppler_window, cube = load(folder)
    except (OSError, ValueError, KeyError) as error:
        print("FAIL reference data unusable: %s" % error)
        print("0 passed, 1 failed")
        return 1

    ref = reference(meta, samples, range_window, doppler_window)
    noise = np.sum(np.abs(cube - ref) ** 2)
    signal = np.sum(np.abs(ref) ** 2)
    sqnr = float("inf") if noise == 0 else 10.0 * np.log10(signal / noise)
    peak = np.unravel_index(np.argmax(np.abs(ref)), ref.shape)
    print("full-scale target: peak at range bin %d, Doppler bin %d; largest exponent %d, dop_shift %d"
          % (peak[0], peak[1], meta["max_exponent"], meta["dop_shift"]))
    print("peak magnitude: design %.1f, NumPy %.1f" % (abs(cube[peak]), abs(ref[peak])))
    ok = sqnr >= REQUIRED_DB
    print("%s SQNR of the range-Doppler cube %.1f dB (at least %.0f dB)" % ("ok  " if ok else "FAIL", sqnr, REQUIRED_DB))
    print("%d passed, %d failed" % (1 if ok else 0, 0 if ok else 1))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
