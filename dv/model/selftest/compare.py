"""Compares the model self-test's outputs with NumPy and independent Python renditions."""

import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import float_ref  # noqa: E402

SQNR_TARGET_DB = 60.0
failures = 0


def check(ok, what):
    global failures
    print(f"{'pass' if ok else 'FAIL':6s} {what}")
    if not ok:
        failures += 1


def rnd(x, s):
    return x if s == 0 else (x + (1 << (s - 1))) >> s


def sat16(x):
    return max(-32768, min(32767, x))


def round_away(v):
    return int(math.floor(abs(v) + 0.5)) * (1 if v >= 0 else -1)


# fft, written again from the algorithm's text

TWIDDLE = []
for i in range(1024):
    TWIDDLE.append((min(32767, round_away(32768 * math.cos(2 * math.pi * i / 1024))),
                    min(32767, round_away(32768 * math.sin(2 * math.pi * i / 1024)))))


def tw(y, p, m):
    if p == 0:
        return y
    c, s = TWIDDLE[p * 1024 // m]
    return (rnd(y[0] * c + y[1] * s, 15), rnd(y[1] * c - y[0] * s, 15))


def fft_exact(values, log2n):
    n = 1 << log2n
    x = list(values)
    m = n
    while m >= 4:
        q = m // 4
        for base in range(0, n, m):
            for j in range(q):
                a0, a1, a2, a3 = x[base + j], x[base + j + q], x[base + j + 2 * q], x[base + j + 3 * q]
                b0 = (a0[0] + a2[0], a0[1] + a2[1])
                b2 = (a0[0] - a2[0], a0[1] - a2[1])
                b1 = (a1[0] + a3[0], a1[1] + a3[1])
                b3 = (a1[0] - a3[0], a1[1] - a3[1])
                x[base + j] = (b0[0] + b1[0], b0[1] + b1[1])
                x[base + j + q] = tw((b0[0] - b1[0], b0[1] - b1[1]), 2 * j, m)
                x[base + j + 2 * q] = tw((b2[0] + b3[1], b2[1] - b3[0]), j, m)
                x[base + j + 3 * q] = tw((b2[0] - b3[1], b2[1] + b3[0]), 3 * j, m)
        m //= 4
    if log2n % 2:
        for i in range(n // 2):
            e, o = x[2 * i], x[2 * i + 1]
            x[2 * i] = (e[0] + o[0], e[1] + o[1])
            x[2 * i + 1] = (e[0] - o[0], e[1] - o[1])
    out = [None] * n
    for k in range(n):
        out[k] = x[int(format(k, f"0{log2n}b")[::-1], 2)]
    return out


def fft_checks(data):
    table = np.fromfile(os.path.join(data, "twiddles.bin"), dtype=np.int64).reshape(-1, 2)
    check([tuple(t) for t in table.tolist()] == TWIDDLE, "twiddle table equals the formula evaluated in Python")
    for log2n in range(5, 11):
        n = 1 << log2n
        for kind in ("random", "tone", "bound"):
            raw = np.fromfile(os.path.join(data, f"fft_{log2n}_{kind}.bin"), dtype=np.int64).reshape(n, 4)
            x = [(int(a), int(b)) for a, b in raw[:, :2]]
            y = [(int(a), int(b)) for a, b in raw[:, 2:]]
            check(fft_exact(x, log2n) == y, f"fft {n} {kind}: model equals the Python rendition bit for bit")
            reference = np.fft.fft(raw[:, 0] + 1j * raw[:, 1])
            sqnr = float_ref.sqnr_db(reference, raw[:, 2] + 1j * raw[:, 3])
            check(sqnr >= SQNR_TARGET_DB, f"fft {n} {kind}: SQNR {sqnr:.1f} dB against numpy.fft (at least {SQNR_TARGET_DB:.0f})")


def crc_checks(data):
    with open(os.path.join(data, "crc.txt")) as f:
        for line in f:
            fields = [int(v) for v in line.split()]
            count, crc, words = fields[0], fields[1], fields[2:]
            expected = zlib.crc32(np.asarray(words, dtype="<u4").tobytes()) & 0xFFFFFFFF
            check(crc == expected and len(words) == count, f"crc32 of {count} words equals zlib.crc32 ({crc:08x})")


def cordic_checks(data):
    gain = 1.0
    for i in range(16):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    rows = np.loadtxt(os.path.join(data, "cordic.txt"), dtype=np.int64, ndmin=2)
    bad = []
    worst_magnitude = worst_phase = 0.0
    for i, q, magnitude, phase in rows.tolist():
        size = math.hypot(i, q)
        # 16 truncated shifts each move the vector by at most sqrt(2) before the gain
        magnitude_bound = 1 + 16 * math.sqrt(2) * gain / 8
        error = abs(magnitude - 0.5 * gain * size)
        if size > 1000:
            worst_magnitude = max(worst_magnitude, error)
        if error > magnitude_bound:
            bad.append((i, q, magnitude, phase, "magnitude"))
        if size == 0:
            continue
        # angle table rounding (15 entries) plus truncation error over the smallest vector
        phase_bound = 7.5 + 0.5 + 65536 / (2 * math.pi) * (math.atan(2.0**-15) + 16 * math.sqrt(2) / (4 * size))
        reference = (math.atan2(q, i) * 65536 / (2 * math.pi)) % 65536
        difference = abs(((phase - reference) + 32768) % 65536 - 32768)
        if size > 1000:
            worst_phase = max(worst_phase, difference)
        if difference > phase_bound:
            bad.append((i, q, magnitude, phase, "phase"))
    print(f"info   CORDIC worst error for |y'| > 1000: magnitude {worst_magnitude:.2f} LSB, phase {worst_phase:.2f} of 65,536")
    for b in bad[:10]:
        print(f"       outside the bound: {b}")
    check(not bad, f"CORDIC magnitude and phase of {len(rows)} vectors within the error bound of numpy's hypot and atan2")


def parabolic_checks(data):
    rows = np.loadtxt(os.path.join(data, "parabolic.txt"), dtype=np.int64, ndmin=2)
    bad = []
    for lo, p0, hi, offset in rows.tolist():
        q = 2 * (2 * p0 - lo - hi)
        if q <= 0:
            ok = offset == 0
        else:
            vertex = (hi - lo) / q
            expected = max(-128.0, min(128.0, 256.0 * vertex))
            ok = abs(offset - expected) < 1.0 and (offset == 0 or (offset > 0) == (vertex > 0))
        if not ok:
            bad.append((lo, p0, hi, offset))
    for b in bad[:10]:
        print(f"       mismatch: {b}")
    check(not bad, f"parabolic offset of {len(rows)} triples within 1/256 bin of the floating-point vertex")


def cfar_reference(m, r_bins, d_bins, mode, comb, gr, tr, gd, td, k_range, k_dop, alpha, max_dets):
    def estimate(sides, t, k):
        sides = [s for s in sides if s is not None]
        if len(sides) == 1:
            cells = sorted(sides[0])
            if mode == 3:
                return cells[(k + 1) // 2 - 1]
            return sum(cells) // t
        s1, s2 = sum(sides[0]), sum(sides[1])
        if mode == 0:
            return (s1 + s2) // (2 * t)
        if mode == 1:
            return max(s1, s2) // t
        if mode == 2:
            return min(s1, s2) // t
        return sorted(sides[0] + sides[1])[k - 1]

    kept, over = [], 0
    for r in range(r_bins):
        for d in range(d_bins):
            lead = [m[r - i][d] for i in range(gr + 1, gr + tr + 1)] if r - gr - tr >= 0 else None
            trail = [m[r + i][d] for i in range(gr + 1, gr + tr + 1)] if r + gr + tr < r_bins else None
            z_range = estimate([lead, trail], tr, k_range)
            below = [m[r][(d - i) % d_bins] for i in range(gd + 1, gd + td + 1)]
            above = [m[r][(d + i) % d_bins] for i in range(gd + 1, gd + td + 1)]
            z_dop = estimate([below, above], td, k_dop)
            z = [max(z_range, z_dop), min(z_range, z_dop), (z_range + z_dop) // 2, z_range][comb]
            if not m[r][d] * 256 > alpha * z:
                continue
            neighbours = [m[rr][(d + dd) % d_bins] for rr in (r - 1, r, r + 1) for dd in (-1, 0, 1)
                          if 0 <= rr < r_bins and not (rr == r and dd == 0)]
            if any(v > m[r][d] for v in neighbours):
                continue
            if len(kept) >= max_dets:
                over += 1
                continue
            kept.append((r, d, m[r][d], z, m[r - 1][d] if r > 0 else 0, m[r + 1][d] if r + 1 < r_bins else 0,
                         m[r][(d - 1) % d_bins], m[r][(d + 1) % d_bins]))
    return kept, over


def cfar_checks(data):
    with open(os.path.join(data, "cfar.txt")) as f:
        lines = f.read().splitlines()
    names = ["CA", "GO", "SO", "OS"]
    combs = ["max", "min", "mean", "range"]
    for n in range(0, len(lines), 3):
        head = [int(v) for v in lines[n].split()[1:]]
        r_bins, d_bins, mode, comb, gr, tr, gd, td, k_range, k_dop, alpha, max_dets, over = head
        flat = [int(v) for v in lines[n + 1].split()]
        m = [flat[r * d_bins:(r + 1) * d_bins] for r in range(r_bins)]
        fields = [int(v) for v in lines[n + 2].split()]
        model = [tuple(fields[1 + 8 * i:9 + 8 * i]) for i in range(fields[0])]
        kept, expected_over = cfar_reference(m, r_bins, d_bins, mode, comb, gr, tr, gd, td, k_range, k_dop, alpha, max_dets)
        check(model == kept and over == expected_over,
              f"cfar {names[mode]}, combine {combs[comb]}, guard {gr}/{gd}, training {tr}/{td}, max {max_dets}: "
              f"{len(kept)} detections and {expected_over} over the maximum agree with the Python rendition")


def rst_taps():
    """Both filters from the DFE coefficient table of the specification."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "doc", "dfe_coefficients.rst")
    with open(path) as f:
        lines = [line.strip() for line in f]
    start = next(n for n, line in enumerate(lines) if line.startswith(".. list-table:: DFE filter taps"))
    cells = []
    for line in lines[start:]:
        if line.startswith("* -") or line.startswith("-"):
            cells.append(line.lstrip("*").strip()[1:].strip())
    rows = [cells[n:n + 3] for n in range(0, len(cells), 3)][1:]
    halfband = [int(row[1].replace(",", "")) for row in rows if row[1]]
    polyphase = [int(row[2].replace(",", "")) for row in rows if row[2]]
    return halfband, polyphase


def response_db(taps, frequencies):
    """Magnitude response in dB at frequencies given as fractions of the input rate."""
    k = np.arange(len(taps))
    h = np.asarray(taps, dtype=np.float64) / 32768.0
    return np.array([20 * np.log10(abs(np.sum(h * np.exp(-2j * np.pi * f * k))) + 1e-300) for f in frequencies])


def decimate(taps, x):
    out = []
    for m in range(len(x) // 2):
        acc_i = acc_q = 0
        for k, h in enumerate(taps):
            n = 2 * m + 1 - k
            if n >= 0:
                acc_i += h * x[n][0]
                acc_q += h * x[n][1]
        out.append((sat16(rnd(acc_i, 15)), sat16(rnd(acc_q, 15))))
    return out


def dfe_checks(data):
    halfband, polyphase = rst_taps()
    with open(os.path.join(data, "dfe_taps.txt")) as f:
        model_taps = [[int(v) for v in line.split()] for line in f.read().splitlines()]
    check(model_taps == [halfband, polyphase],
          f"DFE taps of the generated header equal the specification's table ({len(halfband)} and {len(polyphase)} taps)")
    for name, taps in (("half-band", halfband), ("polyphase", polyphase)):
        check(sum(taps) == 32768 and taps == taps[::-1], f"{name} filter symmetric with DC gain 1")
    grid = np.linspace(0, 0.5, 2001)
    hb = response_db(halfband, grid)
    pp = response_db(polyphase, grid)
    hb_stop, hb_pass = -hb[grid >= 0.4].max(), np.ptp(hb[grid <= 0.1])
    pp_stop, pp_pass = -pp[grid >= 0.3].max(), np.ptp(pp[grid <= 0.2])
    print(f"info   half-band: {hb_stop:.1f} dB from 0.4, ripple {hb_pass:.3f} dB to 0.1; "
          f"polyphase: {pp_stop:.1f} dB from 0.3, ripple {pp_pass:.3f} dB to 0.2 (of the input rate)")
    check(hb_stop >= 62.5 and pp_stop >= 63.4, "filter attenuation at least the table text's figures (62.6 and 63.5 dB)")

    for dec in (1, 2, 4):
        with open(os.path.join(data, f"dfe_{dec}.txt")) as f:
            lines = f.read().splitlines()
        r_bins, dec_factor, dc_shift, blank_len, blank_thresh, chirps = [int(v) for v in lines[0].split()]
        iq = [tuple(int(v) for v in lines[1 + k].split()) for k in range(16)]
        full_scale, blanked = [int(v) for v in lines[17].split()]
        length = r_bins * dec_factor
        raw_in = np.fromfile(os.path.join(data, f"dfe_{dec}_in.bin"), dtype=np.int64).reshape(chirps, 16, length, 2)
        raw_out = np.fromfile(os.path.join(data, f"dfe_{dec}_out.bin"), dtype=np.int64).reshape(chirps, 16, r_bins, 2)
        notch = [[0, 0] for _ in range(16)]
        ok = True
        count_full = count_blank = 0
        for c in range(chirps):
            for rx in range(16):
                x = [(int(a), int(b)) for a, b in raw_in[c, rx]]
                hits = [n for n, (i, q) in enumerate(x)
                        if blank_thresh and (abs(i) >= blank_thresh or abs(q) >= blank_thresh)]
                count_full += sum(1 for i, q in x if i in (-32768, 32767) or q in (-32768, 32767))
                y = []
                for n, (i, q) in enumerate(x):
                    if hits:
                        k = min(abs(n - h) for h in hits)
                        if k <= blank_len:
                            i, q = rnd(i * 4096 * k, 15), rnd(q * 4096 * k, 15)
                            count_blank += 1
                    if dc_shift:
                        mi, mq = notch[rx]
                        i_out, q_out = sat16(i - rnd(mi, 16)), sat16(q - rnd(mq, 16))
                        notch[rx] = [mi + ((i * 65536 - mi) >> dc_shift), mq + ((q * 65536 - mq) >> dc_shift)]
                        i, q = i_out, q_out
                    a, b = iq[rx]
                    y.append((i, sat16(rnd(a * q + b * i, 14))))
                if dec_factor == 4:
                    y = decimate(halfband, y)
                if dec_factor >= 2:
                    y = decimate(polyphase, y)
                ok = ok and y == [(int(a), int(b)) for a, b in raw_out[c, rx]]
        check(ok, f"DFE with D = {dec_factor}: blanking, DC notch, I/Q correction and decimation of {chirps} chirps "
                  "equal the Python rendition")
        check((full_scale, blanked) == (count_full, count_blank),
              f"DFE with D = {dec_factor}: {full_scale} samples at full scale and {blanked} blanked, as counted in Python")


def sqnr_checks(data):
    names = sorted(f[5:-11] for f in os.listdir(data) if f.startswith("sqnr_") and f.endswith("_params.bin"))
    check(len(names) > 0, "end-to-end SQNR cases present")
    for name in names:
        params = np.fromfile(os.path.join(data, f"sqnr_{name}_params.bin"), dtype=np.int16).astype(np.int64)
        r_bins, n_tx, loops, n_d, dop_shift, e_max = params[:6].tolist()
        chirps = n_tx * loops
        range_window = params[6 + chirps:6 + chirps + r_bins]
        doppler_window = params[6 + chirps + r_bins:6 + chirps + r_bins + loops]
        raw = np.fromfile(os.path.join(data, f"sqnr_{name}_input.bin"), dtype=np.int16).astype(np.float64)
        frame = (raw[0::2] + 1j * raw[1::2]).reshape(chirps, 16, r_bins)
        rd = np.fromfile(os.path.join(data, f"sqnr_{name}_rd.bin"), dtype=np.int16).astype(np.float64)
        model = (rd[0::2] + 1j * rd[1::2]).reshape(r_bins, n_d, 16 * n_tx)
        reference = float_ref.range_doppler_map(frame, range_window, doppler_window, n_tx, loops, n_d, e_max + dop_shift)
        sqnr = float_ref.sqnr_db(reference, model)
        check(sqnr >= SQNR_TARGET_DB,
              f"full-scale target {name}: SQNR {sqnr:.1f} dB through range FFT with BFP and Doppler FFT "
              f"against double precision (at least {SQNR_TARGET_DB:.0f})")


def tdm_gather_checks(data):
    flat = np.fromfile(os.path.join(data, "tdm_gather.bin"), dtype=np.int64)
    at, cells, worst, bad = 0, 0, 0.0, []
    while at < len(flat):
        n_tx, n_d, d = (int(v) for v in flat[at:at + 3])
        rows = flat[at + 3:at + 3 + 64 * n_tx].reshape(16 * n_tx, 4).astype(np.float64)
        at += 3 + 64 * n_tx
        raw = rows[:, 0] + 1j * rows[:, 1]
        model = rows[:, 2] + 1j * rows[:, 3]
        reference = float_ref.tdm_compensate(raw, d, n_tx, n_d)
        # phase index rounded to 1/2,048 turn, twiddles to 1/65,536, one rounding and saturation per component
        bound = np.abs(raw) * (np.pi / 1024 + 2.0**-14) + 1.0
        reference = np.clip(reference.real, -32768, 32767) + 1j * np.clip(reference.imag, -32768, 32767)
        error = np.abs(model - reference)
        worst = max(worst, float(np.max(error / (np.abs(raw) + 1))))
        if np.any(error > bound):
            bad.append((n_tx, n_d, d))
        cells += 1
    print(f"info   TDM compensation: worst error {worst:.5f} of the sample magnitude over {cells} cells")
    for b in bad[:10]:
        print(f"       outside the bound: n_tx {b[0]}, N_d {b[1]}, d {b[2]}")
    check(cells > 0 and not bad, f"TDM compensation of {cells} cells within the phase-index rounding of the floating-point rotation")


def ddm_cfar_checks(data):
    with open(os.path.join(data, "ddm_cfar.txt")) as f:
        lines = f.read().splitlines()
    names = ["CA", "GO", "SO", "OS"]
    for n in range(0, len(lines), 3):
        head = [int(v) for v in lines[n].split()[1:]]
        r_bins, n_d, bands, mode, comb, gr, tr, gd, td, k_range, k_dop, alpha, max_dets, over, n_tx = head[:15]
        shifts = head[15:15 + n_tx]
        width = n_d // bands
        flat = [int(v) for v in lines[n + 1].split()]
        m = [flat[r * n_d:(r + 1) * n_d] for r in range(r_bins)]
        folded = [[min(2**32 - 1, sum(m[r][u + k * width] for k in range(bands))) for u in range(width)] for r in range(r_bins)]
        kept, expected_over = cfar_reference(folded, r_bins, width, mode, comb, gr, tr, gd, td, k_range, k_dop, alpha, max_dets)
        expected = []
        for r, u, f_cell, z, r_lo, r_hi, d_lo, d_hi in kept:
            q, _ = float_ref.band_search(np.array(m, dtype=np.float64), r, u, bands, shifts)
            # the floating-point search is exact here, sums stay below 2^53
            expected.append((r, u, u + q * width, q, f_cell, z, r_lo, r_hi, d_lo, d_hi))
        fields = [int(v) for v in lines[n + 2].split()]
        model = [tuple(fields[1 + 10 * i:11 + 10 * i]) for i in range(fields[0])]
        check(model == expected and over == expected_over,
              f"DDM cfar {names[mode]}, combine {comb}, shifts {shifts}, max {max_dets}: {len(expected)} detections with "
              f"fold, band search and order equal to the Python rendition")


def ddm_frame_checks(data):
    names = sorted(f[4:-11] for f in os.listdir(data) if f.startswith("ddm_") and f.endswith("_params.bin"))
    check(len(names) > 0, "full-scale DDM cases present")
    for name in names:
        params = np.fromfile(os.path.join(data, f"ddm_{name}_params.bin"), dtype=np.int16).astype(np.int64)
        r_bins, loops, n_d, dop_shift, e_max, n_tx = params[:6].tolist()
        shifts = params[6:6 + n_tx].tolist()
        range_window = params[6 + n_tx:6 + n_tx + r_bins]
        doppler_window = params[6 + n_tx + r_bins:6 + n_tx + r_bins + loops]
        raw = np.fromfile(os.path.join(data, f"ddm_{name}_input.bin"), dtype=np.int16).astype(np.float64)
        frame = (raw[0::2] + 1j * raw[1::2]).reshape(loops, 16, r_bins)
        rd = np.fromfile(os.path.join(data, f"ddm_{name}_rd.bin"), dtype=np.int16).astype(np.float64)
        model = (rd[0::2] + 1j * rd[1::2]).reshape(r_bins, n_d, 16)
        reference = float_ref.ddm_range_doppler_map(frame, range_window, doppler_window, loops, n_d, e_max + dop_shift)
        sqnr = float_ref.sqnr_db(reference, model)
        check(sqnr >= SQNR_TARGET_DB,
              f"full-scale DDM target {name}: SQNR {sqnr:.1f} dB through range FFT with BFP and Doppler FFT "
              f"against double precision (at least {SQNR_TARGET_DB:.0f})")
        gathered = np.fromfile(os.path.join(data, f"ddm_{name}_gather.bin"), dtype=np.int64)
        step = 2 + 32 * n_tx
        same = len(gathered) > 0 and len(gathered) % step == 0
        for at in range(0, len(gathered), step):
            r, d = int(gathered[at]), int(gathered[at + 1])
            x = gathered[at + 2:at + step].astype(np.float64)
            same = same and np.array_equal(x[0::2] + 1j * x[1::2], float_ref.gather(model, r, d, n_tx, True, shifts))
        check(same, f"DDM gather of {len(gathered) // step} detections of {name} equals the NumPy gather")


def main():
    steps = (fft_checks, crc_checks, cordic_checks, parabolic_checks, cfar_checks, dfe_checks, sqnr_checks,
             tdm_gather_checks, ddm_cfar_checks, ddm_frame_checks)
    if len(sys.argv) == 3:
        steps = tuple(step for step in steps if step.__name__ == sys.argv[2])
    if len(sys.argv) not in (2, 3) or not steps:
        print("usage: compare.py <data folder> [step]")
        return 2
    data = sys.argv[1]
    print("model self-test, Python part")
    for step in steps:
        try:
            step(data)
        except (OSError, ValueError, IndexError, StopIteration) as error:
            check(False, f"{step.__name__}: {error}")
    print(f"model self-test, Python part: {failures} failure{'' if failures == 1 else 's'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
