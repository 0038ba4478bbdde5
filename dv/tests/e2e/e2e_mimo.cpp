#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "e2e_bench.h"

namespace e2e {

namespace {

using prs_tb::reason_name;

std::shared_ptr<const prs_tb::ArrayGeometry> shared_geometry() {
  static const auto array = std::make_shared<const prs_tb::ArrayGeometry>(prs_tb::read_geometry());
  return array;
}

const prs_tb::ArrayGeometry &geometry() { return *shared_geometry(); }

// a profile's slot with its beam grid
struct MimoSlot {
  SlotSetup slot;
  prs_tb::BeamGrid grid;
  double az_step = 0.0, el_step = 0.0;   // beam spacing in sine
};

// beams one null-to-null half width of the used part of the array apart, in azimuth and in elevation
MimoSlot mimo_slot(const prs::Profile &profile, uint64_t steer_base) {
  double az_lo = 1e9, az_hi = -1e9, el_lo = 1e9, el_hi = -1e9;
  for (unsigned v = 0; v < 16 * profile.n_tx; ++v) {
    az_lo = std::min(az_lo, geometry().az(v));
    az_hi = std::max(az_hi, geometry().az(v));
    el_lo = std::min(el_lo, geometry().el(v));
    el_hi = std::max(el_hi, geometry().el(v));
  }
  MimoSlot m;
  m.az_step = 2.0 / (az_hi - az_lo + 1.0);
  m.el_step = 2.0 / (el_hi - el_lo + 1.0);
  m.grid = prs_tb::sine_grid(profile.n_az, profile.n_el, 0.5 * (profile.n_az - 1) * m.az_step,
                             std::min(0.9, 0.5 * (profile.n_el - 1) * m.el_step));
  m.slot = make_grid_slot(profile, steer_base, geometry(), m.grid);
  return m;
}

prs::Profile tdm_profile(unsigned range_log2, unsigned n_tx, unsigned loops, unsigned dop_log2) {
  prs::Profile p = prs_tb::base_profile(range_log2, 0, n_tx, loops, dop_log2);
  p.max_dets = 256;
  std::vector<double> rows;
  for (unsigned v = 0; v < 16 * n_tx; ++v)
    if (std::find(rows.begin(), rows.end(), geometry().el(v)) == rows.end()) rows.push_back(geometry().el(v));
  p.n_az = 8;
  p.n_el = unsigned(rows.size());
  p.beam_shift = n_tx > 4 ? 4 : 2;
  return p;
}

// bands[t] is the band offset b_t of transmitter t, so s_t = b_t W
prs::Profile ddm_profile(unsigned range_log2, unsigned loops, unsigned dop_log2, unsigned bands_log2,
                         const std::vector<unsigned> &bands) {
  prs::Profile p = tdm_profile(range_log2, unsigned(bands.size()), loops, dop_log2);
  p.mimo = 1;
  p.bands_log2 = bands_log2;
  p.dp_guard = 1;
  p.dp_train_log2 = 1;
  const unsigned width = (1u << dop_log2) >> bands_log2;
  for (size_t t = 0; t < bands.size(); ++t) p.band_shift[t] = bands[t] * width;
  return p;
}

// a target at beam-space position (u, w), with u taken along the beam row of its elevation
Target echo(double range_bin, double doppler_bin, double u, double w, double amplitude) {
  Target t;
  t.range_bin = range_bin;
  t.doppler_bin = doppler_bin;
  t.azimuth = std::asin(u);
  t.elevation = std::asin(w);
  t.amplitude = amplitude;
  return t;
}

unsigned beam_of(const MimoSlot &m, const Target &t) { return prs_tb::nearest_beam(m.grid, t.azimuth, t.elevation); }

// targets on separate range bins, inside the beam grid
std::vector<Target> random_echoes(std::mt19937_64 &rng, const MimoSlot &m, unsigned count, double doppler_span,
                                  double amplitude_lo, double amplitude_hi, unsigned spacing = 12) {
  const prs::Profile &p = m.slot.profile;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double az_edge = std::sin(m.grid.azimuth.back()), el_edge = std::sin(m.grid.elevation.back());
  std::vector<Target> targets;
  std::vector<unsigned> used;
  for (unsigned tries = 0; targets.size() < count && tries < 1000; ++tries) {
    const unsigned r = 6 + unsigned(rng() % (p.R - 12));
    if (std::any_of(used.begin(), used.end(), [&](unsigned u) { return (u > r ? u - r : r - u) < spacing; })) continue;
    used.push_back(r);
    const double d = std::round(doppler_span * (2.0 * unit(rng) - 1.0)) + 0.5 * (unit(rng) - 0.5);
    targets.push_back(echo(r + 0.5 * (unit(rng) - 0.5), d, az_edge * (2.0 * unit(rng) - 1.0),
                           el_edge * (2.0 * unit(rng) - 1.0),
                           amplitude_lo * std::pow(amplitude_hi / amplitude_lo, unit(rng))));
  }
  return targets;
}

Scene mimo_scene(const std::vector<Target> &targets, uint64_t seed, double noise = 4.0) {
  Scene s;
  s.targets = targets;
  s.noise_rms = noise;
  s.seed = seed;
  s.geometry = shared_geometry();
  return s;
}

uint16_t add_echoes(Bench &b, unsigned slot, const SlotSetup &setup, const std::vector<Target> &targets, uint64_t seed,
                    const std::string &label, uint64_t gap = 0) {
  return b.add_frame(slot, setup, mimo_scene(targets, seed), label, gap);
}

void check_no_loss(Bench &b, unsigned done, unsigned aborted) {
  Env &env = b.env;
  b.check_reg(PRS_FRAMES_DONE, done, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  env.check(env.src.ready_drops == 0,
            "s_axis_tready never fell (" + std::to_string(env.src.ready_drops) + " low cycles)");
}

unsigned model_detections(Bench &b, uint16_t frame) { return unsigned(b.model(b.job(frame)).detection_records.size()); }

// records of the model's detections with the transmitter-slot phase left in the gathered samples
std::vector<prs::Record> uncompensated_records(const prs::Profile &p, const std::vector<uint32_t> &steer,
                                              const prs::FrameOutput &out, uint16_t frame) {
  std::vector<prs::Record> records;
  for (const prs::Detection &det : out.cfar.detections) {
    std::vector<prs::Sample> channels(p.V);
    for (unsigned v = 0; v < p.V; ++v) channels[v] = out.rd.at(det.r, det.d, v);
    records.push_back(prs::detection_record(frame, det, prs::beamform(p, channels, steer)));
  }
  return records;
}

// tells whether the design's records are the model's records without the TDM compensation
void note_uncompensated(Bench &b, const SlotSetup &setup) {
  unsigned same = 0, total = 0;
  for (FrameJob &j : b.jobs) {
    auto it = b.seen.find(j.frame);
    if (it == b.seen.end() || !j.model_ready) continue;
    const std::vector<prs::Record> plain = uncompensated_records(setup.profile, setup.steer, j.out, j.frame);
    const std::vector<prs::Record> &seen = it->second.detections;
    for (size_t k = 0; k < std::min(plain.size(), seen.size()); ++k) same += plain[k] == seen[k];
    total += unsigned(plain.size());
  }
  std::printf("  %u of %u detection records equal the model's records without TDM compensation\n", same, total);
}

// a profile's frames with a few targets each, checked bit-exact in the ring
void run_frames(Env &env, Bench &b, std::mt19937_64 &rng, const MimoSlot &m, const std::string &name, unsigned frames,
                double doppler_span, unsigned count, uint64_t gap) {
  std::vector<uint16_t> numbers;
  for (unsigned f = 0; f < frames; ++f)
    numbers.push_back(add_echoes(b, 0, m.slot, random_echoes(rng, m, count, doppler_span, 0.004, 0.02), rng(),
                                 name + " " + std::to_string(f), f ? gap : 0));
  unsigned total = 0;
  for (uint16_t f : numbers) total += model_detections(b, f);
  env.check(total >= 2 * frames, "scene gives detections in the model (" + std::to_string(total) + " over " +
                                      std::to_string(frames) + " frames)");
}

void show_profile(const prs::Profile &p) {
  std::printf("  profile: %s, %u transmitters, %u range bins, %u chirps, %u Doppler points", p.mimo ? "DDM" : "TDM", p.n_tx,
              p.R, p.Nc, p.N_d);
  if (p.mimo) std::printf(", K %u, W %u, Doppler arm %u + %u", p.K, p.W, p.dp_guard, p.t_d);
  std::printf(", %u cube and %u virtual channels, %u x %u beams\n", p.C, p.V, p.n_az, p.n_el);
}

// mimo_tdm12_fast

void mimo_tdm12_fast(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const MimoSlot m = mimo_slot(tdm_profile(7, 12, 17, 5), layout.steer(0));
  const prs::Profile &p = m.slot.profile;
  show_profile(p);
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(0, m.slot)) return;

  // targets near the Doppler edge, where the slot phase of transmitter 11 reaches 2.5 rad, each placed between two
  // beams on the side towards which the uncompensated phase slope pulls it
  auto fast = [&](double range_bin, double doppler_bin, unsigned az, unsigned el, double amplitude) {
    const double u = std::sin(m.grid.azimuth[az]) + (doppler_bin > 0 ? 0.3 : -0.3) * m.az_step;
    return echo(range_bin, doppler_bin, u, std::sin(m.grid.elevation[el]), amplitude);
  };
  const uint16_t frame = add_echoes(b, 0, m.slot,
                                    {fast(20.2, 14.0, 2, 1, 0.01), fast(45.0, -13.0, 5, 2, 0.012),
                                     fast(70.3, 12.0, 3, 0, 0.008), fast(100.0, -15.0, 6, 1, 0.01),
                                     fast(30.0, -14.0, 4, 0, 0.01), fast(60.4, 15.0, 1, 1, 0.012),
                                     fast(90.0, 3.0, 4, 2, 0.01)},
                                    rng(), "mimo_tdm12_fast");

  // the compensation must change the records of this scene
  unsigned changed = 0, moved = 0;
  const prs::FrameOutput &out = b.model(b.job(frame));
  const std::vector<prs::Record> plain = uncompensated_records(p, m.slot.steer, out, frame);
  const unsigned detections = unsigned(plain.size());
  for (size_t k = 0; k < plain.size(); ++k) {
    changed += plain[k] != out.detection_records[k];
    moved += (plain[k][3] & 0xFFFF) != (out.detection_records[k][3] & 0xFFFF);
  }
  std::printf("  model: %u detections, %u records change and %u peak beams move without the compensation\n",
              detections, changed, moved);
  env.check(detections >= 6 && changed == detections && moved >= 3,
            "every model record depends on the TDM compensation and at least 3 peak beams move without it");

  b.run_to_idle(1500000);
  note_uncompensated(b, m.slot);
  check_no_loss(b, 1, 0);
}

// mimo_tdm4_padded, mimo_tdm8_padded

void tdm_padded(Env &env, const std::string &name, unsigned n_tx, unsigned loops, unsigned dop_log2) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const MimoSlot m = mimo_slot(tdm_profile(7, n_tx, loops, dop_log2), layout.steer(0));
  show_profile(m.slot.profile);
  env.check(m.slot.profile.L < m.slot.profile.N_d, "loops below the Doppler size, so the Doppler input is zero-padded");
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(0, m.slot)) return;
  run_frames(env, b, rng, m, name, 1, 0.4 * m.slot.profile.N_d, 5, 5000);
  b.run_to_idle(1500000);
  note_uncompensated(b, m.slot);
  check_no_loss(b, 1, 0);
}

void mimo_tdm4_padded(Env &env) { tdm_padded(env, "mimo_tdm4_padded", 4, 17, 5); }
void mimo_tdm8_padded(Env &env) { tdm_padded(env, "mimo_tdm8_padded", 8, 17, 5); }

// mimo_ddm12_k16, mimo_ddm4_k8

void ddm_case(Env &env, const std::string &name, const prs::Profile &profile) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const MimoSlot m = mimo_slot(profile, layout.steer(0));
  const prs::Profile &p = m.slot.profile;
  show_profile(p);
  env.check(prs::ranges_legal(p), "profile legal in the model");
  std::mt19937_64 rng(env.rng());
  const bool armed = b.bring_up(0, m.slot);
  run_frames(env, b, rng, m, name, 1, 0.45 * p.N_d, 8, 5000);

  // band shifts other than 0 must occur, or the band search is not exercised
  std::map<unsigned, unsigned> shifts;
  for (FrameJob &j : b.jobs)
    for (const prs::Detection &det : b.model(j).cfar.detections) shifts[det.band_shift]++;
  std::printf("  model band shifts:");
  for (const auto &s : shifts) std::printf(" q %u x %u", s.first, s.second);
  std::printf("\n");
  env.check(shifts.size() >= 3, "model detections with at least 3 different band shifts");
  if (!armed) return;

  b.run_to_idle(1500000);
  check_no_loss(b, 1, 0);
}

void mimo_ddm12_k16(Env &env) {
  ddm_case(env, "mimo_ddm12_k16", ddm_profile(7, 80, 7, 4, {0, 5, 10, 15, 4, 9, 14, 3, 8, 13, 2, 7}));
}

void mimo_ddm4_k8(Env &env) { ddm_case(env, "mimo_ddm4_k8", ddm_profile(7, 40, 6, 3, {0, 3, 5, 6})); }

// mimo_ddm_arm_limit: W is a power of two, so the longest legal Doppler arm gives 2 (g_d + t_d) + 1 = W - 1

void mimo_ddm_arm_limit(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  prs::Profile limit = ddm_profile(7, 33, 6, 2, {0, 1, 3});
  limit.dp_guard = 3;
  limit.dp_train_log2 = 2;
  const MimoSlot m = mimo_slot(limit, layout.steer(0));
  const prs::Profile &p = m.slot.profile;
  show_profile(p);
  env.check(2 * (p.dp_guard + p.t_d) + 1 == p.W - 1 && prs::ranges_legal(p),
            "Doppler arm spans W - 1 cells and the profile is legal in the model");
  prs::Profile over = limit;
  over.dp_guard = 4;
  const MimoSlot m1 = mimo_slot(over, layout.steer(1));
  env.check(!prs::ranges_legal(m1.slot.profile), "one more guard cell is illegal in the model");
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(0, m.slot)) return;

  const uint16_t first =
      add_echoes(b, 0, m.slot, random_echoes(rng, m, 5, 0.45 * p.N_d, 0.004, 0.02), rng(), "mimo_ddm_arm_limit a");
  b.run_until_recorded(first, 600000);

  // the commit one guard cell over the limit is refused and the running profile stays
  b.host.place_steer(m1.slot);
  env.check(b.host.write_image(1, m1.slot.image) == 0, "slot 1 image written");
  env.check(!b.host.commit(1, m1.slot.seal), "commit of slot 1 written");
  const uint32_t status = b.host.wait_commit();
  prs::CommitRequest request;
  request.seal = m1.slot.seal;
  request.half_size = layout.half_size;
  const unsigned expected = prs::commit_check(m1.slot.image, request, m1.slot.steer);
  env.check(expected == PRS_RSN_COMMIT_RANGE, std::string("model rejects slot 1 with ") + reason_name(expected));
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == expected,
            "COMMIT_STATUS rejected with the model's reason (" + hex(status) + ")");
  add_echoes(b, 0, m.slot, random_echoes(rng, m, 5, 0.45 * p.N_d, 0.004, 0.02), rng(), "mimo_ddm_arm_limit b");
  b.run_to_idle(800000);
  unsigned total = 0;
  for (FrameJob &j : b.jobs) total += unsigned(b.model(j).detection_records.size());
  env.check(total >= 4, "model detections over both frames (" + std::to_string(total) + ")");
  check_no_loss(b, 2, 0);
}

// mimo_ddm_to_tdm

void mimo_ddm_to_tdm(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const MimoSlot ddm = mimo_slot(ddm_profile(7, 48, 6, 3, {0, 3, 5, 6}), layout.steer(0));
  const MimoSlot tdm = mimo_slot(tdm_profile(7, 4, 17, 5), layout.steer(1));
  show_profile(ddm.slot.profile);
  show_profile(tdm.slot.profile);
  std::mt19937_64 rng(env.rng());
  const bool armed = b.bring_up(0, ddm.slot);
  b.host.place_steer(tdm.slot);
  env.check(b.host.write_image(1, tdm.slot.image) == 0, "slot 1 image written while idle");

  // the same targets in both modes, back to back
  const std::vector<Target> targets = random_echoes(rng, tdm, 5, 12.0, 0.006, 0.02);
  const uint16_t first = add_echoes(b, 0, ddm.slot, targets, rng(), "mimo_ddm_to_tdm DDM");
  const uint16_t second = add_echoes(b, 1, tdm.slot, targets, rng(), "mimo_ddm_to_tdm TDM");
  env.check(model_detections(b, first) >= 2 && model_detections(b, second) >= 2,
            "model detections in both frames (" + std::to_string(model_detections(b, first)) + ", " +
                std::to_string(model_detections(b, second)) + ")");
  if (!armed) return;

  env.check(env.run_until([&]() { return env.apb.read(PRS_FRAME_COUNT) >= 1; }, 200000), "DDM frame started");
  env.check(!b.host.commit(1, tdm.slot.seal, true, second), "commit of slot 1 at frame 1 written");
  const uint32_t pending = b.host.wait_commit();
  env.check((pending & PRS_CS_RESULT_MASK) == PRS_CS_ARMED || (pending & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE,
            "slot 1 armed for frame 1, COMMIT_STATUS " + hex(pending));
  b.run_to_idle(1000000);
  const uint32_t status = env.apb.read(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && ((status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == 1 &&
                (status >> PRS_CS_FRAME_SHIFT) == second,
            "COMMIT_STATUS active, slot 1, first frame 1 (" + hex(status) + ")");
  env.check(b.job(first).half >= 0 && b.job(second).half >= 0 && b.job(first).half != b.job(second).half,
            "consecutive frames in different halves");
  env.check(b.job(second).first_beat_cycle < b.job(first).publish_cycle,
            "TDM frame captured while the DDM frame was processed");
  check_no_loss(b, 2, 0);
}

// accuracy_mimo

struct Truth {
  uint16_t frame;
  unsigned profile, r, d, az, el;
  double azimuth, elevation, margin_db;
};

unsigned env_count(const char *name, unsigned fallback) {
  const char *text = std::getenv(name);
  return text ? unsigned(std::atoi(text)) : fallback;
}

unsigned distance(unsigned a, unsigned b) { return a > b ? a - b : b - a; }

void accuracy_mimo(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  const unsigned frames = env_count("E2E_ACCURACY_FRAMES", 1);
  const unsigned required = env_count("E2E_ACCURACY_TARGETS", 8);

  // profiles to run, as digits; the 12-transmitter profiles cost most of the run time
  const char *chosen_text = std::getenv("E2E_ACCURACY_PROFILES");
  const std::string chosen = chosen_text ? chosen_text : "02";

  // one profile per slot, used in turn; amplitudes run from near the threshold to about 26 dB above it
  struct Setup {
    MimoSlot m;
    double amplitude_lo, amplitude_hi;
  };
  // smaller beam shifts keep the beams of weak targets well above the rounding step
  auto weak = [](prs::Profile p) {
    p.beam_shift = p.n_tx > 4 ? 1 : 0;
    return p;
  };
  const std::vector<Setup> setups = {
      {mimo_slot(weak(tdm_profile(7, 4, 32, 5)), layout.steer(0)), 2e-5, 4e-4},
      {mimo_slot(weak(tdm_profile(7, 12, 20, 5)), layout.steer(1)), 4e-5, 8e-4},
      {mimo_slot(weak(ddm_profile(7, 64, 6, 3, {0, 3, 5, 6})), layout.steer(2)), 7e-6, 2e-4},
      {mimo_slot(weak(ddm_profile(7, 128, 7, 4, {0, 5, 10, 15, 4, 9, 14, 3, 8, 13, 2, 7})), layout.steer(3)), 4e-6,
       1e-4}};
  std::vector<unsigned> order;
  for (char c : chosen)
    if (c >= '0' && c < char('0' + setups.size())) order.push_back(unsigned(c - '0'));
  env.check(!order.empty() && order.size() == chosen.size(), "profiles " + chosen + " known");
  if (order.empty()) return;
  for (unsigned k : order) show_profile(setups[k].m.slot.profile);
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(order[0], setups[order[0]].m.slot)) return;

  std::vector<Truth> truths;
  std::map<uint16_t, std::vector<Target>> frame_targets;
  unsigned below = 0;
  std::vector<unsigned> per_profile_below(setups.size());
  for (unsigned k : order) {
    const MimoSlot &m = setups[k].m;
    const prs::Profile &p = m.slot.profile;
    if (k != order[0]) {
      const uint32_t status = b.host.load_slot(k, m.slot);
      env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED,
                "slot " + std::to_string(k) + " armed, COMMIT_STATUS " + hex(status));
      if ((status & PRS_CS_RESULT_MASK) != PRS_CS_ARMED) break;
    }
    for (unsigned f = 0; f < frames; ++f) {
      const std::vector<Target> targets =
          random_echoes(rng, m, 8, 0.45 * p.N_d, setups[k].amplitude_lo, setups[k].amplitude_hi);
      const uint16_t frame = add_echoes(b, k, m.slot, targets, rng(),
                                        "accuracy_mimo profile " + std::to_string(k) + " frame " + std::to_string(f), 2000);
      frame_targets[frame] = targets;

      // targets 3 dB or more above the model's threshold on the CFAR line
      const prs::FrameOutput &out = b.model(b.job(frame));
      for (const Target &t : targets) {
        const unsigned r = unsigned(std::lround(t.range_bin));
        const unsigned d = unsigned((std::lround(t.doppler_bin) + int(p.N_d)) % int(p.N_d));
        const uint64_t cell = p.mimo ? out.cfar.folded[size_t(r) * p.W + d % p.W] : out.cfar.map[size_t(r) * p.N_d + d];
        const uint64_t z = prs::cfar_noise(p, out.cfar.map, r, d);
        const double margin = 10.0 * std::log10(double(cell) * 256.0 / std::max(1.0, double(p.alpha) * z));
        if (cell * 256 < 2 * uint64_t(p.alpha) * z) {
          below++;
          per_profile_below[k]++;
          continue;
        }
        const unsigned beam = beam_of(m, t);
        truths.push_back(Truth{frame, k, r, d, beam % p.n_az, beam / p.n_az, t.azimuth, t.elevation, margin});
      }
    }
    b.run_to_idle(uint64_t(frames) * 300000 + 200000);
    if (b.frames_closed() != b.jobs.size()) break;
  }

  // match against the design's records as they reached the ring
  auto found = [&](const Truth &t, const std::vector<prs::Record> &records) {
    for (const prs::Record &rec : records)
      if ((rec[1] & 0x3FF) == t.r && ((rec[1] >> 16) & 0x1FF) == t.d && distance(rec[3] & 0xFF, t.az) <= 1 &&
          distance((rec[3] >> 8) & 0xFF, t.el) <= 1)
        return true;
    return false;
  };
  unsigned matched = 0, model_matched = 0;
  std::vector<unsigned> per_profile(setups.size()), per_profile_matched(setups.size());
  for (const Truth &t : truths) {
    auto it = b.seen.find(t.frame);
    const bool hit = it != b.seen.end() && found(t, it->second.detections);
    model_matched += found(t, b.model(b.job(t.frame)).detection_records);
    matched += hit;
    per_profile[t.profile]++;
    per_profile_matched[t.profile] += hit;
    if (hit) continue;
    std::printf("  miss: profile %u frame %u range bin %u Doppler bin %u azimuth %.4f rad (beam %u) elevation %.4f rad "
                "(beam %u), %.1f dB above threshold\n",
                t.profile, t.frame, t.r, t.d, t.azimuth, t.az, t.elevation, t.el, t.margin_db);
    std::printf("    targets of the frame (range, Doppler, azimuth, elevation, amplitude):");
    for (const Target &o : frame_targets[t.frame])
      std::printf(" (%.2f, %.2f, %.4f, %.4f, %.2g)", o.range_bin, o.doppler_bin, o.azimuth, o.elevation, o.amplitude);
    std::printf("\n");
    if (it != b.seen.end())
      for (const prs::Record &rec : it->second.detections)
        if (distance(rec[1] & 0x3FF, t.r) <= 3)
          std::printf("    nearby detection: range bin %u Doppler bin %u azimuth beam %u elevation beam %u band shift %u\n",
                      rec[1] & 0x3FF, (rec[1] >> 16) & 0x1FF, rec[3] & 0xFF, (rec[3] >> 8) & 0xFF, (rec[3] >> 16) & 0xF);
  }
  for (unsigned k : order)
    std::printf("  profile %u: %u of %u matched, %u below left out\n", k, per_profile_matched[k], per_profile[k],
                per_profile_below[k]);
  const double rate = truths.empty() ? 0.0 : 100.0 * matched / truths.size();
  env.check(truths.size() >= required, "at least " + std::to_string(required) +
                                           " targets 3 dB or more above threshold (" + std::to_string(truths.size()) +
                                           ", " + std::to_string(below) + " below left out)");
  char text[200];
  std::snprintf(text, sizeof text,
                "%.2f %% of targets matched in range bin, Doppler bin and within one beam in azimuth and elevation "
                "(at least 99 %%)",
                rate);
  env.check(rate >= 99.0, text);
  check_no_loss(b, unsigned(b.jobs.size()), 0);
  std::printf("detection accuracy: %u of %zu targets matched, %.2f %% (model %u)\n", matched, truths.size(), rate,
              model_matched);
}

// latency

// rows of 16 targets on alternate Doppler bins every third range bin, so the range arm sees only the -6 dB
// window leakage of one neighbouring row and every target is a detection; one row near the start, the rest at the end
std::vector<Target> latency_targets(const MimoSlot &m, std::mt19937_64 &rng, unsigned late_rows) {
  const prs::Profile &p = m.slot.profile;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double az_edge = std::sin(m.grid.azimuth.back()), el_edge = std::sin(m.grid.elevation.back());
  std::vector<Target> targets;
  auto row = [&](double r) {
    for (unsigned k = 0; k < 16; ++k)
      targets.push_back(echo(r, -16.0 + 2.0 * k, az_edge * (2.0 * unit(rng) - 1.0), el_edge * (2.0 * unit(rng) - 1.0),
                             0.002));
  };
  row(8.0);
  for (unsigned k = 0; k < late_rows; ++k) row(p.R - 2 - 3.0 * k);
  return targets;
}

void latency(Env &env) {
  env.axi.cfg = prs_tb::MemConfig::reference_system();
  Layout layout;
  layout.half_size = 0x02000000ull;
  layout.ring_size = 2048;
  Bench b(env, layout);
  b.poll_interval = 64;
  prs::Profile profile = tdm_profile(9, 12, 22, 5);
  profile.cfar_comb = 3;
  profile.rg_guard = 0;
  profile.rg_train_log2 = 1;
  profile.alpha = 2 * 256;
  profile.int_shift = 8;
  profile.max_dets = 512;
  profile.n_az = 16;
  profile.n_el = 8;
  profile.beam_shift = 3;
  for (unsigned l = 0; l < profile.loops; ++l) profile.doppler_window[l] = 32767;
  const MimoSlot m = mimo_slot(profile, layout.steer(0));
  const prs::Profile &p = m.slot.profile;
  show_profile(p);
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(0, m.slot, layout.ring_size, 1000000)) return;

  // this frame, then the next one captured while its Doppler work runs
  const uint16_t f = add_echoes(b, 0, m.slot, latency_targets(m, rng, 31), rng(), "latency");
  const uint16_t next = add_echoes(b, 0, m.slot, random_echoes(rng, m, 8, 12.0, 0.004, 0.01), rng(), "latency next");
  const prs::FrameOutput &out = b.model(b.job(f));
  unsigned late = 0;
  for (const prs::Detection &det : out.cfar.detections) late += det.r >= p.R - 96;
  const unsigned detections = unsigned(out.detection_records.size());
  std::printf("  model: %u detection records, %u of them in the last 96 range bins, status %u\n", detections, late,
              out.summary.status);
  env.check(detections == 512 && late == 496 && out.summary.status == prs::kGood,
            "frame gives 512 detections in the model, 496 of them in the last 96 range bins");

  // breakdown from the AXI port: last cube write of the frame and the steering-matrix passes of its batches
  uint64_t last_cube_write = 0;
  std::vector<uint64_t> batch_starts;
  b.hooks.push_back([&]() {
    Vprs_top *t = env.top;
    const uint64_t addr = t->m_axi_awaddr;
    const bool cube = (addr >= layout.half[0] && addr < layout.half[0] + layout.half_size) ||
                      (addr >= layout.half[1] && addr < layout.half[1] + layout.half_size);
    if (t->m_axi_awvalid && t->m_axi_awready && cube && (t->m_axi_awuser & 0xFFFF) == f) last_cube_write = env.core_cycle;
    if (t->m_axi_arvalid && t->m_axi_arready && t->m_axi_araddr == p.steer_base && (t->m_axi_aruser & 0xFFFF) == f)
      batch_starts.push_back(env.core_cycle);
  });

  b.run_to_idle(6000000);
  FrameJob &j = b.job(f);
  const uint64_t limit = 1437500;
  const uint64_t taken =
      j.last_detection_response_cycle > j.last_beat_cycle ? j.last_detection_response_cycle - j.last_beat_cycle : 0;
  const uint64_t processing = j.last_response_cycle > j.last_beat_cycle ? j.last_response_cycle - j.last_beat_cycle : 0;
  const uint64_t bound = frame_time_bound(p, detections, true);
  std::printf("  last sample at core cycle %llu, last detection record answered at %llu, frame record at %llu\n",
              (unsigned long long)j.last_beat_cycle, (unsigned long long)j.last_detection_response_cycle,
              (unsigned long long)j.last_response_cycle);
  std::printf("  next frame captured from core cycle %llu to %llu\n", (unsigned long long)b.job(next).first_beat_cycle,
              (unsigned long long)b.job(next).last_beat_cycle);
  std::printf("  processing %llu core cycles against the frame timing rule's %llu\n", (unsigned long long)processing,
              (unsigned long long)bound);
  std::printf("  last cube write %llu core cycles after the last sample; %zu steering-matrix passes",
              (unsigned long long)(last_cube_write - j.last_beat_cycle), batch_starts.size());
  if (!batch_starts.empty())
    std::printf(", the first %llu and the last %llu core cycles after the last sample",
                (unsigned long long)(batch_starts.front() - std::min(batch_starts.front(), j.last_beat_cycle)),
                (unsigned long long)(batch_starts.back() - std::min(batch_starts.back(), j.last_beat_cycle)));
  std::printf("\n");
  env.check(b.job(next).first_beat_cycle > j.last_beat_cycle && b.job(next).first_beat_cycle < j.last_response_cycle,
            "next frame captured while this frame was processed");
  env.check(j.recorded && processing > 0 && processing <= bound,
            "processing time within the frame timing rule's " + std::to_string(bound) + " core cycles");
  env.check(j.recorded && taken > 0 && taken <= limit,
            "frame latency " + std::to_string(taken) + " core cycles within 1437500 (2.5 ms at 575 MHz)");
  check_no_loss(b, 2, 0);
  std::printf("frame latency: %llu core cycles, %.3f ms at 575 MHz, limit 1437500\n", (unsigned long long)taken,
              taken / 575e3);
}

CaseRegistration reg_tdm12("mimo_tdm12_fast", mimo_tdm12_fast, 3000000);
CaseRegistration reg_tdm4("mimo_tdm4_padded", mimo_tdm4_padded, 3000000);
CaseRegistration reg_tdm8("mimo_tdm8_padded", mimo_tdm8_padded, 3000000);
CaseRegistration reg_ddm12("mimo_ddm12_k16", mimo_ddm12_k16, 3000000);
CaseRegistration reg_ddm4("mimo_ddm4_k8", mimo_ddm4_k8, 3000000);
CaseRegistration reg_limit("mimo_ddm_arm_limit", mimo_ddm_arm_limit, 3000000);
CaseRegistration reg_switch("mimo_ddm_to_tdm", mimo_ddm_to_tdm, 3000000);
CaseRegistration reg_accuracy("accuracy_mimo", accuracy_mimo, 100000000);
CaseRegistration reg_latency("latency", latency, 8000000);

}  // namespace

}  // namespace e2e
