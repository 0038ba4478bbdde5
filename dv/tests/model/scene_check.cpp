#include <cmath>
#include <complex>
#include <cstdio>
#include <fstream>
#include <string>

#include "prs_model.h"
#include "prs_regs.h"
#include "prs_scene.h"

using namespace prs_tb;

namespace {

int failures = 0;
std::string scratch = ".";

void check(bool ok, const std::string &what) {
  std::printf("%-6s %s\n", ok ? "pass" : "FAIL", what.c_str());
  if (!ok) ++failures;
}

const double pi = std::acos(-1.0);

int16_t hann(unsigned n, unsigned length) {
  return int16_t(std::lround(32767.0 * 0.5 * (1.0 - std::cos(2.0 * pi * (n + 0.5) / length))));
}

prs::Image image_of(unsigned n_tx, unsigned loops, unsigned ddm, const std::vector<unsigned> &shifts) {
  prs::Image w(prs::kImageWords, 0);
  w[PRS_IMG_CAPTURE] = PRS_CAP_RANGE_LOG2(7) | PRS_CAP_NTX(n_tx) | PRS_CAP_LOOPS(loops) | (ddm ? PRS_CAP_DDM : 0);
  w[PRS_IMG_DOPPLER] = PRS_DOP_LOG2(5) | PRS_DOP_SHIFT(5) | PRS_DOP_BANDS_LOG2(ddm ? 2 : 0);
  w[PRS_IMG_CFAR0] = PRS_CFAR_COMB(3) | PRS_CFAR_RG_GUARD(2) | PRS_CFAR_RG_TRAIN_LOG2(2) | PRS_CFAR_DP_GUARD(0) | PRS_CFAR_DP_TRAIN_LOG2(1);
  w[PRS_IMG_CFAR1] = PRS_CFAR_ALPHA(16 * 256) | PRS_CFAR_INT_SHIFT(4) | PRS_CFAR_MAX_DETS(256);
  w[PRS_IMG_ANGLE] = PRS_ANGLE_N_AZ(16) | PRS_ANGLE_N_EL(3) | PRS_ANGLE_BEAM_SHIFT(4);
  for (unsigned n = 0; n < 128; n += 2)
    w[PRS_IMG_RWIN + n / 2] = uint16_t(hann(n, 128)) | (uint32_t(uint16_t(hann(n + 1, 128))) << 16);
  for (unsigned l = 0; l < loops; ++l) {
    uint32_t &word = w[PRS_IMG_DWIN + l / 2];
    word |= (l & 1) ? uint32_t(uint16_t(hann(l, loops))) << 16 : uint16_t(hann(l, loops));
  }
  for (unsigned v = 0; v < 192; ++v) w[PRS_IMG_CAL + v] = 16384;
  for (unsigned k = 0; k < 16; ++k) w[PRS_IMG_IQ + k] = 16384;
  for (size_t t = 0; t < shifts.size(); ++t) w[PRS_IMG_BAND + t] = shifts[t];
  return w;
}

double wrap(double a) { return std::remainder(a, 2.0 * pi); }

// worst phase error of the gathered channels against the geometry, relative to channel 0
double phase_error(const std::vector<prs::Sample> &x, const std::vector<double> &expected) {
  double worst = 0.0;
  const double base = std::arg(std::complex<double>(x[0].i, x[0].q));
  for (size_t v = 1; v < x.size(); ++v) {
    const double seen = std::arg(std::complex<double>(x[v].i, x[v].q)) - base;
    worst = std::max(worst, std::fabs(wrap(seen - (expected[v] - expected[0]))));
  }
  return worst;
}

void geometry_cases() {
  const ArrayGeometry g = read_geometry();
  check(g.tx_az[1] == 16 && g.tx_el[2] == 1 && g.rx_az[15] == 15 && g.az(16 * 2 + 3) == 11 && g.el(16 * 11) == 2,
        "geometry read from the cases folder, virtual positions are sums");
  const std::string bad = scratch + "/scene_bad_geometry.txt";
  std::ofstream(bad) << "tx 0 0 0\nrx 0 0 0\n";
  bool thrown = false;
  try {
    read_geometry(bad);
  } catch (const std::runtime_error &) {
    thrown = true;
  }
  check(thrown, "a geometry with missing antennas is refused");
  std::ofstream(bad) << "tx 0 0 zero\n";
  thrown = false;
  try {
    read_geometry(bad);
  } catch (const std::runtime_error &) {
    thrown = true;
  }
  check(thrown, "an unparsed geometry line is refused");
  std::remove(bad.c_str());

  const BeamGrid grid = sine_grid(16, 3, 0.75, 0.5);
  check(std::fabs(std::sin(grid.azimuth[0]) + 0.75) < 1e-12 && std::fabs(std::sin(grid.azimuth[15]) - 0.75) < 1e-12 &&
            std::fabs(grid.elevation[1]) < 1e-12,
        "sine grid spans -0.75 to 0.75 in azimuth and is centred in elevation");
  check(nearest_beam(grid, grid.azimuth[5], grid.elevation[2]) == 2 * 16 + 5, "nearest beam of a beam's own direction");
}

struct Case {
  const char *name;
  unsigned n_tx, loops, ddm;
  std::vector<unsigned> shifts;
  double doppler;
  unsigned expected_bin, expected_shift;
};

void frame_case(const Case &c) {
  const prs::Profile p = prs::decode_profile(image_of(c.n_tx, c.loops, c.ddm, c.shifts));
  const std::string name = c.name;
  check(prs::ranges_legal(p), name + ": profile legal");
  auto geometry = std::make_shared<const ArrayGeometry>(read_geometry());
  const BeamGrid grid = sine_grid(p.n_az, p.n_el, 0.75, 0.5);
  const std::vector<uint32_t> steer = steering_matrix(p, *geometry, grid);
  check(steer.size() == size_t(p.beams) * p.V, name + ": steering matrix of beams x V words");

  Scene scene;
  scene.geometry = geometry;
  scene.noise_rms = 1.0;
  Target t;
  t.range_bin = 40.0;
  t.doppler_bin = c.doppler;
  t.azimuth = std::asin(0.3);
  t.elevation = 0.2;
  t.amplitude = 0.2;
  scene.targets.push_back(t);
  const FrameSamples frame = make_frame(p, scene);
  check(frame.chirps == p.Nc, name + ": " + std::to_string(p.Nc) + " chirps");
  const prs::FrameOutput out = prs::run_frame(p, steer, frame_chirps(frame), 0, 0);

  const prs::Detection *hit = nullptr;
  for (const prs::Detection &d : out.cfar.detections)
    if (d.r == 40 && d.d == c.expected_bin) hit = &d;
  check(hit && hit->band_shift == c.expected_shift,
        name + ": target found at range bin 40, Doppler bin " + std::to_string(c.expected_bin) + ", band shift " +
            std::to_string(c.expected_shift));
  if (!hit) {
    for (const prs::Detection &d : out.cfar.detections)
      if (d.r >= 38 && d.r <= 42)
        std::printf("       detection r %u d %u u %u q %u M %u Z %u\n", d.r, d.d, d.u, d.band_shift, d.m, d.z);
    std::printf("       %zu detections, M(40, %u) = %u\n", out.cfar.detections.size(), c.expected_bin,
                out.cfar.map[40 * p.N_d + c.expected_bin]);
    return;
  }

  // gathered channels carry the array phase alone
  std::vector<double> expected(p.V);
  for (unsigned v = 0; v < p.V; ++v) expected[v] = geometry->phase(v, t.azimuth, t.elevation);
  const double error = phase_error(prs::gather(p, out.rd, 40, hit->d), expected);
  std::printf("info   %s: worst gathered phase error %.4f rad\n", c.name, error);
  check(error < 0.05, name + ": gathered phases follow the geometry within 0.05 rad");
  if (!p.mimo && p.n_tx > 1) {
    std::vector<prs::Sample> raw(p.V);
    for (unsigned v = 0; v < p.V; ++v) raw[v] = out.rd.at(40, hit->d, v);
    const double slot = std::fabs(2.0 * pi * c.doppler * (p.n_tx - 1) / (p.N_d * p.n_tx));
    check(phase_error(raw, expected) > 0.5 * slot, name + ": without compensation the last slot is off by its velocity phase");
  }

  const unsigned beam = out.beams[size_t(hit - out.cfar.detections.data())].beam;
  const unsigned want = nearest_beam(grid, t.azimuth, t.elevation);
  const int d_az = int(beam % p.n_az) - int(want % p.n_az), d_el = int(beam / p.n_az) - int(want / p.n_az);
  check(std::abs(d_az) <= 1 && std::abs(d_el) <= 1,
        name + ": peak beam " + std::to_string(beam) + " within one beam of " + std::to_string(want));
}

void default_scene_case() {
  // one transmitter, no geometry: channel v at v half wavelengths
  const prs::Profile p = prs::decode_profile(image_of(1, 32, 0, {}));
  Scene scene;
  scene.noise_rms = 0.0;
  Target t;
  t.range_bin = 30.0;
  t.doppler_bin = 3.0;
  t.sine_angle = -0.4;
  scene.targets.push_back(t);
  const prs::FrameOutput out = prs::run_frame(p, std::vector<uint32_t>(size_t(p.beams) * p.V, 0),
                                              frame_chirps(make_frame(p, scene)), 0, 0);
  std::vector<double> expected(16);
  for (unsigned v = 0; v < 16; ++v) expected[v] = pi * t.sine_angle * v;
  check(phase_error(prs::gather(p, out.rd, 30, 3), expected) < 0.02, "scene without a geometry: phase pi sine v");
}

}  // namespace

int main(int argc, char **argv) {
  if (argc > 1) scratch = argv[1];
  std::printf("scene check\n");
  geometry_cases();
  frame_case({"TDM 3 transmitters, d -5", 3, 20, 0, {}, -5.0, 27, 0});
  frame_case({"TDM 3 transmitters, d 13", 3, 20, 0, {}, 13.0, 13, 0});
  frame_case({"DDM 3 transmitters in bands 0, 1, 3, d -5", 3, 24, 1, {0, 8, 24}, -5.0, 27, 3});
  frame_case({"DDM 3 transmitters in bands 0, 1, 3, d 2", 3, 24, 1, {0, 8, 24}, 2.0, 2, 0});
  frame_case({"DDM 2 transmitters in bands 2, 1, d 12", 2, 24, 1, {16, 8}, 12.0, 12, 1});
  default_scene_case();
  std::printf("scene check: %d failure%s\n", failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
