#include "prs_model.h"

#include <stdexcept>

namespace prs {

Sample calibrate(Sample x, Sample g) {
  Sample out;
  out.i = int16_t(sat16(rnd(int64_t(x.i) * g.i - int64_t(x.q) * g.q, 14)));
  out.q = int16_t(sat16(rnd(int64_t(x.i) * g.q + int64_t(x.q) * g.i, 14)));
  return out;
}

BeamResult beamform(const Profile &p, const std::vector<Sample> &channels, const std::vector<uint32_t> &steer) {
  if (channels.size() != p.C) throw std::invalid_argument("beamform: channel count differs from C");
  if (steer.size() < size_t(p.beams) * p.C) throw std::invalid_argument("beamform: steering matrix too short");

  // calibration
  std::vector<Sample> x(p.C);
  for (unsigned v = 0; v < p.C; ++v) x[v] = calibrate(channels[v], p.calibration[v]);

  // beams
  std::vector<Sample> y(p.beams);
  std::vector<uint64_t> power(p.beams);
  for (unsigned b = 0; b < p.beams; ++b) {
    int64_t sum_i = 0, sum_q = 0;
    for (unsigned v = 0; v < p.C; ++v) {
      const Sample a = pack_sample(steer[size_t(b) * p.C + v]);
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
  std::vector<Sample> channels(p.C);
  for (unsigned v = 0; v < p.C; ++v) channels[v] = cube.at(r, d, v);
  return beamform(p, channels, steer);
}

}  // namespace prs
