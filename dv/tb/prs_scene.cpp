#include "prs_scene.h"

#include <algorithm>
#include <cmath>
#include <random>

namespace prs_tb {

namespace {

const double pi = std::acos(-1.0);

int16_t clamp16(double v) { return int16_t(std::lround(std::min(32767.0, std::max(-32768.0, v)))); }

}  // namespace

FrameSamples make_frame(const prs::Profile &p, const Scene &scene) {
  FrameSamples frame;
  const unsigned instants = p.R * p.D;
  frame.resize(p.Nc, instants);
  std::mt19937_64 rng(scene.seed);
  std::normal_distribution<double> noise(0.0, scene.noise_rms > 0.0 ? scene.noise_rms : 1.0);
  const double n_d = double(p.N_d ? p.N_d : 1);
  const unsigned n_tx = p.n_tx ? p.n_tx : 1;
  const double fs = 32767.0;

  std::vector<double> re(instants), im(instants);
  for (unsigned c = 0; c < p.Nc; ++c) {
    const unsigned tx = c % n_tx;
    const unsigned loop = c / n_tx;
    for (unsigned rx = 0; rx < 16; ++rx) {
      std::fill(re.begin(), re.end(), 0.0);
      std::fill(im.begin(), im.end(), 0.0);

      // targets
      const unsigned v = 16 * tx + rx;
      for (const Target &t : scene.targets) {
        const double beat = t.range_bin / double(p.R * p.D);
        const double start = 2.0 * pi * (t.doppler_bin * loop / n_d + 0.5 * t.sine_angle * v);
        for (unsigned n = 0; n < instants; ++n) {
          const double phase = start + 2.0 * pi * beat * n;
          re[n] += t.amplitude * fs * std::cos(phase);
          im[n] += t.amplitude * fs * std::sin(phase);
        }
      }

      // noise, DC and i/q imbalance
      for (unsigned n = 0; n < instants; ++n) {
        double i = re[n] + (scene.noise_rms > 0.0 ? noise(rng) : 0.0);
        double q = im[n] + (scene.noise_rms > 0.0 ? noise(rng) : 0.0);
        const double q_skewed = scene.iq_gain * (q * std::cos(scene.iq_phase) + i * std::sin(scene.iq_phase));
        frame.si(c, rx, n) = clamp16(i + scene.dc_i[rx]);
        frame.sq(c, rx, n) = clamp16(q_skewed + scene.dc_q[rx]);
      }
    }
  }

  // interference bursts on top, saturating at full scale
  for (const Interference &b : scene.bursts) {
    for (unsigned k = 0; k < b.length; ++k) {
      const uint64_t at = uint64_t(b.chirp) * instants + b.start + k;
      const unsigned c = unsigned(at / instants);
      const unsigned n = unsigned(at % instants);
      if (c >= p.Nc) break;
      const double phase = 2.0 * pi * b.cycles_per_sample * k;
      for (unsigned rx = 0; rx < 16; ++rx) {
        if (!((b.receivers >> rx) & 1)) continue;
        frame.si(c, rx, n) = clamp16(frame.si(c, rx, n) + b.amplitude * fs * std::cos(phase + rx));
        frame.sq(c, rx, n) = clamp16(frame.sq(c, rx, n) + b.amplitude * fs * std::sin(phase + rx));
      }
    }
  }
  return frame;
}

std::vector<prs::Channels> frame_chirps(const FrameSamples &f) {
  std::vector<prs::Channels> chirps(f.chirps);
  for (unsigned c = 0; c < f.chirps; ++c)
    for (unsigned rx = 0; rx < 16; ++rx) {
      std::vector<prs::Sample> &x = chirps[c][rx];
      x.resize(f.instants);
      for (unsigned n = 0; n < f.instants; ++n) {
        x[n].i = f.si(c, rx, n);
        x[n].q = f.sq(c, rx, n);
      }
    }
  return chirps;
}

Scene simple_scene(uint64_t seed, unsigned targets) {
  Scene s;
  s.seed = seed;
  std::mt19937_64 rng(seed * 7919 + 13);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (unsigned k = 0; k < targets; ++k) {
    Target t;
    t.range_bin = 5.0 + 40.0 * unit(rng);
    t.doppler_bin = -6.0 + 12.0 * unit(rng);
    t.sine_angle = -0.6 + 1.2 * unit(rng);
    t.amplitude = 0.1 + 0.15 * unit(rng);
    s.targets.push_back(t);
  }
  for (unsigned rx = 0; rx < 16; ++rx) {
    s.dc_i[rx] = int(200.0 * unit(rng)) - 100;
    s.dc_q[rx] = int(200.0 * unit(rng)) - 100;
  }
  return s;
}

}  // namespace prs_tb
