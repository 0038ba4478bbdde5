#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "prs_model.h"
#include "prs_tb.h"

namespace prs_tb {

// Antenna positions in half wavelengths. Virtual channel v = 16 t + rx lies at
// the sum of the positions of transmitter t and receiver rx, and a target in
// direction (azimuth, elevation) reaches it with the phase
// pi (x_v sin(az) cos(el) + z_v sin(el)).
struct ArrayGeometry {
  std::array<double, 12> tx_az{}, tx_el{};
  std::array<double, 16> rx_az{}, rx_el{};
  double az(unsigned v) const { return tx_az[v / 16] + rx_az[v % 16]; }
  double el(unsigned v) const { return tx_el[v / 16] + rx_el[v % 16]; }
  double phase(unsigned v, double azimuth, double elevation) const;
};

constexpr const char *kArrayFile = "dv/tests/cases/virtual_array.txt";

// lines "tx|rx index azimuth elevation", # comments; throws std::runtime_error on a missing or bad file
ArrayGeometry read_geometry(const std::string &path = kArrayFile);

// beam b = el x n_az + az looks at (azimuth[az], elevation[el]), in radians
struct BeamGrid {
  std::vector<double> azimuth, elevation;
  double beam_azimuth(unsigned b) const { return azimuth[b % azimuth.size()]; }
  double beam_elevation(unsigned b) const { return elevation[b / azimuth.size()]; }
};

// n_az x n_el beams evenly spaced in sine up to +/- the given sines (0 for a single row or column)
BeamGrid sine_grid(unsigned n_az, unsigned n_el, double az_sine, double el_sine);
unsigned nearest_beam(const BeamGrid &grid, double azimuth, double elevation);
// beams x V words, a(b, v) = amplitude exp(-j phase(v, beam)), rows in grid order; see prepare_slot
std::vector<uint32_t> steering_matrix(const prs::Profile &profile, const ArrayGeometry &geometry,
                                      const BeamGrid &grid, double amplitude = 4096.0);

struct Target {
  double range_bin = 10.0;     // after decimation, may be fractional
  double doppler_bin = 0.0;    // velocity as cycles over N_d loops, signed
  double sine_angle = 0.0;     // scenes without a geometry: sine of the azimuth on a line of V channels
  double azimuth = 0.0;        // scenes with a geometry, radians
  double elevation = 0.0;
  double amplitude = 0.25;     // fraction of full scale of one transmitter's echo
};

// interference that starts at an instant of a chirp and may run past its end into the next chirps
struct Interference {
  unsigned chirp = 0;
  unsigned start = 0;
  unsigned length = 0;
  double amplitude = 2.0;      // fraction of full scale, above 1 saturates
  double cycles_per_sample = 0.11;
  uint16_t receivers = 0xFFFF;
};

struct Scene {
  std::vector<Target> targets;
  double noise_rms = 4.0;                  // LSB, per component
  std::array<int, 16> dc_i{}, dc_q{};      // offsets in LSB
  double iq_gain = 1.0;                    // Q amplitude relative to I
  double iq_phase = 0.0;                   // Q skew in radians
  std::vector<Interference> bursts;
  uint64_t seed = 1;
  // Without a geometry, channel v sits at v half wavelengths on one line and targets use sine_angle.
  std::shared_ptr<const ArrayGeometry> geometry;
};

// The Doppler phase advances every chirp, by doppler_bin / (N_d n_tx) cycles in TDM, where chirp
// l n_tx + t carries transmitter t alone, and by doppler_bin / N_d cycles in DDM, where every
// transmitter sends on every chirp l with its code exp(j 2 pi s_t l / N_d) and the echoes add.
FrameSamples make_frame(const prs::Profile &profile, const Scene &scene);
std::vector<prs::Channels> frame_chirps(const FrameSamples &frame);

// a scene with one or two targets, small noise and a DC offset on every receiver
Scene simple_scene(uint64_t seed, unsigned targets = 2);

}  // namespace prs_tb
