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

uint32_t cfar_noise(const Profile &p, const std::vector<uint32_t> &map, unsigned r, unsigned d) {
  auto cell = [&](unsigned rr, unsigned dd) { return uint64_t(map[size_t(rr) * p.N_d + dd]); };

  // range arm
  std::vector<uint64_t> lead, trail;
  if (int64_t(r) - p.rg_guard - p.t_r >= 0)
    for (unsigned i = p.rg_guard + 1; i <= p.rg_guard + p.t_r; ++i) lead.push_back(cell(r - i, d));
  if (uint64_t(r) + p.rg_guard + p.t_r <= p.R - 1)
    for (unsigned i = p.rg_guard + 1; i <= p.rg_guard + p.t_r; ++i) trail.push_back(cell(r + i, d));
  const uint64_t z_range = arm_estimate(p.cfar_mode, p.t_r, p.os_k_range, lead, trail);

  // doppler arm, circular
  std::vector<uint64_t> below, above;
  for (unsigned i = p.dp_guard + 1; i <= p.dp_guard + p.t_d; ++i) {
    below.push_back(cell(r, (d + p.N_d - i % p.N_d) % p.N_d));
    above.push_back(cell(r, (d + i) % p.N_d));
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

CfarResult cfar_frame_map(const Profile &p, const std::vector<uint32_t> &map) {
  CfarResult result;
  result.map = map;
  auto cell = [&](unsigned rr, unsigned dd) { return map[size_t(rr) * p.N_d + dd]; };
  for (unsigned r = 0; r < p.R; ++r) {
    for (unsigned d = 0; d < p.N_d; ++d) {
      const uint32_t m = cell(r, d);
      const uint32_t z = cfar_noise(p, map, r, d);
      if (!(uint64_t(m) * 256 > uint64_t(p.alpha) * z)) continue;

      // local maximum of the 3 x 3 neighbourhood
      bool peak = true;
      for (int dr = -1; dr <= 1 && peak; ++dr) {
        const int64_t rr = int64_t(r) + dr;
        if (rr < 0 || rr >= int64_t(p.R)) continue;
        for (int dd = -1; dd <= 1; ++dd) {
          if (dr == 0 && dd == 0) continue;
          const unsigned dn = unsigned((int64_t(d) + dd + p.N_d) % p.N_d);
          if (cell(unsigned(rr), dn) > m) {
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
      det.d = d;
      det.m = m;
      det.z = z;
      det.range_lo = r > 0 ? cell(r - 1, d) : 0;
      det.range_hi = r + 1 < p.R ? cell(r + 1, d) : 0;
      det.dop_lo = cell(r, (d + p.N_d - 1) % p.N_d);
      det.dop_hi = cell(r, (d + 1) % p.N_d);
      result.detections.push_back(det);
    }
  }
  return result;
}

CfarResult cfar_frame(const Profile &p, const RdCube &cube) { return cfar_frame_map(p, cfar_map(p, cube)); }

}  // namespace prs
