#include "prs_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <stdexcept>

namespace prs {

namespace {

int32_t round_away(double x) { return int32_t(x < 0 ? -std::floor(-x + 0.5) : std::floor(x + 0.5)); }

int64_t largest_of(const Cpx &x) { return std::max(std::llabs(x.i), std::llabs(x.q)); }

Cpx add(Cpx a, Cpx b) { return {a.i + b.i, a.q + b.q}; }
Cpx sub(Cpx a, Cpx b) { return {a.i - b.i, a.q - b.q}; }
Cpx minus_j(Cpx b) { return {b.q, -b.i}; }
Cpx plus_j(Cpx b) { return {-b.q, b.i}; }

unsigned bit_reverse(unsigned k, unsigned bits) {
  unsigned r = 0;
  for (unsigned b = 0; b < bits; ++b) r |= ((k >> b) & 1u) << (bits - 1 - b);
  return r;
}

}  // namespace

const std::array<Twiddle, 1024> &twiddles() {
  static const std::array<Twiddle, 1024> table = [] {
    std::array<Twiddle, 1024> t{};
    const double pi = std::acos(-1.0);
    for (unsigned i = 0; i < 1024; ++i) {
      t[i].c = std::min(32767, round_away(32768.0 * std::cos(2.0 * pi * i / 1024.0)));
      t[i].s = std::min(32767, round_away(32768.0 * std::sin(2.0 * pi * i / 1024.0)));
    }
    return t;
  }();
  return table;
}

Cpx twiddle_multiply(Cpx y, unsigned p, unsigned m) {
  if (p == 0) return y;
  const Twiddle &w = twiddles()[p * 1024 / m];
  Cpx out;
  out.i = rnd(y.i * w.c + y.q * w.s, 15);
  out.q = rnd(y.q * w.c - y.i * w.s, 15);
  return out;
}

int64_t fft_fixed(std::vector<Cpx> &x, unsigned log2n) {
  const unsigned n = 1u << log2n;
  if (x.size() != n) throw std::invalid_argument("fft_fixed: size differs from 2^log2n");
  int64_t largest = 0;
  for (const Cpx &v : x) largest = std::max(largest, largest_of(v));

  // radix-2^2 stages
  for (unsigned m = n; m >= 4; m /= 4) {
    for (unsigned base = 0; base < n; base += m) {
      for (unsigned j = 0; j < m / 4; ++j) {
        Cpx a0 = x[base + j], a1 = x[base + j + m / 4], a2 = x[base + j + m / 2], a3 = x[base + j + 3 * m / 4];
        Cpx b0 = add(a0, a2), b2 = sub(a0, a2);
        Cpx b1 = add(a1, a3), b3 = sub(a1, a3);
        Cpx sum = add(b0, b1), diff = sub(b0, b1);
        Cpx lower = add(b2, minus_j(b3)), upper = add(b2, plus_j(b3));
        for (const Cpx &v : {b0, b1, b2, b3, sum, diff, lower, upper}) largest = std::max(largest, largest_of(v));
        x[base + j] = sum;
        x[base + j + m / 4] = twiddle_multiply(diff, 2 * j, m);
        x[base + j + m / 2] = twiddle_multiply(lower, j, m);
        x[base + j + 3 * m / 4] = twiddle_multiply(upper, 3 * j, m);
        for (unsigned q = 0; q < 4; ++q) largest = std::max(largest, largest_of(x[base + j + q * m / 4]));
      }
    }
  }

  // trailing radix-2 stage
  if (log2n & 1u) {
    for (unsigned i = 0; i < n / 2; ++i) {
      Cpx even = x[2 * i], odd = x[2 * i + 1];
      x[2 * i] = add(even, odd);
      x[2 * i + 1] = sub(even, odd);
      largest = std::max({largest, largest_of(x[2 * i]), largest_of(x[2 * i + 1])});
    }
  }

  // natural order
  std::vector<Cpx> natural(n);
  for (unsigned k = 0; k < n; ++k) natural[k] = x[bit_reverse(k, log2n)];
  x.swap(natural);
  return largest;
}

bool fits27(int64_t largest) { return largest < kFft27Limit; }

unsigned rfft_chirp(const Profile &p, const Channels &in, Channels &out, int64_t *largest) {
  std::array<std::vector<Cpx>, kReceivers> spectrum;
  int64_t peak = 0, seen = 0;
  for (unsigned rx = 0; rx < kReceivers; ++rx) {
    if (in[rx].size() != p.R) throw std::invalid_argument("rfft_chirp: input length differs from R");
    std::vector<Cpx> x(p.R);
    for (unsigned n = 0; n < p.R; ++n) {
      x[n].i = sat16(rnd(int64_t(in[rx][n].i) * p.range_window[n], 15));
      x[n].q = sat16(rnd(int64_t(in[rx][n].q) * p.range_window[n], 15));
    }
    seen = std::max(seen, fft_fixed(x, p.range_log2));
    for (const Cpx &v : x) peak = std::max(peak, largest_of(v));
    spectrum[rx].swap(x);
  }

  // block floating point
  unsigned e = 0;
  while (peak >= (int64_t(1) << (15 + e))) ++e;
  for (unsigned rx = 0; rx < kReceivers; ++rx) {
    out[rx].resize(p.R);
    for (unsigned r = 0; r < p.R; ++r) {
      out[rx][r].i = int16_t(sat16(rnd(spectrum[rx][r].i, e)));
      out[rx][r].q = int16_t(sat16(rnd(spectrum[rx][r].q, e)));
    }
  }
  if (largest) *largest = seen;
  return e;
}

unsigned largest_exponent(const RangeCube &cube) {
  unsigned e = 0;
  for (uint8_t v : cube.exponent) e = std::max<unsigned>(e, v);
  return e;
}

RdCube dfft_frame(const Profile &p, const RangeCube &cube, int64_t *largest) {
  RdCube rd;
  rd.resize(p.R, p.N_d, p.C);
  const unsigned e_max = largest_exponent(cube);
  int64_t seen = 0;
  const unsigned slots = p.mimo ? 1 : p.n_tx;
  for (unsigned r = 0; r < p.R; ++r) {
    for (unsigned t = 0; t < slots; ++t) {
      for (unsigned rx = 0; rx < kReceivers; ++rx) {
        const unsigned v = kReceivers * t + rx;
        std::vector<Cpx> x(p.N_d);
        for (unsigned l = 0; l < p.L; ++l) {
          const unsigned c = l * slots + t;
          const Sample s = cube.at(r, c, rx);
          const unsigned align = e_max - cube.exponent[c];
          int64_t yi = rnd(s.i, align), yq = rnd(s.q, align);
          x[l].i = sat16(rnd(yi * p.doppler_window[l], 15));
          x[l].q = sat16(rnd(yq * p.doppler_window[l], 15));
        }
        seen = std::max(seen, fft_fixed(x, p.dop_log2));
        for (unsigned d = 0; d < p.N_d; ++d) {
          rd.at(r, d, v).i = int16_t(sat16(rnd(x[d].i, p.dop_shift)));
          rd.at(r, d, v).q = int16_t(sat16(rnd(x[d].q, p.dop_shift)));
        }
      }
    }
  }
  if (largest) *largest = seen;
  return rd;
}

}  // namespace prs
