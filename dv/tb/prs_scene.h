#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "prs_model.h"
#include "prs_tb.h"

namespace prs_tb {

struct Target {
  double range_bin = 10.0;     // after decimation, may be fractional
  double doppler_bin = 0.0;    // cycles over N_d loops, signed
  double sine_angle = 0.0;     // sin of the azimuth, half-wavelength virtual array
  double amplitude = 0.25;     // fraction of full scale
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
};

FrameSamples make_frame(const prs::Profile &profile, const Scene &scene);
std::vector<prs::Channels> frame_chirps(const FrameSamples &frame);

// a scene with one or two targets, small noise and a DC offset on every receiver
Scene simple_scene(uint64_t seed, unsigned targets = 2);

}  // namespace prs_tb
