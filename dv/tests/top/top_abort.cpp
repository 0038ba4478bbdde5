#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

// memory reads of one frame tag, by region, as their addresses are accepted
struct ReadWatch {
  uint64_t base = 0, bytes = 0;
  uint16_t frame = 0;
  uint64_t bursts = 0;
  uint64_t first_cycle = 0, last_cycle = 0;
};

void watch_reads(Bench &b, std::vector<ReadWatch *> watches) {
  b.env.axi.on_read_addr = [&env = b.env, watches](uint64_t addr, unsigned, uint32_t user) {
    for (ReadWatch *w : watches) {
      if (addr < w->base || addr >= w->base + w->bytes || uint16_t(user & 0xFFFF) != w->frame) continue;
      if (!w->bursts) w->first_cycle = env.core_cycle;
      w->last_cycle = env.core_cycle;
      w->bursts++;
    }
  };
}

// a frame cut off by a chirp-start beat in the middle of chirp `chirp`, after `instants` sample instants of it
std::vector<Beat> cut_frame(const SlotSetup &setup, const Scene &scene, unsigned chirp, unsigned instants) {
  const FrameSamples frame = make_frame(setup.profile, scene);
  std::vector<Beat> beats = frame_beats(frame);
  const size_t per_chirp = size_t(frame.instants) * 2;
  beats.resize(chirp * per_chirp + 2 * instants + 1);
  beats.back().user |= TUSER_CHIRP_START;
  return beats;
}

bool frame_pending(Bench &b, uint16_t frame) {
  for (const Expect &e : b.expected)
    if (e.frame == frame) return true;
  return false;
}

// a chirp that stops half way; the timeout aborts the frame, and the next frame is exact
void chirp_timeout_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  p.chirp_timeout = 4000;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  b.push_good(0, setup, simple_scene(301, 3), "frame before the stalled chirp");
  FrameSamples cut = make_frame(setup.profile, simple_scene(302, 3));
  std::vector<Beat> beats = frame_beats(cut);
  beats.resize(size_t(cut.instants) * 2 * 6 + cut.instants);
  push_beats(env.src, beats);
  const uint16_t stalled = b.next_frame++;
  b.expect_closed(stalled, 0, prs::kAborted, PRS_RSN_CHIRP_TIMEOUT, "frame whose chirp 6 stops half way");
  env.run_until([&] { return env.src.queue.empty(); }, 200000);
  env.run_core(2 * p.chirp_timeout);
  b.push_good(0, setup, simple_scene(303, 3), "frame after the chirp timeout");
  b.wait_frames(600000);

  const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
  env.check((last & PRS_ERR_REASON_MASK) == PRS_RSN_CHIRP_TIMEOUT && (last >> PRS_ERR_FRAME_SHIFT) == stalled,
            "ERR_LAST_MINOR CHIRP_TIMEOUT of frame " + std::to_string(stalled) + " (" + hex(last) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
  b.check_src_ready("chirp timeout");
}

// writes held after a frame's capture, longer than its watchdog; the frame is aborted and the next is exact
void watchdog_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  p.frame_watchdog = 40000;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  b.push_good(0, setup, simple_scene(311, 3), "frame within its watchdog");
  b.wait_frames(600000);
  FrameSamples late = make_frame(setup.profile, simple_scene(312, 3));
  push_frame(env.src, late);
  const uint16_t slow = b.next_frame++;
  b.expect_closed(slow, 0, prs::kAborted, PRS_RSN_WATCHDOG, "frame whose Doppler writes are held past the watchdog");

  // Hold the writes from the end of capture, which the last tile and the exponent table mark, until 6,000
  // cycles after the watchdog limit. The watchdog counts from the end of capture, which comes before the hold.
  uint64_t tiles = 0;
  const uint64_t need = uint64_t(setup.profile.R / 4) * setup.profile.Nc;
  auto saved = env.axi.on_write;
  env.axi.on_write = [&](uint64_t addr, unsigned beats, uint32_t user) {
    if (beats == 8 && uint16_t(user) == slow) tiles++;
    saved(addr, beats, user);
  };
  env.check(env.run_until([&] { return tiles >= need; }, 400000), "capture of the slow frame written");
  env.run_core(3000);
  env.axi.cfg.hold_from = env.core_cycle;
  env.axi.cfg.hold_until = env.core_cycle + p.frame_watchdog + 6000;
  env.run_until([&] { return env.core_cycle > env.axi.cfg.hold_until; }, p.frame_watchdog + 30000);
  env.axi.on_write = saved;
  b.push_good(0, setup, simple_scene(313, 3), "frame after the watchdog abort");
  b.wait_frames(800000);

  const uint32_t last = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((last & PRS_ERR_REASON_MASK) == PRS_RSN_WATCHDOG && (last >> PRS_ERR_FRAME_SHIFT) == slow,
            "ERR_LAST_MAJOR WATCHDOG of frame " + std::to_string(slow) + " (" + hex(last) + ")");
  env.check(env.top->err_major, "err_major raised by the watchdog");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
  b.check_src_ready("watchdog");
}

// frame 1 is cut mid-chirp while frame 0 (256 bins) is in its Doppler FFTs; 128-bin frames follow
// in the half that frame 1 gives back
void abort_doppler_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile large = base_profile(8, 0, 1, 17, 5);
  large.alpha = 6 * 256;
  prs::Profile small = small_profile(7);
  small.alpha = 6 * 256;
  const SlotSetup setup_large = prepare_slot(large, b.host.layout.steer(0));
  const SlotSetup setup_small = prepare_slot(small, b.host.layout.steer(1));
  if (!b.bring_up(0, setup_large)) return;
  ReadWatch doppler;
  doppler.frame = 0;
  doppler.base = b.host.layout.half[0];
  doppler.bytes = b.host.layout.half_size;
  watch_reads(b, {&doppler});
  b.push_good(0, setup_large, simple_scene(321, 3), "256-bin frame in Doppler during the abort");

  // slot 1 for frame 2, committed once slot 0 runs and while frame 0 is still captured
  env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), 0) == PRS_SLOT_ACTIVE; }, 40000),
            "slot 0 ACTIVE once frame 0 started");
  b.host.place_steer(setup_small);
  env.check(b.host.write_image(1, setup_small.image) == 0, "slot 1 image written");
  b.host.commit(1, setup_small.seal, true, 2);
  const uint32_t status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed for frame 2 (" + hex(status) + ")");
  env.check(!env.src.queue.empty(), "frame 0 still captured when slot 1 is armed");
  push_beats(env.src, cut_frame(setup_large, simple_scene(322, 3), 3, 200));
  const uint16_t cut = b.next_frame++;
  b.expect_closed(cut, 0, prs::kAborted, PRS_RSN_CHIRP_START, "frame cut mid-chirp by a chirp-start beat");
  env.run_until([&] { return env.src.queue.empty(); }, 600000);
  const uint64_t abort_cycle = env.core_cycle;
  const uint64_t reads_before = doppler.bursts;
  b.push_good(1, setup_small, simple_scene(323, 3), "128-bin frame right after the abort");
  b.wait_frames(1500000);
  env.check(reads_before > 0 && doppler.last_cycle > abort_cycle,
            "frame 0 was reading its range cube before and after the abort (" + std::to_string(reads_before) +
                " bursts before, last at cycle " + std::to_string(doppler.last_cycle) + ", abort at " +
                std::to_string(abort_cycle) + ")");
  b.push_good(1, setup_small, simple_scene(324, 3), "second 128-bin frame");
  b.wait_frames(600000);
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 3, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  b.check_src_ready("abort during Doppler");
  env.axi.on_read_addr = nullptr;
}

// frame 1 pauses between chirps until frame 0 streams its steering matrix through the beamformer, and is then
// aborted by a beat that lacks its chirp start
void abort_beam_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 3 * 256;
  p.max_dets = 96;
  p.n_az = 16;
  p.n_el = 16;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  ReadWatch steer;
  steer.frame = 0;
  steer.base = setup.profile.steer_base;
  steer.bytes = uint64_t(setup.steer.size()) * 4;
  watch_reads(b, {&steer});
  Scene busy = simple_scene(331, 4);
  busy.noise_rms = 30.0;
  b.push_good(0, setup, busy, "frame in beamforming during the abort");

  const FrameSamples next = make_frame(setup.profile, simple_scene(332, 3));
  std::vector<Beat> beats = frame_beats(next);
  const size_t stop = 3 * size_t(next.instants) * 2;
  push_beats(env.src, std::vector<Beat>(beats.begin(), beats.begin() + stop));
  const uint16_t cut = b.next_frame++;
  b.expect_closed(cut, 0, prs::kAborted, PRS_RSN_CHIRP_START, "frame aborted at chirp 3 during beamforming");
  env.check(env.run_until([&] { return steer.bursts > 0; }, 800000), "frame 0 reached its beamforming");
  Beat error = beats[stop];
  error.user &= uint8_t(~TUSER_CHIRP_START);
  env.src.queue.push_back(error);
  env.run_until([&] { return env.src.queue.empty(); }, 1000);
  const uint64_t abort_cycle = env.core_cycle;
  const uint64_t reads_before = steer.bursts;
  b.push_good(0, setup, simple_scene(333, 3), "frame after the abort");
  b.wait_frames(1200000);
  env.check(steer.last_cycle > abort_cycle, "frame 0 still streamed its matrix after the abort (" +
                                                std::to_string(reads_before) + " bursts before, last at cycle " +
                                                std::to_string(steer.last_cycle) + ", abort at " + std::to_string(abort_cycle) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
  b.check_src_ready("abort during beamforming");
  env.axi.on_read_addr = nullptr;
}

// frame 1 pauses in the middle of a chirp; frame 0 must still leave the capture path and be processed
void gap_midchirp_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  b.push_good(0, setup, simple_scene(361, 3), "frame followed by a pause mid-chirp");
  const uint16_t first = b.next_frame - 1;
  auto paused = std::make_shared<FrameSamples>(make_frame(setup.profile, simple_scene(362, 3)));
  std::vector<Beat> beats = frame_beats(*paused);
  const size_t stop = 2 * size_t(paused->instants) * 2 + 60;
  push_beats(env.src, std::vector<Beat>(beats.begin(), beats.begin() + stop));
  env.run_until([&] { return env.src.queue.empty(); }, 200000);
  const uint64_t bound = 4 * setup.profile.R + 6200 + 200000;
  const uint64_t start = env.core_cycle;
  env.run_until([&] {
    if ((env.core_cycle & 1023) == 0) b.service();
    return !frame_pending(b, first);
  }, bound);
  env.check(!frame_pending(b, first), "frame " + std::to_string(first) + " recorded while frame " + std::to_string(first + 1) +
                                          " pauses in chirp 2 (waited " + std::to_string(env.core_cycle - start) + " cycles)");

  // the rest of the paused frame, which must come out exact
  Expect e;
  e.frame = b.next_frame++;
  e.slot = 0;
  e.setup = &setup;
  e.samples = paused;
  e.label = "frame that paused mid-chirp";
  b.expected.push_back(e);
  push_beats(env.src, std::vector<Beat>(beats.begin() + stop, beats.end()));
  b.wait_frames(600000);
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
}

// a double-bit error written into one data RAM during a frame: exactly that frame is aborted, the next is exact
void ecc_ram_case(Bench &b, unsigned ram, const char *name) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  // the rFFT delay lines are written on idle cycles too, so the capture RAMs are armed in the middle of the frame
  const bool capture_ram = ram == PRS_RAM_RFFT_DLY || ram == PRS_RAM_CUBE_BUF;
  const uint32_t inject = PRS_ECC_ARM | PRS_ECC_DOUBLE | ram | (case_option("instance", 0) << 16);
  if (!capture_ram) env.apb.write(PRS_ECC_INJECT, inject);
  Scene second = simple_scene(342, 3);
  second.noise_rms = 30.0;
  FrameSamples hit = make_frame(setup.profile, second);
  push_frame(env.src, hit);
  if (capture_ram) {
    env.run_until([&] { return env.src.queue.size() < size_t(hit.chirps) * hit.instants; }, 200000);
    env.apb.write(PRS_ECC_INJECT, inject);
  }
  const uint16_t frame = b.next_frame++;
  b.expect_closed(frame, 0, prs::kAborted, PRS_RSN_ECC_DATA, std::string("frame with a double-bit error in the ") + name);
  Scene third = simple_scene(343, 3);
  third.noise_rms = 30.0;
  b.push_good(0, setup, third, std::string("frame after the error in the ") + name);
  b.wait_frames(1000000);

  env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, "ECC_INJECT arm cleared by the write");
  b.check_reg(PRS_ECC_UNCORR_COUNT, 1, "ECC_UNCORR_COUNT");
  const uint32_t last = b.reg(PRS_ECC_LAST);
  env.check((last & PRS_ECC_RAM_MASK) == ram && (last & PRS_ECC_DOUBLE),
            std::string("ECC_LAST names the ") + name + ", uncorrectable (" + hex(last) + ")");
  const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((major & PRS_ERR_REASON_MASK) == PRS_RSN_ECC_DATA && (major >> PRS_ERR_FRAME_SHIFT) == frame,
            "ERR_LAST_MAJOR ECC_DATA of frame " + std::to_string(frame) + " (" + hex(major) + ")");
  env.check(env.top->err_major, "err_major raised");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE");
}

// two aborted frames back to back, with a frame in processing before them and an exact one after
void abort_pair_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;

  b.push_good(0, setup, simple_scene(351, 3), "frame before two aborts");
  push_beats(env.src, cut_frame(setup, simple_scene(352, 3), 4, 30));
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_CHIRP_START, "first aborted frame, cut in chirp 4");
  FrameSamples second = make_frame(setup.profile, simple_scene(353, 3));
  std::vector<Beat> beats = frame_beats(second);
  beats[size_t(second.instants) * 2 * 2 + 11].user ^= TUSER_GROUP;
  push_beats(env.src, beats);
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_GROUP_ORDER, "second aborted frame, group order in chirp 2");
  b.push_good(0, setup, simple_scene(354, 3), "frame after two aborts");
  b.push_good(0, setup, simple_scene(355, 3), "second frame after two aborts");
  b.wait_frames(1200000);
  b.check_reg(PRS_FRAMES_ABORTED, 2, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 3, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  b.check_src_ready("two aborts");
}

CaseRegistration timeout_registration("chirp_timeout", chirp_timeout_case, Layout(), 3000000);
CaseRegistration watchdog_registration("watchdog", watchdog_case, Layout(), 3000000);
CaseRegistration doppler_registration("abort_doppler", abort_doppler_case, Layout(), 5000000);
CaseRegistration beam_registration("abort_beam", abort_beam_case, Layout(), 5000000);
CaseRegistration gap_registration("gap_midchirp", gap_midchirp_case, Layout(), 3000000);
CaseRegistration pair_registration("abort_pair", abort_pair_case, Layout(), 4000000);
CaseRegistration ecc_rfft("ecc_data_rfft", [](Bench &b) { ecc_ram_case(b, PRS_RAM_RFFT_DLY, "rFFT delay lines"); }, Layout(), 4000000);
CaseRegistration ecc_cube("ecc_data_cube", [](Bench &b) { ecc_ram_case(b, PRS_RAM_CUBE_BUF, "cube writer buffer"); }, Layout(), 4000000);
CaseRegistration ecc_dfft("ecc_data_dfft", [](Bench &b) { ecc_ram_case(b, PRS_RAM_DFFT_CT, "Doppler corner turn"); }, Layout(), 4000000);
CaseRegistration ecc_cfar("ecc_data_cfar", [](Bench &b) { ecc_ram_case(b, PRS_RAM_CFAR_LINE, "CFAR line store"); }, Layout(), 4000000);
CaseRegistration ecc_angle("ecc_data_angle", [](Bench &b) { ecc_ram_case(b, PRS_RAM_ANGLE_VEC, "angle lane RAMs"); }, Layout(), 4000000);
CaseRegistration ecc_post("ecc_data_post", [](Bench &b) { ecc_ram_case(b, PRS_RAM_POST_BUF, "ring record buffer"); }, Layout(), 4000000);

}  // namespace

}  // namespace prs_tb
