#include <algorithm>
#include <cstdint>
#include <random>
#include <set>
#include <utility>
#include <vector>

#include "Vcfar_modes_tb__Dpi.h"
#include "prs_model.h"

namespace {

prs::Profile profile;
std::vector<unsigned> band_shift;
prs::RdCube cube;
prs::CfarResult result;
std::mt19937 rng;

int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

int16_t clamp16(int x) { return int16_t(std::max(-32768, std::min(32767, x))); }

// noise whose floor steps along range and Doppler, a clutter ridge at zero Doppler, lone targets and
// targets in each other's training cells, so that the order statistic and the cell average disagree
void make_scene(const prs::Profile &p) {
  std::vector<int> level(size_t(p.R) * p.N_d);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d) {
      int a = 200 + 150 * int((r / 16) % 3) + ((d >= p.N_d / 2) ? 250 : 0);
      if (d <= 1 || d == p.N_d - 1) a *= 6;
      level[size_t(r) * p.N_d + d] = a;
    }
  // in DDM a target shows in the band of every transmitter
  auto target = [&](unsigned r, unsigned d, int amplitude) {
    if (r >= p.R) return;
    for (unsigned t = 0; t < (p.mimo ? p.n_tx : 1u); ++t) {
      int &cell = level[size_t(r) * p.N_d + (d + (p.mimo ? p.band_shift[t] : 0)) % p.N_d];
      cell = std::max(cell, amplitude);
    }
  };
  for (int k = 0; k < 30; ++k) target(unsigned(uniform(0, int(p.R) - 1)), unsigned(uniform(0, int(p.N_d) - 1)),
                                     uniform(1500, 12000));
  for (int k = 0; k < 12; ++k) {
    const unsigned r = unsigned(uniform(0, int(p.R) - 1)), d = unsigned(uniform(0, int(p.N_d) - 1));
    target(r, d, uniform(4000, 12000));
    target(r, d + unsigned(uniform(2, 8)), uniform(3000, 12000));
    target(r + unsigned(uniform(2, 6)), d, uniform(3000, 12000));
  }
  // a range wall and the frame edges
  for (unsigned d = 0; d < p.N_d; d += 3) target(40, d, 5000);
  target(0, 5, 9000);
  target(p.R - 1, 20, 9000);

  cube.resize(p.R, p.N_d, p.C);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d) {
      const int a = level[size_t(r) * p.N_d + d];
      for (unsigned v = 0; v < p.C; ++v) {
        prs::Sample &s = cube.at(r, d, v);
        s.i = clamp16(uniform(-a, a));
        s.q = clamp16(uniform(-a, a));
      }
    }
}

std::set<std::pair<unsigned, unsigned>> cells_of(const prs::CfarResult &cfar) {
  std::set<std::pair<unsigned, unsigned>> cells;
  for (const prs::Detection &x : cfar.detections) cells.insert({x.r, x.d});
  return cells;
}

}  // namespace

// band table of the next DDM frame, one entry per transmitter
void model_band(int transmitter, int shift) {
  if (band_shift.size() <= size_t(transmitter)) band_shift.resize(size_t(transmitter) + 1, 0);
  band_shift[size_t(transmitter)] = unsigned(shift);
}

// profile and scene of the next frame, DDM with bands_log2 above 0; the count of model detections, or -1
// for a profile that a commit would refuse
int model_frame(int seed, int range_log2, int n_tx, int dop_log2, int bands_log2, int cfar0, int cfar1) {
  rng.seed(unsigned(seed));
  prs::Image image(prs::kImageWords, 0);
  const unsigned loops = 1u << dop_log2;
  const unsigned mimo = bands_log2 > 0 ? 1 : 0;
  image[0] = unsigned(range_log2) | (mimo << 8) | (unsigned(n_tx) << 12) | (loops << 16);
  image[4] = unsigned(dop_log2) | (unsigned(bands_log2) << 8);
  image[5] = unsigned(cfar0);
  image[6] = unsigned(cfar1);
  image[7] = 1u | (1u << 16);
  for (unsigned t = 0; mimo && t < unsigned(n_tx) && t < band_shift.size(); ++t) image[1040 + t] = band_shift[t];
  profile = prs::decode_profile(image);
  if (!prs::ranges_legal(profile)) return -1;
  make_scene(profile);
  result = prs::cfar_frame(profile, cube);
  return int(result.detections.size());
}

int model_sample(int r, int d, int v) {
  return int(prs::unpack_sample(cube.at(unsigned(r), unsigned(d), unsigned(v))));
}

void model_detection(int index, int *r, int *d, int *shift, int *power, int *noise, int *range_lo, int *range_hi,
                     int *dop_lo, int *dop_hi) {
  const prs::Detection &x = result.detections[size_t(index)];
  *r = int(x.r);
  *d = int(x.d);
  *shift = int(x.band_shift);
  *power = int(x.m);
  *noise = int(x.z);
  *range_lo = int(x.range_lo);
  *range_hi = int(x.range_hi);
  *dop_lo = int(x.dop_lo);
  *dop_hi = int(x.dop_hi);
}

// cells detected in only one of this frame's mode and cell averaging on the same map
int model_differ_from_ca() {
  prs::Profile average = profile;
  average.cfar_mode = 0;
  const auto own = cells_of(result);
  const auto other = cells_of(prs::cfar_frame(average, cube));
  int differ = 0;
  for (const auto &cell : own) differ += other.count(cell) == 0;
  for (const auto &cell : other) differ += own.count(cell) == 0;
  return differ;
}
