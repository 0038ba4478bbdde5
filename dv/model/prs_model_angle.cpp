#include "prs_model.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace prs {

unsigned tdm_phase_index(const Profile &p, unsigned t, unsigned d) {
  if (p.n_tx == 0) return 0;
  const int64_t signed_bin = d >= p.N_d / 2 ? int64_t(d) - p.N_d : int64_t(d);
  const int64_t inverse = std::min<int64_t>(65535, int64_t(std::floor(65536.0 / p.n_tx + 0.5)));
  return unsigned(rnd(signed_bin * t * inverse, p.dop_log2 + 6) & 1023);
}

Sample phase_rotate(Sample x, unsigned i) {
  if (i % 1024 == 0) return x;
  const Twiddle &w = twiddles()[i % 1024];
  Sample y;
  y.i = int16_t(sat16(rnd(int64_t(x.i) * w.c + int64_t(x.q) * w.s, 15)));
  y.q = int16_t(sat16(rnd(int64_t(x.q) * w.c - int64_t(x.i) * w.s, 15)));
  return y;
}

Sample tdm_compensate(const Profile &p, Sample x, unsigned t, unsigned d) {
  if (p.mimo || t == 0) return x;
  return phase_rotate(x, tdm_phase_index(p, t, d));
}

uint64_t gather_offset(const Profile &p, unsigned r, unsigned d, unsigned v) {
  if (!p.mimo) return rd_cube_offset(p, r, d, v);
  const unsigned t = v / kReceivers, rx = v % kReceivers;
  return rd_cube_offset(p, r, (d + p.band_shift[t]) % p.N_d, rx);
}

std::vector<Sample> gather(const Profile &p, const RdCube &cube, unsigned r, unsigned d) {
  std::vector<Sample> x(p.V);
  for (unsigned v = 0; v < p.V; ++v) {
    const unsigned t = v / kReceivers, rx = v % kReceivers;
    if (p.mimo)
      x[v] = cube.at(r, (d + p.band_shift[t]) % p.N_d, rx);
    else
      x[v] = tdm_compensate(p, cube.at(r, d, v), t, d);
  }
  return x;
}

Sample calibrate(Sample x, Sample g) {
  Sample out;
  out.i = int16_t(sat16(rnd(int64_t(x.i) * g.i - int64_t(x.q) * g.q, 14)));
  out.q = int16_t(sat16(rnd(int64_t(x.i) * g.q + int64_t(x.q) * g.i, 14)));
  return out;
}

BeamResult beamform(const Profile &p, const std::vector<Sample> &channels, const std::vector<uint32_t> &steer) {
  if (channels.size() != p.V) throw std::invalid_argument("beamform: channel count differs from V");
  if (steer.size() < size_t(p.beams) * p.V) throw std::invalid_argument("beamform: steering matrix too short");

  // calibration
  std::vector<Sample> x(p.V);
  for (unsigned v = 0; v < p.V; ++v) x[v] = calibrate(channels[v], p.calibration[v]);

  // beams
  std::vector<Sample> y(p.beams);
  std::vector<uint64_t> power(p.beams);
  for (unsigned b = 0; b < p.beams; ++b) {
    int64_t sum_i = 0, sum_q = 0;
    for (unsigned v = 0; v < p.V; ++v) {
      const Sample a = pack_sample(steer[size_t(b) * p.V + v]);
      sum_i += int64_t(a.i) * x[v].i - int64_t(a.q) * x[v].q;
      sum_q += int64_t(a.i) * x[v].q + int64_t(a.q) * x[v].i;
    }
    y[b].i = int16_t(sat16(rnd(sum_i, 15 + p.beam_shift)));
    y[b].q = int16_t(sat16(rnd(sum_q, 15 + p.beam_shift)));
    power[b] = uint64_t(int64_t(y[b].i) * y[b].i + int64_t(y[b].q) * y[b].q);
  }

  // peak beam, lowest index on a tie
  BeamResult result;
  for (unsigned b = 1; b < p.beams; ++b)
    if (power[b] > power[result.beam]) result.beam = b;
  result.az = result.beam % p.n_az;
  result.el = result.beam / p.n_az;
  result.peak = y[result.beam];
  result.power = power[result.beam];
  auto at = [&](unsigned az, unsigned el) { return power[size_t(el) * p.n_az + az]; };
  result.az_lo = result.az > 0 ? at(result.az - 1, result.el) : 0;
  result.az_hi = result.az + 1 < p.n_az ? at(result.az + 1, result.el) : 0;
  result.el_lo = result.el > 0 ? at(result.az, result.el - 1) : 0;
  result.el_hi = result.el + 1 < p.n_el ? at(result.az, result.el + 1) : 0;
  return result;
}

BeamResult beamform_cell(const Profile &p, const RdCube &cube, unsigned r, unsigned d,
                         const std::vector<uint32_t> &steer) {
  return beamform(p, gather(p, cube, r, d), steer);
}

}  // namespace prs
