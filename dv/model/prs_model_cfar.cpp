#include "prs_model.h"

#include <algorithm>

namespace prs {

namespace {

unsigned log2_of(unsigned t) {
  unsigned b = 0;
  while ((1u << b) < t) ++b;
  return b;
}

uint64_t kth_smallest(std::vector<uint64_t> cells, unsigned k) {
  std::sort(cells.begin(), cells.end());
  if (k < 1) k = 1;
  if (k > cells.size()) k = unsigned(cells.size());
  return cells[k - 1];
}

uint64_t sum_of(const std::vector<uint64_t> &cells) {
  uint64_t s = 0;
  for (uint64_t c : cells) s += c;
  return s;
}

// one arm: sides that are unavailable are passed empty
uint64_t arm_estimate(unsigned mode, unsigned t, unsigned k, const std::vector<uint64_t> &lead,
                      const std::vector<uint64_t> &trail) {
  const unsigned shift = log2_of(t);
  const bool both = !lead.empty() && !trail.empty();
  const std::vector<uint64_t> &one = lead.empty() ? trail : lead;
  if (mode == 3) {
    if (both) {
      std::vector<uint64_t> cells(lead);
      cells.insert(cells.end(), trail.begin(), trail.end());
      return kth_smallest(cells, k);
    }
    return kth_smallest(one, (k + 1) >> 1);
  }
  if (!both) return sum_of(one) >> shift;
  const uint64_t s1 = sum_of(lead), s2 = sum_of(trail);
  if (mode == 0) return (s1 + s2) >> (shift + 1);
  if (mode == 1) return std::max(s1, s2) >> shift;
  return std::min(s1, s2) >> shift;
}

}  // namespace

std::vector<uint32_t> cfar_map(const Profile &p, const RdCube &cube) {
  std::vector<uint32_t> map(size_t(p.R) * p.N_d);
  for (unsigned r = 0; r < p.R; ++r) {
    for (unsigned d = 0; d < p.N_d; ++d) {
      uint64_t sum = 0;
      for (unsigned v = 0; v < p.C; ++v) {
        const Sample s = cube.at(r, d, v);
        sum += uint64_t(int64_t(s.i) * s.i) + uint64_t(int64_t(s.q) * s.q);
      }
      map[size_t(r) * p.N_d + d] = uint32_t(std::min<uint64_t>(0xFFFFFFFFu, sum >> p.int_shift));
    }
  }
  return map;
}

namespace {

// one CFAR line per range bin, of length N_d in TDM and W on the folded DDM map
struct Line {
  const std::vector<uint32_t> &cells;
  unsigned range_bins, length;
  uint64_t at(unsigned r, unsigned u) const { return cells[size_t(r) * length + u]; }
};

uint32_t line_noise(const Profile &p, const Line &line, unsigned r, unsigned u) {
  const unsigned n = line.length;

  // range arm
  std::vector<uint64_t> lead, trail;
  if (int64_t(r) - p.rg_guard - p.t_r >= 0)
    for (unsigned i = p.rg_guard + 1; i <= p.rg_guard + p.t_r; ++i) lead.push_back(line.at(r - i, u));
  if (uint64_t(r) + p.rg_guard + p.t_r <= line.range_bins - 1)
    for (unsigned i = p.rg_guard + 1; i <= p.rg_guard + p.t_r; ++i) trail.push_back(line.at(r + i, u));
  const uint64_t z_range = arm_estimate(p.cfar_mode, p.t_r, p.os_k_range, lead, trail);

  // doppler arm, circular
  std::vector<uint64_t> below, above;
  for (unsigned i = p.dp_guard + 1; i <= p.dp_guard + p.t_d; ++i) {
    below.push_back(line.at(r, (u + n - i % n) % n));
    above.push_back(line.at(r, (u + i) % n));
  }
  const uint64_t z_dop = arm_estimate(p.cfar_mode, p.t_d, p.os_k_dop, below, above);

  // combine
  uint64_t z = 0;
  switch (p.cfar_comb) {
    case 0: z = std::max(z_range, z_dop); break;
    case 1: z = std::min(z_range, z_dop); break;
    case 2: z = (z_range + z_dop) >> 1; break;
    default: z = z_range; break;
  }
  return uint32_t(z);
}

}  // namespace

std::vector<uint32_t> cfar_fold(const Profile &p, const std::vector<uint32_t> &map) {
  std::vector<uint32_t> folded(size_t(p.R) * p.W);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned u = 0; u < p.W; ++u) {
      uint64_t sum = 0;
      for (unsigned k = 0; k < p.K; ++k) sum += map[size_t(r) * p.N_d + u + k * p.W];
      folded[size_t(r) * p.W + u] = uint32_t(std::min<uint64_t>(0xFFFFFFFFu, sum));
    }
  return folded;
}

unsigned band_search(const Profile &p, const std::vector<uint32_t> &map, unsigned r, unsigned u,
                     std::vector<uint64_t> *residue) {
  unsigned best = 0;
  uint64_t least = 0;
  if (residue) residue->assign(p.K, 0);
  for (unsigned q = 0; q < p.K; ++q) {
    std::vector<bool> occupied(p.K, false);
    for (unsigned t = 0; t < p.n_tx; ++t) occupied[(q + p.band_shift[t] / p.W) % p.K] = true;
    uint64_t energy = 0;
    for (unsigned k = 0; k < p.K; ++k)
      if (!occupied[k]) energy += map[size_t(r) * p.N_d + u + k * p.W];
    if (residue) (*residue)[q] = energy;
    if (q == 0 || energy < least) {
      least = energy;
      best = q;
    }
  }
  return best;
}

uint32_t cfar_noise(const Profile &p, const std::vector<uint32_t> &map, unsigned r, unsigned d) {
  if (p.mimo && map.size() == size_t(p.R) * p.N_d && p.W != p.N_d) {
    const std::vector<uint32_t> folded = cfar_fold(p, map);
    return line_noise(p, Line{folded, p.R, p.W}, r, d % p.W);
  }
  const unsigned length = p.mimo ? p.W : p.N_d;
  return line_noise(p, Line{map, p.R, length}, r, d % length);
}

CfarResult cfar_frame_map(const Profile &p, const std::vector<uint32_t> &map) {
  CfarResult result;
  result.map = map;
  if (p.mimo) result.folded = cfar_fold(p, map);
  const Line line{p.mimo ? result.folded : result.map, p.R, p.mimo ? p.W : p.N_d};
  const unsigned n = line.length;
  auto cell = [&](unsigned rr, unsigned uu) { return uint32_t(line.at(rr, uu)); };
  for (unsigned r = 0; r < p.R; ++r) {
    for (unsigned u = 0; u < n; ++u) {
      const uint32_t m = cell(r, u);
      const uint32_t z = line_noise(p, line, r, u);
      if (!(uint64_t(m) * 256 > uint64_t(p.alpha) * z)) continue;

      // local maximum of the 3 x 3 neighbourhood
      bool peak = true;
      for (int dr = -1; dr <= 1 && peak; ++dr) {
        const int64_t rr = int64_t(r) + dr;
        if (rr < 0 || rr >= int64_t(p.R)) continue;
        for (int du = -1; du <= 1; ++du) {
          if (dr == 0 && du == 0) continue;
          const unsigned un = unsigned((int64_t(u) + du + n) % n);
          if (cell(unsigned(rr), un) > m) {
            peak = false;
            break;
          }
        }
      }
      if (!peak) continue;

      if (result.detections.size() >= p.max_dets) {
        ++result.over_max;
        continue;
      }
      Detection det;
      det.r = r;
      det.u = u;
      det.band_shift = p.mimo ? band_search(p, map, r, u) : 0;
      det.d = u + det.band_shift * n;
      det.m = m;
      det.z = z;
      det.range_lo = r > 0 ? cell(r - 1, u) : 0;
      det.range_hi = r + 1 < p.R ? cell(r + 1, u) : 0;
      det.dop_lo = cell(r, (u + n - 1) % n);
      det.dop_hi = cell(r, (u + 1) % n);
      result.detections.push_back(det);
    }
  }
  return result;
}

CfarResult cfar_frame(const Profile &p, const RdCube &cube) { return cfar_frame_map(p, cfar_map(p, cube)); }

}  // namespace prs
