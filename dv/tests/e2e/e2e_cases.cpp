#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <string>

#include "e2e_bench.h"

namespace e2e {

namespace {

using prs_tb::Interference;
using prs_tb::reason_name;

Scene scene_of(const std::vector<Target> &targets, uint64_t seed, double noise = 4.0) {
  Scene s;
  s.targets = targets;
  s.noise_rms = noise;
  s.seed = seed;
  return s;
}

Target target(double range_bin, double doppler_bin, double sine, double amplitude) {
  Target t;
  t.range_bin = range_bin;
  t.doppler_bin = doppler_bin;
  t.sine_angle = sine;
  t.amplitude = amplitude;
  return t;
}

// a few targets spread over range, Doppler and angle
Scene random_scene(std::mt19937_64 &rng, unsigned count, double range_lo, double range_hi) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<Target> targets;
  for (unsigned k = 0; k < count; ++k)
    targets.push_back(target(range_lo + (range_hi - range_lo) * unit(rng), -12.0 + 24.0 * unit(rng),
                             -0.8 + 1.6 * unit(rng), 0.05 + 0.15 * unit(rng)));
  return scene_of(targets, rng());
}

// frames that run alone or after an idle gap take the small profile's 17 loops. Frames queued back to back keep 32,
// because a 17-loop frame is captured faster than it is processed.
constexpr unsigned kGapLoops = 17;

void check_no_loss(Bench &b, unsigned done, unsigned aborted) {
  Env &env = b.env;
  b.check_reg(PRS_FRAMES_DONE, done, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  env.check(env.src.ready_drops == 0,
            "s_axis_tready never fell (" + std::to_string(env.src.ready_drops) + " low cycles)");
}

unsigned model_detections(Bench &b, uint16_t frame) { return unsigned(b.model(b.job(frame)).detection_records.size()); }

// ring_basic

void ring_basic(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const SlotSetup s0 = make_slot(main_profile(7, kGapLoops), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  std::mt19937_64 rng(env.rng());
  const unsigned frames = 2;
  for (unsigned f = 0; f < frames; ++f) {
    Scene scene = random_scene(rng, 3, 8.0, 110.0);
    for (unsigned rx = 0; rx < 16; ++rx) scene.dc_i[rx] = int(rng() % 101) - 50;
    b.add_frame(0, s0, scene, "ring_basic " + std::to_string(f), f ? 5000 : 0);
  }
  unsigned total = 0;
  for (unsigned f = 0; f < frames; ++f) total += model_detections(b, uint16_t(f));
  env.check(total >= 2 * frames, "scene gives detections in the model (" + std::to_string(total) + " over " +
                                     std::to_string(frames) + " frames)");

  b.run_to_idle(400000);
  check_no_loss(b, frames, 0);

  // frame interrupt
  env.check(env.top->irq_frame == 1, "irq_frame raised after the records were published");
  b.check_reg_mask(PRS_IRQ_STATUS, PRS_IRQ_FRAME, PRS_IRQ_FRAME, "IRQ_STATUS.FRAME");
  env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_FRAME);
  env.run_core(8);
  env.check(env.top->irq_frame == 0, "irq_frame falls after IRQ_STATUS.FRAME is cleared");
  b.check_reg(PRS_RING_TAIL, b.ring.tail_register(), "RING_TAIL");
}

// ring_empty

void ring_empty(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const SlotSetup s0 = make_slot(main_profile(7, kGapLoops), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  const uint16_t empty = b.add_frame(0, s0, scene_of({}, 11), "ring_empty noise only");
  std::mt19937_64 rng(env.rng());
  b.add_frame(0, s0, random_scene(rng, 2, 10.0, 100.0), "ring_empty targets after", 5000);
  env.check(model_detections(b, empty) == 0, "noise-only frame has no detection in the model");
  b.run_to_idle(300000);
  env.check(b.job(empty).recorded, "noise-only frame recorded");
  check_no_loss(b, 2, 0);
}

// ring_lastbins

void ring_lastbins(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  const SlotSetup s0 = make_slot(main_profile(), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  b.add_frame(0, s0, scene_of({target(127.0, 3.0, 0.3, 0.15), target(125.2, -6.0, -0.4, 0.1),
                               target(126.3, 9.0, 0.6, 0.12)}, 21),
              "ring_lastbins a");
  b.add_frame(0, s0, scene_of({target(126.8, -2.0, -0.2, 0.2), target(40.0, 5.0, 0.1, 0.1),
                               target(127.3, 12.0, 0.5, 0.08)}, 22),
              "ring_lastbins b", 5000);
  unsigned late = 0;
  for (uint16_t f = 0; f < 2; ++f)
    for (const prs::Record &r : b.model(b.job(f)).detection_records) late += (r[1] & 0x3FF) >= 124;
  env.check(late >= 3, "scene gives detections in range bins 124 to 127 in the model (" + std::to_string(late) + ")");
  b.run_to_idle(300000);
  check_no_loss(b, 2, 0);
}

// ring_sizes

void ring_sizes(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const SlotSetup large = make_slot(main_profile(8), layout.steer(0));
  const SlotSetup small = make_slot(main_profile(7), layout.steer(1));
  if (!b.bring_up(0, large)) return;
  b.host.place_steer(small);
  env.check(b.host.write_image(1, small.image) == 0, "slot 1 image written while idle");

  const uint16_t first = b.add_frame(0, large, scene_of({target(254.6, 4.0, 0.3, 0.15), target(252.0, -7.0, -0.5, 0.1),
                                                        target(255.0, 10.0, 0.0, 0.1), target(60.0, 2.0, 0.4, 0.1)}, 31),
                                     "ring_sizes 256 bins");
  const uint16_t second = b.add_frame(1, small, scene_of({target(126.5, -3.0, 0.2, 0.15), target(30.2, 6.0, -0.3, 0.1)}, 32),
                                      "ring_sizes 128 bins");
  unsigned late = 0;
  for (const prs::Record &r : b.model(b.job(first)).detection_records) late += (r[1] & 0x3FF) >= 248;
  env.check(late >= 2, "256-bin frame has detections in its last range bins in the model (" + std::to_string(late) + ")");

  // commit slot 1 for the second frame once the first has taken slot 0
  env.check(env.run_until([&]() { return env.apb.read(PRS_FRAME_COUNT) >= 1; }, 100000), "first frame started");
  env.check(!b.host.commit(1, small.seal, true, second), "commit of slot 1 at frame 1 written");
  const uint32_t armed = b.host.wait_commit();
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED || (armed & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE,
            "slot 1 armed for frame 1, COMMIT_STATUS " + hex(armed));
  b.run_to_idle(600000);
  const uint32_t status = env.apb.read(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && ((status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == 1 &&
                (status & PRS_CS_FRAME_VALID) && (status >> PRS_CS_FRAME_SHIFT) == second,
            "COMMIT_STATUS active, slot 1, first frame 1 (" + hex(status) + ")");
  env.check(b.job(first).half >= 0 && b.job(second).half >= 0 && b.job(first).half != b.job(second).half,
            "back-to-back frames in different halves (" + std::to_string(b.job(first).half) + ", " +
                std::to_string(b.job(second).half) + ")");
  check_no_loss(b, 2, 0);
}

// ring_overlap: the capture of a frame under the Doppler work of a 256-bin frame, one slot

void ring_overlap(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const SlotSetup large = make_slot(main_profile(8), layout.steer(0));
  if (!b.bring_up(0, large)) return;
  std::mt19937_64 rng(env.rng());
  b.add_frame(0, large, random_scene(rng, 3, 8.0, 250.0), "ring_overlap 256 bins a");
  b.add_frame(0, large, random_scene(rng, 3, 8.0, 250.0), "ring_overlap 256 bins b");
  b.run_to_idle(500000);
  check_no_loss(b, 2, 0);
}

// ring_single

void ring_single(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  const SlotSetup s0 = make_slot(main_profile(7, kGapLoops), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  const uint16_t f = b.add_frame(0, s0, scene_of({target(70.4, -4.0, 0.25, 0.2), target(100.0, 8.0, -0.5, 0.1)}, 41),
                                 "ring_single");
  b.run_to_idle(300000);
  FrameJob &j = b.job(f);
  env.check(j.recorded, "single frame recorded with no input after it");
  const uint64_t bound = frame_time_bound(s0.profile, unsigned(b.model(j).detection_records.size()), false);
  const uint64_t taken = j.last_response_cycle > j.last_beat_cycle ? j.last_response_cycle - j.last_beat_cycle : 0;
  env.check(j.last_response_cycle > j.last_beat_cycle && taken <= bound,
            "frame record answered " + std::to_string(taken) + " core cycles after the last sample, within the rule's " +
                std::to_string(bound));
  b.check_reg_mask(PRS_STATUS, PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS, 0, "STATUS capture and processing idle");
  check_no_loss(b, 1, 0);
}

// ring_full

// three targets on each of 12 range bins, in three parts of the Doppler span, so that a few frames fill the ring
Scene busy_scene(std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<Target> targets;
  for (unsigned k = 0; k < 12; ++k) {
    const double range_bin = 6.0 + 9.5 * k + 2.0 * unit(rng);
    targets.push_back(target(range_bin, -13.0 + 4.0 * unit(rng), -0.8 + 1.6 * unit(rng), 0.05 + 0.05 * unit(rng)));
    targets.push_back(target(range_bin, -2.0 + 4.0 * unit(rng), -0.8 + 1.6 * unit(rng), 0.05 + 0.05 * unit(rng)));
    targets.push_back(target(range_bin, 9.0 + 4.0 * unit(rng), -0.8 + 1.6 * unit(rng), 0.05 + 0.05 * unit(rng)));
  }
  return scene_of(targets, rng());
}

void ring_full(Env &env) {
  busy_memory(env);
  Layout layout;
  layout.ring_size = 64;
  Bench b(env, layout);
  const SlotSetup s0 = make_slot(main_profile(), layout.steer(0));
  if (!b.bring_up(0, s0, 64)) return;
  std::mt19937_64 rng(env.rng());

  // the host stops reading
  b.host_reads = false;
  const unsigned stalled = 4;
  for (unsigned f = 0; f < stalled; ++f) b.add_frame(0, s0, busy_scene(rng), "ring_full stalled " + std::to_string(f), f ? 3000 : 0);
  b.run_to_idle(stalled * 60000 + 100000);
  unsigned overflowed = 0, unrecorded = 0;
  for (const FrameJob &j : b.jobs) unrecorded += !j.recorded;
  for (const prs::Record &r : b.ring.memory) overflowed += (r[0] & 0xFF) == 0xF1 && ((r[2] >> 16) & 1);
  env.check(overflowed >= 1 && unrecorded >= 2,
            "model ring overflows with the stalled host (" + std::to_string(overflowed) + " frames with dropped records, " +
                std::to_string(unrecorded) + " frames without a record)");
  b.check_reg(PRS_FRAME_COUNT, stalled, "FRAME_COUNT after the stalled frames");
  b.check_reg_mask(PRS_STATUS, PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS, 0, "STATUS idle with a full ring");
  env.check(env.top->err_minor == 1, "err_minor raised by the ring overflow");

  // the host drains and frames are recorded again, back to back through both halves
  b.host_reads = true;
  b.drain();
  const unsigned after = 2;
  for (unsigned f = 0; f < after; ++f)
    b.add_frame(0, s0, random_scene(rng, 2, 10.0, 110.0), "ring_full after " + std::to_string(f), 0);
  b.run_to_idle(after * 40000 + 100000);
  const FrameJob &resumed = b.jobs[stalled];
  env.check(resumed.recorded, "first frame after the drain recorded");
  check_no_loss(b, stalled + after, 0);
}

// axi_error

void axi_error(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  const SlotSetup s0 = make_slot(main_profile(), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  std::mt19937_64 rng(env.rng());
  for (unsigned f = 0; f < 3; ++f) b.add_frame(0, s0, random_scene(rng, 3, 8.0, 110.0), "axi_error " + std::to_string(f), 0);
  const uint16_t victim = 1;
  b.expect_closed(victim, prs::kAborted, PRS_RSN_AXI_RESP);

  // one read burst of the victim's range cube gets SLVERR
  unsigned victim_reads = 0;
  bool injected = false;
  uint64_t injected_cycle = 0;
  b.hooks.push_back([&]() {
    env.axi.errors.clear();
    Vprs_top *t = env.top;
    if (injected || !(t->m_axi_arvalid && t->m_axi_arready) || (t->m_axi_aruser & 0xFFFF) != victim) return;
    const uint64_t addr = t->m_axi_araddr;
    for (int h = 0; h < 2; ++h)
      if (addr >= layout.half[h] && addr < layout.half[h] + s0.profile.exponent_base && ++victim_reads == 6) {
        env.axi.errors.push_back(prs_tb::ErrorRange{addr, 32ull * (t->m_axi_arlen + 1), true, false, 2});
        injected = true;
        injected_cycle = env.core_cycle;
      }
  });
  b.run_to_idle(400000);
  env.check(injected, "SLVERR given to a range-cube read of frame 1 at cycle " + std::to_string(injected_cycle));
  b.add_frame(0, s0, random_scene(rng, 2, 8.0, 110.0), "axi_error after", 0);
  b.run_to_idle(200000);
  b.check_reg(PRS_AXI_ERRORS, 1, "AXI_ERRORS");
  b.check_reg_mask(PRS_ERR_LAST_MAJOR, 0xFFFF001Fu, (uint32_t(victim) << 16) | PRS_RSN_AXI_RESP,
                   "ERR_LAST_MAJOR names AXI_RESP and frame 1");
  env.check(env.top->err_major == 1, "err_major raised");
  b.check_reg_mask(PRS_IRQ_STATUS, PRS_IRQ_ERROR, PRS_IRQ_ERROR, "IRQ_STATUS.ERROR");
  check_no_loss(b, 3, 1);
}

// steer_crc

void steer_crc(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  const SlotSetup s0 = make_slot(main_profile(7, kGapLoops), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  std::mt19937_64 rng(env.rng());

  // corrupt one coefficient after the commit has passed
  const uint64_t word = s0.profile.steer_base + 4ull * (s0.steer.size() / 2);
  env.mem.write32(word, s0.steer[s0.steer.size() / 2] ^ 0x00010000u);
  const uint16_t hit = b.add_frame(0, s0, random_scene(rng, 3, 8.0, 110.0), "steer_crc targets");
  const uint16_t quiet = b.add_frame(0, s0, scene_of({}, 51), "steer_crc no detections", 5000);
  const uint16_t again = b.add_frame(0, s0, random_scene(rng, 2, 8.0, 110.0), "steer_crc targets again", 5000);
  env.check(model_detections(b, hit) > 0 && model_detections(b, again) > 0 && model_detections(b, quiet) == 0,
            "model gives detections in frames 0 and 2 and none in frame 1");
  b.expect_closed(hit, prs::kAborted, PRS_RSN_STEER_CRC);
  b.expect_closed(again, prs::kAborted, PRS_RSN_STEER_CRC);
  b.run_to_idle(400000);
  b.check_reg_mask(PRS_ERR_LAST_MAJOR, 0x1Fu, PRS_RSN_STEER_CRC, "ERR_LAST_MAJOR names STEER_CRC");
  env.check(env.top->err_major == 1, "err_major raised");

  // the restored matrix passes again
  env.mem.write32(word, s0.steer[s0.steer.size() / 2]);
  b.add_frame(0, s0, random_scene(rng, 2, 8.0, 110.0), "steer_crc restored", 0);
  b.run_to_idle(200000);
  check_no_loss(b, 2, 2);
}

// accuracy_sqnr

void accuracy_sqnr(Env &env, const std::string &folder) {
  const std::string dir = folder.empty() ? std::string(".") : folder;
  Layout layout;
  Bench b(env, layout);
  b.check_cubes = true;
  busy_memory(env);
  const SlotSetup s0 = make_slot(main_profile(), layout.steer(0));
  if (!b.bring_up(0, s0)) return;
  const uint16_t f = b.add_frame(0, s0, scene_of({target(37.3, 5.4, 0.2, 1.0)}, 61, 0.0), "accuracy_sqnr full scale");
  b.run_to_idle(300000);
  FrameJob &j = b.job(f);
  const prs::Profile &p = s0.profile;
  if (j.half < 0) {
    env.check(false, "range-Doppler cube of the full-scale frame located");
    return;
  }

  // input, windows and the design's range-Doppler cube for the NumPy reference
  const uint64_t base = layout.half[j.half];
  std::ofstream meta(dir + "/meta.txt");
  unsigned max_exponent = 0;
  for (unsigned c = 0; c < p.Nc; ++c)
    max_exponent = std::max<unsigned>(max_exponent, env.mem.read8(base + p.exponent_base + c) & 0xF);
  meta << "range_bins " << p.R << "\nchirps " << p.Nc << "\nn_tx " << p.n_tx << "\nloops " << p.L << "\ndoppler "
       << p.N_d << "\ndop_shift " << p.dop_shift << "\nmax_exponent " << max_exponent << "\n";
  meta.close();
  std::ofstream input(dir + "/input.bin", std::ios::binary);
  for (unsigned c = 0; c < p.Nc; ++c)
    for (unsigned rx = 0; rx < 16; ++rx)
      for (unsigned n = 0; n < p.R; ++n) {
        const int16_t iq[2] = {j.samples->si(c, rx, n), j.samples->sq(c, rx, n)};
        input.write(reinterpret_cast<const char *>(iq), sizeof iq);
      }
  std::ofstream windows(dir + "/windows.bin", std::ios::binary);
  windows.write(reinterpret_cast<const char *>(p.range_window.data()), sizeof(int16_t) * p.R);
  windows.write(reinterpret_cast<const char *>(p.doppler_window.data()), sizeof(int16_t) * p.L);
  std::ofstream cube(dir + "/cube.bin", std::ios::binary);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d)
      for (unsigned v = 0; v < p.C; ++v) {
        const uint32_t word = env.mem.read32(base + prs::rd_cube_offset(p, r, d, v));
        cube.write(reinterpret_cast<const char *>(&word), sizeof word);
      }
  env.check(bool(input) && bool(windows) && bool(cube), "reference data written to " + dir);
  check_no_loss(b, 1, 0);
}

// accuracy_detect

struct Truth {
  uint16_t frame;
  unsigned r, d, beam;
  double sine, margin_db;
};

void accuracy_detect(Env &env) {
  busy_memory(env);
  Layout layout;
  Bench b(env, layout);
  const SlotSetup s0 = make_slot(main_profile(), layout.steer(0));
  const prs::Profile &p = s0.profile;
  // the targets are drawn before bring-up, so commit timing cannot change them
  std::mt19937_64 rng(env.rng());
  if (!b.bring_up(0, s0)) return;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const char *frames_env = std::getenv("E2E_DETECT_FRAMES");
  const char *targets_env = std::getenv("E2E_DETECT_TARGETS");
  const unsigned frames = frames_env ? unsigned(std::atoi(frames_env)) : 5;
  const unsigned required = targets_env ? unsigned(std::atoi(targets_env)) : 8;

  std::vector<Truth> truths;
  std::map<uint16_t, std::vector<Target>> frame_targets;
  unsigned below = 0;
  for (unsigned f = 0; f < frames; ++f) {
    // one to four targets on distinct range bins, off the bin edges, inside the beam grid, from below threshold to 22 dB above
    const unsigned count = 1 + unsigned(rng() % 4);
    std::vector<Target> targets;
    std::vector<unsigned> used;
    while (targets.size() < count) {
      const unsigned r = 6 + unsigned(rng() % (p.R - 12));
      if (std::any_of(used.begin(), used.end(), [&](unsigned u) { return (u > r ? u - r : r - u) < 10; })) continue;
      used.push_back(r);
      const int d = int(rng() % 29) - 14;
      const double edge = std::fabs(beam_sine(p, 0));
      targets.push_back(target(r + 0.5 * (unit(rng) - 0.5), d + 0.5 * (unit(rng) - 0.5), edge * (2.0 * unit(rng) - 1.0),
                               0.00001 * std::pow(10.0, 2.3 * unit(rng))));
    }
    const uint16_t frame = b.add_frame(0, s0, scene_of(targets, rng()), "accuracy_detect " + std::to_string(f), 2000);
    frame_targets[frame] = targets;

    // targets 3 dB or more above the model's threshold
    const prs::FrameOutput &out = b.model(b.job(frame));
    for (const Target &t : targets) {
      const unsigned r = unsigned(std::lround(t.range_bin));
      const unsigned d = unsigned((std::lround(t.doppler_bin) + int(p.N_d)) % int(p.N_d));
      const uint64_t m = out.cfar.map[size_t(r) * p.N_d + d];
      const uint64_t z = prs::cfar_noise(p, out.cfar.map, r, d);
      const double margin = 10.0 * std::log10(double(m) * 256.0 / std::max(1.0, double(p.alpha) * z));
      if (m * 256 < 2 * uint64_t(p.alpha) * z) {
        below++;
        continue;
      }
      truths.push_back(Truth{frame, r, d, nearest_beam(p, t.sine_angle), t.sine_angle, margin});
    }
  }
  b.run_to_idle(uint64_t(frames) * 40000 + 100000);

  // match against the design's records as they reached the ring
  auto found = [&](const Truth &t, const std::vector<prs::Record> &records) {
    for (const prs::Record &rec : records) {
      const unsigned r = rec[1] & 0x3FF, d = (rec[1] >> 16) & 0x1FF;
      const unsigned beam = ((rec[3] >> 8) & 0xFF) * p.n_az + (rec[3] & 0xFF);
      if (r == t.r && d == t.d && (beam > t.beam ? beam - t.beam : t.beam - beam) <= 1) return true;
    }
    return false;
  };
  unsigned matched = 0, model_matched = 0;
  for (const Truth &t : truths) {
    auto it = b.seen.find(t.frame);
    const bool hit = it != b.seen.end() && found(t, it->second.detections);
    model_matched += found(t, b.model(b.job(t.frame)).detection_records);
    matched += hit;
    if (!hit) {
      std::printf("  miss: frame %u range bin %u Doppler bin %u sine %.3f (beam %u), %.1f dB above threshold\n", t.frame,
                  t.r, t.d, t.sine, t.beam, t.margin_db);
      const prs::FrameOutput &out = b.model(b.job(t.frame));
      for (int dr = -1; dr <= 1; ++dr) {
        std::printf("    map r %u:", unsigned(t.r + dr));
        for (int dd = -1; dd <= 1; ++dd)
          std::printf(" %10u", out.cfar.map[size_t(t.r + dr) * p.N_d + (t.d + p.N_d + dd) % p.N_d]);
        std::printf("\n");
      }
      std::printf("    beam powers of the model's cell:");
      const prs::RdCube &rd = out.rd;
      for (unsigned beam = 0; beam < p.beams; ++beam) {
        double yi = 0.0, yq = 0.0;
        for (unsigned v = 0; v < p.C; ++v) {
          const prs::Sample x = prs::calibrate(rd.at(t.r, t.d, v), p.calibration[v]);
          const prs::Sample a = prs::pack_sample(s0.steer[size_t(beam) * p.C + v]);
          yi += double(a.i) * x.i - double(a.q) * x.q;
          yq += double(a.i) * x.q + double(a.q) * x.i;
        }
        std::printf(" %.3g", (yi * yi + yq * yq) / std::pow(2.0, 2.0 * (15 + p.beam_shift)));
      }
      std::printf("\n    targets of the frame:");
      for (const Target &other : frame_targets[t.frame])
        std::printf(" (range %.2f, Doppler %.2f, sine %.3f, amplitude %.5f)", other.range_bin, other.doppler_bin,
                    other.sine_angle, other.amplitude);
      std::printf("\n");
      if (it != b.seen.end())
        for (const prs::Record &rec : it->second.detections) {
          const unsigned r = rec[1] & 0x3FF, d = (rec[1] >> 16) & 0x1FF;
          if ((r > t.r ? r - t.r : t.r - r) <= 3)
            std::printf("    nearby detection: range bin %u Doppler bin %u beam %u\n", r, d,
                        ((rec[3] >> 8) & 0xFF) * p.n_az + (rec[3] & 0xFF));
        }
    }
  }
  const double rate = truths.empty() ? 0.0 : 100.0 * matched / truths.size();
  std::printf("  %zu targets 3 dB or more above threshold, %u below left out; design matched %u (%.2f %%), model %u\n",
              truths.size(), below, matched, rate, model_matched);
  env.check(truths.size() >= required, "at least " + std::to_string(required) + " targets 3 dB or more above threshold (" +
                                           std::to_string(truths.size()) + ")");
  char text[160];
  std::snprintf(text, sizeof text, "%.2f %% of targets matched in range bin, Doppler bin and within one beam (at least 99 %%)",
                rate);
  env.check(rate >= 99.0, text);
  check_no_loss(b, frames, 0);
}

std::string data_dir;

CaseRegistration reg_basic("ring_basic", ring_basic, 2000000);
CaseRegistration reg_empty("ring_empty", ring_empty, 1500000);
CaseRegistration reg_lastbins("ring_lastbins", ring_lastbins, 1500000);
CaseRegistration reg_sizes("ring_sizes", ring_sizes, 2500000);
CaseRegistration reg_overlap("ring_overlap", ring_overlap, 2500000);
CaseRegistration reg_single("ring_single", ring_single, 1000000);
CaseRegistration reg_full("ring_full", ring_full, 3000000);
CaseRegistration reg_axi("axi_error", axi_error, 2000000);
CaseRegistration reg_steer("steer_crc", steer_crc, 2000000);
CaseRegistration reg_sqnr("accuracy_sqnr", [](Env &env) { accuracy_sqnr(env, data_dir); }, 1000000);
CaseRegistration reg_detect("accuracy_detect", accuracy_detect, 4000000);

}  // namespace

}  // namespace e2e

int main(int argc, char **argv) {
  if (argc < 2) {
    std::printf("usage: %s <case> [seed] [data folder]\n", argv[0]);
    return 2;
  }
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  const std::string name = argv[1];
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 10) : 1;
  if (argc > 3) e2e::data_dir = argv[3];
  for (const e2e::CaseInfo &c : e2e::case_table()) {
    if (name != c.name) continue;
    e2e::Env env(seed);
    env.watchdog_cycles = c.watchdog;
    // give the asynchronous resets a falling edge before the first clock edge, because the harness starts
    // with both resets already low and the random initial state would otherwise reach the checkers
    env.top->core_rst_n = 1;
    env.top->ing_rst_n = 1;
    env.top->eval();
    env.top->core_rst_n = 0;
    env.top->ing_rst_n = 0;
    env.top->eval();
    std::printf("case %s, seed %llu\n", c.name, (unsigned long long)seed);
    c.run(env);
    const std::string final_text = env.finalize();
    env.check(final_text.find("FAIL") == std::string::npos && final_text.find("%Error") == std::string::npos,
              "checkers report no failure at the end");
    return env.finish(name);
  }
  std::printf("unknown case %s\n", name.c_str());
  std::printf("0 passed, 1 failed\n");
  return 1;
}
