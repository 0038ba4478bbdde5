#include "prs_scene.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <fstream>
#include <random>
#include <sstream>
#include <stdexcept>

namespace prs_tb {

namespace {

const double pi = std::acos(-1.0);

int16_t clamp16(double v) { return int16_t(std::lround(std::min(32767.0, std::max(-32768.0, v)))); }

std::vector<double> sine_steps(unsigned n, double span) {
  std::vector<double> angles(n, 0.0);
  for (unsigned k = 0; k < n && n > 1; ++k) angles[k] = std::asin(span * (2.0 * k / (n - 1) - 1.0));
  return angles;
}

}  // namespace

// array geometry

double ArrayGeometry::phase(unsigned v, double azimuth, double elevation) const {
  return pi * (az(v) * std::sin(azimuth) * std::cos(elevation) + el(v) * std::sin(elevation));
}

ArrayGeometry read_geometry(const std::string &path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("array geometry: cannot open " + path);
  ArrayGeometry g;
  std::array<bool, 12> tx_seen{};
  std::array<bool, 16> rx_seen{};
  std::string line;
  unsigned number = 0;
  while (std::getline(file, line)) {
    ++number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream fields(line);
    std::string kind;
    if (!(fields >> kind)) continue;
    unsigned index = 0;
    double az = 0.0, el = 0.0;
    std::string rest;
    const bool parsed = bool(fields >> index >> az >> el) && !(fields >> rest);
    const bool tx = kind == "tx", rx = kind == "rx";
    if (!parsed || (!tx && !rx) || (tx && index >= 12) || (rx && index >= 16) || (tx && tx_seen[index]) ||
        (rx && rx_seen[index]))
      throw std::runtime_error("array geometry: bad line " + std::to_string(number) + " of " + path);
    if (tx) {
      g.tx_az[index] = az;
      g.tx_el[index] = el;
      tx_seen[index] = true;
    } else {
      g.rx_az[index] = az;
      g.rx_el[index] = el;
      rx_seen[index] = true;
    }
  }
  if (std::count(tx_seen.begin(), tx_seen.end(), true) != 12 || std::count(rx_seen.begin(), rx_seen.end(), true) != 16)
    throw std::runtime_error("array geometry: " + path + " must place 12 transmitters and 16 receivers");
  return g;
}

// beam grid and steering matrix

BeamGrid sine_grid(unsigned n_az, unsigned n_el, double az_sine, double el_sine) {
  BeamGrid grid;
  grid.azimuth = sine_steps(n_az, az_sine);
  grid.elevation = sine_steps(n_el, el_sine);
  return grid;
}

unsigned nearest_beam(const BeamGrid &grid, double azimuth, double elevation) {
  const double u = std::sin(azimuth) * std::cos(elevation), w = std::sin(elevation);
  const unsigned beams = unsigned(grid.azimuth.size() * grid.elevation.size());
  unsigned best = 0;
  double best_distance = 0.0;
  for (unsigned b = 0; b < beams; ++b) {
    const double bu = std::sin(grid.beam_azimuth(b)) * std::cos(grid.beam_elevation(b));
    const double bw = std::sin(grid.beam_elevation(b));
    const double distance = (bu - u) * (bu - u) + (bw - w) * (bw - w);
    if (b == 0 || distance < best_distance) {
      best = b;
      best_distance = distance;
    }
  }
  return best;
}

std::vector<uint32_t> steering_matrix(const prs::Profile &p, const ArrayGeometry &g, const BeamGrid &grid,
                                      double amplitude) {
  const unsigned V = 16 * p.n_tx;
  const unsigned beams = unsigned(grid.azimuth.size() * grid.elevation.size());
  if (grid.azimuth.size() != p.n_az || grid.elevation.size() != p.n_el)
    throw std::invalid_argument("steering_matrix: beam grid differs from n_az x n_el");
  std::vector<uint32_t> steer(size_t(beams) * V);
  for (unsigned b = 0; b < beams; ++b)
    for (unsigned v = 0; v < V; ++v) {
      const double phase = -g.phase(v, grid.beam_azimuth(b), grid.beam_elevation(b));
      prs::Sample a;
      a.i = clamp16(amplitude * std::cos(phase));
      a.q = clamp16(amplitude * std::sin(phase));
      steer[size_t(b) * V + v] = prs::unpack_sample(a);
    }
  return steer;
}

// frame samples

FrameSamples make_frame(const prs::Profile &p, const Scene &scene) {
  FrameSamples frame;
  const unsigned instants = p.R * p.D;
  frame.resize(p.Nc, instants);
  std::mt19937_64 rng(scene.seed);
  std::normal_distribution<double> noise(0.0, scene.noise_rms > 0.0 ? scene.noise_rms : 1.0);
  const double n_d = double(p.N_d ? p.N_d : 1);
  const unsigned n_tx = std::min(12u, std::max(1u, p.n_tx));
  const unsigned senders = p.mimo ? n_tx : 1;
  const double fs = 32767.0;
  using Phasor = std::complex<double>;

  // range tone of each target over one chirp
  std::vector<std::vector<Phasor>> tones;
  for (const Target &t : scene.targets) {
    std::vector<Phasor> tone(instants);
    const double beat = t.range_bin / double(p.R * p.D);
    for (unsigned n = 0; n < instants; ++n) tone[n] = std::polar(t.amplitude * fs, 2.0 * pi * beat * n);
    tones.push_back(std::move(tone));
  }

  std::vector<Phasor> echo(instants);
  for (unsigned c = 0; c < p.Nc; ++c) {
    for (unsigned rx = 0; rx < 16; ++rx) {
      std::fill(echo.begin(), echo.end(), Phasor(0.0, 0.0));

      // targets: Doppler, transmitter code and array phase at the chirp start
      for (size_t k = 0; k < scene.targets.size(); ++k) {
        const Target &t = scene.targets[k];
        Phasor start(0.0, 0.0);
        for (unsigned s = 0; s < senders; ++s) {
          const unsigned tx = p.mimo ? s : c % n_tx;
          const unsigned v = 16 * tx + rx;
          double cycles = p.mimo ? (t.doppler_bin + p.band_shift[tx]) * c / n_d : t.doppler_bin * c / (n_d * n_tx);
          cycles -= std::floor(cycles);
          const double array = scene.geometry ? scene.geometry->phase(v, t.azimuth, t.elevation) : pi * t.sine_angle * v;
          start += std::polar(1.0, 2.0 * pi * cycles + array);
        }
        for (unsigned n = 0; n < instants; ++n) echo[n] += start * tones[k][n];
      }

      // noise, DC and i/q imbalance
      for (unsigned n = 0; n < instants; ++n) {
        double i = echo[n].real() + (scene.noise_rms > 0.0 ? noise(rng) : 0.0);
        double q = echo[n].imag() + (scene.noise_rms > 0.0 ? noise(rng) : 0.0);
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
