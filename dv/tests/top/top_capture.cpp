#include <cstdio>
#include <deque>
#include <regex>

#include "top_bench.h"

namespace prs_tb {

namespace {

// bring up one slot and run frames back to back through the capture path
void run_capture(Bench &b, const prs::Profile &profile, const std::vector<Scene> &scenes, const std::string &label,
                 uint64_t limit) {
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(profile, b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  // two frames back to back at a time, which the frame timing rule allows for any profile
  for (size_t k = 0; k < scenes.size(); ++k) {
    b.push_good(0, setup, scenes[k], label + " frame " + std::to_string(k));
    if (k % 2 == 1 || k + 1 == scenes.size()) b.wait_frames(limit);
  }
  b.check_src_ready(label);
  b.check_reg(PRS_FRAMES_DONE, unsigned(scenes.size()), "FRAMES_DONE");
}

void capture_points(Bench &b, unsigned range_log2, unsigned frames) {
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < frames; ++k) scenes.push_back(simple_scene(b.env.rng() % 1000 + 1, 2 + k));
  // three times the capture time of the frames, so that a frame that never closes fails soon
  const uint64_t frame_cycles = uint64_t(17) * (2u << range_log2) * 4;
  run_capture(b, small_profile(range_log2), scenes, std::to_string(1u << range_log2) + " points",
              3 * frames * frame_cycles + 100000);
}

void capture_decimation(Bench &b, unsigned dec) {
  prs::Profile p = small_profile(7, dec);
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < case_option("frames", 1); ++k) {
    Scene s = simple_scene(b.env.rng() % 1000 + 1, 2);
    // out-of-band tone that the decimation filters must remove
    Target alias;
    alias.range_bin = 0.8 * p.R * (1 << dec);
    alias.amplitude = 0.2;
    s.targets.push_back(alias);
    scenes.push_back(s);
  }
  run_capture(b, p, scenes, "decimation " + std::to_string(1 << dec), 900000);
}

void capture_blank(Bench &b) {
  prs::Profile p = small_profile(7, 0);
  p.dc_shift = 5;
  p.blank_thresh = 24000;
  p.blank_len = 3;
  for (unsigned k = 0; k < 16; ++k) {
    p.iq_a[k] = int16_t(15600 + 20 * k);
    p.iq_b[k] = int16_t(-490 + 10 * k);
  }
  const prs::Profile derived = prepare_slot(p, b.host.layout.steer(0)).profile;
  const unsigned instants = derived.R * derived.D;
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < case_option("frames", 1); ++k) {
    Scene s = simple_scene(b.env.rng() % 1000 + 1, 2);
    for (unsigned rx = 0; rx < 16; ++rx) {
      s.dc_i[rx] = 1500 + 37 * int(rx);
      s.dc_q[rx] = -1200 + 29 * int(rx);
    }
    s.iq_gain = 1.05;
    s.iq_phase = 0.03;
    // a saturating burst that runs from the end of one chirp into the next
    Interference burst;
    burst.chirp = 3 + 5 * k;
    burst.start = instants - 12;
    burst.length = 30;
    burst.amplitude = 1.6;
    s.bursts.push_back(burst);
    // and a short one below the threshold on some receivers
    Interference weak;
    weak.chirp = 6;
    weak.start = 40;
    weak.length = 5;
    weak.amplitude = 0.3;
    weak.receivers = 0x00F0;
    s.bursts.push_back(weak);
    scenes.push_back(s);

    // the model must see the burst saturate and be blanked on both sides of the chirp boundary
    const std::vector<prs::Channels> chirps = frame_chirps(make_frame(derived, s));
    prs::DfeState state;
    prs::dfe_frame_start(state);
    prs::DfeStats stats;
    for (unsigned c = 0; c < derived.Nc; ++c) {
      prs::Channels decimated;
      const prs::DfeStats before = stats;
      prs::dfe_chirp(derived, state, chirps[c], decimated, stats);
      if (c == burst.chirp || c == burst.chirp + 1)
        b.env.check(stats.full_scale > before.full_scale && stats.blanked > before.blanked,
                    "model: full-scale and blanked samples in chirp " + std::to_string(c) + " of frame " +
                        std::to_string(k));
    }
    std::printf("  frame %u: model counts %llu full-scale and %llu blanked samples\n", k,
                (unsigned long long)stats.full_scale, (unsigned long long)stats.blanked);
  }
  run_capture(b, p, scenes, "blanking and DC notch", 900000);
}

// 128, 1,024 and 128 points with no gap, so one large frame gives both orders
void sizes_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup small = prepare_slot(small_profile(7), b.host.layout.steer(0));
  const SlotSetup large = prepare_slot(small_profile(10), b.host.layout.steer(1));
  if (!b.bring_up(0, small)) return;
  b.push_good(0, small, simple_scene(31), "128 points before 1,024");

  // slot 1 can be committed once slot 0 has stopped being the armed one
  env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), 0) == PRS_SLOT_ACTIVE; }, 40000),
            "slot 0 ACTIVE once frame 0 started");
  b.host.place_steer(large);
  env.check(b.host.write_image(1, large.image) == 0, "slot 1 image written");
  b.host.commit(1, large.seal, true, 1);
  uint32_t status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed for frame 1 (" + hex(status) + ")");
  env.check(env.src.queue.size() > 1000, "slot 1 armed while frame 0 is still captured");
  b.push_good(1, large, simple_scene(32), "1,024 points right after 128");

  // slot 0 again for frame 2, armed while frame 1 is still captured
  env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), 0) == PRS_SLOT_IDLE; }, 400000),
            "slot 0 IDLE after its frame closed");
  b.host.commit(0, small.seal, true, 2);
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed for frame 2 (" + hex(status) + ")");
  env.check(env.src.queue.size() > 1000, "slot 0 armed while frame 1 is still captured");
  b.push_good(0, small, simple_scene(33), "128 points right after 1,024");
  b.wait_frames(1500000);
  b.check_src_ready("sizes");
  b.check_reg(PRS_FRAMES_DONE, 3, "FRAMES_DONE");
}

// one frame and then no input at all
void drain_case(Bench &b) {
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  b.push_good(0, setup, simple_scene(41), "single frame");
  const bool done = b.wait_frames(600000);
  b.env.run_core(500);
  b.env.check(done && b.env.src.queue.empty(), "frame record published with no input after the frame");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE");
  const uint32_t status = b.reg(PRS_STATUS);
  b.env.check((status & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0, "STATUS neither capture nor processing busy (" + hex(status) + ")");
}

// every range-Doppler sample and detection record as well
void pipeline_case(Bench &b) {
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  for (unsigned k = 0; k < 2; ++k) {
    Scene s = simple_scene(51 + k, 3);
    s.noise_rms = 30.0;
    b.push_good(0, setup, s, "whole pipeline");
  }
  b.wait_frames(600000);
}

// ecc reporting: a single-bit error injected into the ring record buffer is corrected, counted and
// logged, and the frame stays exact; a double-bit error is counted as uncorrectable, raises err_major
// and aborts its frame
void ecc_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_RAM_POST_BUF);
  Scene s = simple_scene(71, 3);
  s.noise_rms = 30.0;
  b.push_good(0, setup, s, "frame with a corrected error in the record buffer");
  b.wait_frames(600000);
  env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, "ECC_INJECT arm cleared once the write happened");
  b.check_reg(PRS_ECC_CORR_COUNT, 1, "ECC_CORR_COUNT after one single-bit injection");
  b.check_reg(PRS_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after one single-bit injection");
  const uint32_t last = b.reg(PRS_ECC_LAST);
  env.check((last & PRS_ECC_RAM_MASK) == PRS_RAM_POST_BUF && !(last & PRS_ECC_DOUBLE),
            "ECC_LAST names the record buffer, corrected (" + hex(last) + ")");
  env.check(!env.top->err_major, "no major error for a corrected bit");
}

void ecc_double_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_DOUBLE | PRS_RAM_POST_BUF);
  Scene t = simple_scene(72, 3);
  t.noise_rms = 30.0;
  // the specification aborts a frame whose data has an uncorrectable error
  FrameSamples frame = make_frame(setup.profile, t);
  push_frame(env.src, frame);
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_ECC_DATA,
                  "frame with an uncorrectable error in the record buffer");
  b.wait_frames(600000);
  b.check_reg(PRS_ECC_UNCORR_COUNT, 1, "ECC_UNCORR_COUNT after one double-bit injection");
  env.check((b.reg(PRS_ECC_LAST) & PRS_ECC_DOUBLE) != 0, "ECC_LAST marks the event uncorrectable");
  env.check(env.top->err_major, "err_major raised by the uncorrectable error");
}

// capture overrun: the memory takes no write for a while, the elastic buffer fills, the frame is
// aborted with CAPTURE_OVR and the next frame is exact
void overrun_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  FrameSamples first = make_frame(setup.profile, simple_scene(81));
  push_frame(env.src, first);
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_CAPTURE_OVR, "frame whose writes are held");
  b.push_good(0, setup, simple_scene(82), "frame after the overrun");
  env.axi.cfg.hold_from = env.core_cycle + 3000;
  env.axi.cfg.hold_until = env.core_cycle + 9000;
  b.wait_frames(1500000);
  const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
  env.check((last & PRS_ERR_REASON_MASK) == PRS_RSN_CAPTURE_OVR || b.reg(PRS_ERR_MINOR_COUNT) >= 1,
            "capture overrun logged as minor (" + hex(last) + ")");
  b.check_src_ready("overrun");
}

// full input rate with the reference memory while the previous frame is processed
void fullrate_case(Bench &b) {
  Env &env = b.env;
  // the requirements' profile is 8 transmitters and 32 loops; the default is cut to fit the run time
  const unsigned n_tx = case_option("n_tx", 1), loops = case_option("loops", 17);
  env.axi.cfg = MemConfig::reference_system();
  env.src.gap = 0.0;
  const SlotSetup setup = prepare_slot(base_profile(10, 0, n_tx, loops, 5), b.host.layout.steer(0));
  std::printf("  full-rate profile: 1,024 points, decimation 1, %u transmitters, %u loops, %u chirps per frame\n", n_tx,
              loops, setup.profile.Nc);
  if (!b.bring_up(0, setup)) return;
  uint64_t gaps = 0, last_accept = 0, accepted = 0;
  env.src.on_accept = [&](const Beat &) {
    if (accepted && env.ing_cycle != last_accept + 1) gaps++;
    last_accept = env.ing_cycle;
    accepted++;
  };
  const uint16_t first = b.push_good(0, setup, simple_scene(61, 2), "full rate, first frame");
  const uint16_t second = b.push_good(0, setup, simple_scene(62, 2), "full rate, second frame");
  const uint64_t start = env.core_cycle;
  const uint64_t limit = uint64_t(setup.profile.Nc) * 2048 * 4 * 2 + 200000;

  // each frame by its capture writes, the first while its processing overlaps the second's capture
  bool first_done = false, second_done = false;
  while (env.core_cycle - start < limit && !(first_done && second_done)) {
    env.run_core(4000);
    b.service();
    auto pending = [&](uint16_t frame) {
      for (const Expect &e : b.expected)
        if (e.frame == frame) return true;
      return false;
    };
    first_done |= !pending(first);
    second_done |= !pending(second);
    if (!first_done && b.capture_complete(first)) {
      env.run_core(3000);   // the exponent table follows the last tile
      b.check_capture_only(first);
      first_done = true;
      env.check(!env.src.queue.empty(), "first frame checked while the second is captured");
    }
    if (!second_done && b.capture_complete(second) && env.src.queue.empty()) {
      env.run_core(3000);
      b.check_capture_only(second);
      second_done = true;
    }
  }
  for (const Expect &e : b.expected) env.check(false, e.label + " not checked within the cycle limit");
  b.expected.clear();
  env.check(accepted == uint64_t(setup.profile.Nc) * 2048 * 2 && gaps == 0,
            "every beat accepted on consecutive ingress cycles (" + std::to_string(accepted) + " beats, " +
                std::to_string(gaps) + " gaps)");
  b.check_src_ready("full rate");
  std::printf("  max outstanding: %u writes, %u reads\n", env.axi.stats.max_writes_out, env.axi.stats.max_reads_out);
  env.src.on_accept = nullptr;

  // elastic buffer peak fill as the capture unit's checker prints it at the end
  const std::string text = env.finalize();
  std::smatch m;
  if (std::regex_search(text, m, std::regex("cube_wr elastic peak fill: ([0-9]+) beats"))) {
    std::printf("  elastic buffer peak fill: %s beats\n", m[1].str().c_str());
    env.check(std::stoul(m[1].str()) <= 128, "elastic buffer peak fill within 128 beats");
  } else {
    env.check(false, "elastic buffer peak fill reported by the capture checker");
  }
}

Layout large_layout() {
  Layout l;
  l.half_size = 0x04000000ull;   // 64 MB
  return l;
}

// --opt frames=N runs more frames back to back
CaseRegistration r128("capture_128", [](Bench &b) { capture_points(b, 7, case_option("frames", 2)); }, Layout(), 2000000);
CaseRegistration r512("capture_512", [](Bench &b) { capture_points(b, 9, case_option("frames", 1)); }, Layout(), 2000000);
CaseRegistration r1024("capture_1024", [](Bench &b) { capture_points(b, 10, case_option("frames", 1)); }, Layout(), 3000000);
CaseRegistration rdec2("capture_dec2", [](Bench &b) { capture_decimation(b, 1); }, Layout(), 2000000);
CaseRegistration rdec4("capture_dec4", [](Bench &b) { capture_decimation(b, 2); }, Layout(), 2000000);
CaseRegistration rblank("capture_blank", capture_blank, Layout(), 2000000);
CaseRegistration rsizes("sizes", sizes_case, Layout(), 5000000);
CaseRegistration rdrain("drain", drain_case, Layout(), 1500000);
CaseRegistration rpipe("pipeline", pipeline_case, Layout(), 2000000);
CaseRegistration recc("ecc", ecc_case, Layout(), 2000000);
CaseRegistration reccd("ecc_double", ecc_double_case, Layout(), 2000000);
CaseRegistration rovr("overrun", overrun_case, Layout(), 3000000);
CaseRegistration rfull("fullrate", fullrate_case, large_layout(), 12000000);

}  // namespace

}  // namespace prs_tb
