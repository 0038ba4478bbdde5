#include "prs_model.h"

#include <cstdlib>
#include <stdexcept>

namespace prs {

namespace {

bool full_scale(Sample s) { return s.i == -32768 || s.i == 32767 || s.q == -32768 || s.q == 32767; }

bool hit(const Profile &p, Sample s) {
  if (p.blank_thresh == 0) return false;
  return unsigned(std::abs(int(s.i))) >= p.blank_thresh || unsigned(std::abs(int(s.q))) >= p.blank_thresh;
}

}  // namespace

void dfe_frame_start(DfeState &state) {
  for (auto &channel : state.notch) channel = {0, 0};
}

std::vector<Sample> dfe_decimate(const std::vector<int32_t> &taps, const std::vector<Sample> &in) {
  std::vector<Sample> out(in.size() / 2);
  for (size_t m = 0; m < out.size(); ++m) {
    int64_t sum_i = 0, sum_q = 0;
    for (size_t k = 0; k < taps.size(); ++k) {
      int64_t n = int64_t(2 * m + 1) - int64_t(k);
      if (n < 0) continue;
      sum_i += int64_t(taps[k]) * in[n].i;
      sum_q += int64_t(taps[k]) * in[n].q;
    }
    out[m].i = int16_t(sat16(rnd(sum_i, 15)));
    out[m].q = int16_t(sat16(rnd(sum_q, 15)));
  }
  return out;
}

void dfe_chirp(const Profile &p, DfeState &state, const Channels &in, Channels &out, DfeStats &stats) {
  const size_t length = size_t(p.R) * p.D;
  for (unsigned rx = 0; rx < kReceivers; ++rx) {
    const std::vector<Sample> &x = in[rx];
    if (x.size() != length) throw std::invalid_argument("dfe_chirp: input length differs from R x D");
    std::vector<Sample> y(x);

    // blanking
    std::vector<int64_t> hits;
    for (size_t n = 0; n < length; ++n) {
      if (full_scale(x[n])) ++stats.full_scale;
      if (hit(p, x[n])) hits.push_back(int64_t(n));
    }
    if (!hits.empty()) {
      for (size_t n = 0; n < length; ++n) {
        int64_t nearest = -1;
        for (int64_t h : hits) {
          int64_t k = std::llabs(int64_t(n) - h);
          if (nearest < 0 || k < nearest) nearest = k;
        }
        if (nearest <= int64_t(p.blank_len)) {
          int64_t gain = 4096 * nearest;
          y[n].i = int16_t(rnd(x[n].i * gain, 15));
          y[n].q = int16_t(rnd(x[n].q * gain, 15));
          ++stats.blanked;
        }
      }
    }

    // dc notch
    if (p.dc_shift != 0) {
      for (size_t n = 0; n < length; ++n) {
        int64_t &m_i = state.notch[rx][0];
        int64_t &m_q = state.notch[rx][1];
        int64_t xi = y[n].i, xq = y[n].q;
        y[n].i = int16_t(sat16(xi - rnd(m_i, 16)));
        y[n].q = int16_t(sat16(xq - rnd(m_q, 16)));
        m_i = m_i + ((xi * 65536 - m_i) >> p.dc_shift);
        m_q = m_q + ((xq * 65536 - m_q) >> p.dc_shift);
      }
    }

    // i/q correction
    for (size_t n = 0; n < length; ++n) {
      int64_t corrected = int64_t(p.iq_a[rx]) * y[n].q + int64_t(p.iq_b[rx]) * y[n].i;
      y[n].q = int16_t(sat16(rnd(corrected, 14)));
    }

    // decimation
    if (p.D > 1 && !dfe_filters_available())
      throw std::runtime_error("dfe_chirp: DFE coefficient table not available");
    if (p.D == 4) y = dfe_decimate(dfe_filters().halfband, y);
    if (p.D >= 2) y = dfe_decimate(dfe_filters().polyphase, y);
    out[rx] = y;
  }
}

}  // namespace prs
