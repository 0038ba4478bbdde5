#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>

#include "top_safety_inject.h"

namespace prs_tb {

namespace {

// rectangular windows and the narrowest CFAR window, so that targets on exact bins three cells apart are
// each detected once
prs::Profile queue_profile() {
  prs::Profile p = base_profile(7, 0, 1, 32, 5);
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  p.rg_guard = 0;
  p.rg_train_log2 = 1;
  p.dp_guard = 0;
  p.dp_train_log2 = 1;
  p.alpha = 8 * 256;
  return p;
}

// 40 targets in the first range bins, more than one batch, and four far out
Scene held_scene(uint64_t seed) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned k = 0; k < 44; ++k) {
    Target t;
    t.range_bin = k < 40 ? 8.0 + 3.0 * (k / 10) : 100.0 + 3.0 * ((k - 40) / 3);
    t.doppler_bin = k < 40 ? -15.0 + 3.0 * (k % 10) : -12.0 + 9.0 * ((k - 40) % 3);
    t.sine_angle = -0.5 + 0.02 * k;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

Scene pair_scene(uint64_t seed) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  const unsigned bins[2] = {20, 26};
  for (unsigned k = 0; k < 2; ++k) {
    Target t;
    t.range_bin = bins[k] + 3.0 * (seed % 5);
    t.doppler_bin = k ? 6.0 : -6.0;
    t.sine_angle = k ? 0.2 : -0.3;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

struct QueueTrack {
  uint64_t writeback_answered = 0;
  uint64_t writeback_done = 0;
  unsigned gathers = 0;
};

// Gathers of the held frame are answered hold_step cycles late, one at a time, so that prs_angle keeps its
// first batch and the frame's end marker cannot be taken. Its cube half and that of the next frame stay
// owned, every further frame start is dropped with NO_HALF, and the start and end markers of those frames
// queue behind the next frame's entries in the detection FIFO. With hit set, the next frame's start marker
// takes a double-bit injection, and its read falls behind the held frame's entries.
void fifo_queue_run(Bench &b, bool hit) {
  b.full = true;
  const bool all = case_option("all", 0) != 0;
  // Frames dropped while the held frame keeps its end marker in the FIFO. The sixth is the eighth frame
  // with entries, so fifo_queue in CI stops there, and the seventh queues behind it otherwise.
  const unsigned dropped_frames = hit || all ? 7 : 6;
  Env &env = b.env;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(queue_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);

  // port view
  const uint64_t cube_beats = uint64_t(p.R) * p.N_d * p.C * 4 / 32;
  auto in_rd_cube = [&](uint64_t addr) {
    const Layout &l = b.host.layout;
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] + p.rd_base && addr < l.half[h] + p.footprint) return true;
    return false;
  };
  std::map<uint16_t, QueueTrack> frames;
  uint64_t frame_starts = 0, last_beat = 0;
  bool holding = false;
  uint16_t held = 0;
  const uint64_t hold_step = 20000;
  env.src.on_accept = [&](const Beat &beat) {
    last_beat = env.core_cycle;
    if (beat.user & TUSER_FRAME_START) frame_starts++;
  };
  env.axi.on_write_resp = [&](uint64_t addr, unsigned beats, uint32_t user, uint8_t) {
    if (!in_rd_cube(addr)) return;
    QueueTrack &f = frames[uint16_t(user)];
    f.writeback_answered += beats;
    if (f.writeback_answered >= cube_beats && !f.writeback_done) f.writeback_done = env.core_cycle;
  };
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (in_rd_cube(addr)) frames[uint16_t(user)].gathers++;
  };
  env.axi.read_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t due) -> uint64_t {
    if (holding && uint16_t(user) == held && in_rd_cube(addr)) return std::max(due, env.core_cycle + hold_step);
    return 0;
  };

  // a leading frame with --opt all=1 only, then the held frame, the next one and the dropped ones back to back.
  // The hit run takes its slots from the held frame's marked start marker, so neither run needs it in CI.
  if (all) {
    b.push_good(0, setup, pair_scene(801), "leading frame");
    env.check(b.wait_frames(400000), "leading frame recorded");
  }
  const uint32_t dropped_before = b.reg(PRS_FRAMES_DROPPED);
  const uint32_t head_before = b.reg(PRS_RING_HEAD);

  const Scene scene = held_scene(802);
  const FrameSamples held_samples = make_frame(p, scene);
  const prs::FrameOutput held_out = prs::run_frame(p, setup.steer, frame_chirps(held_samples), 0, 0);
  const unsigned held_detections = held_out.cfar.detections.size();
  env.check(held_detections > 32 && held_out.cfar.over_max == 0,
            "held frame: model gives " + std::to_string(held_detections) + " detections, more than one batch, none over max_dets");
  held = b.next_frame;
  holding = true;
  size_t hook = 0;
  const uint64_t cfar_term = uint64_t(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4u, p.C / 4);
  uint16_t next = 0;
  unsigned hit_slot = 0;
  uint64_t hit_armed = 0, hit_rise = 0;
  if (hit) {
    // the held frame's start marker marks the slots, and every entry of it is written before the arm
    clear_errors(b);
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_DET, 0, false));
    b.push_good(0, setup, scene, "held frame");
    env.check(wait_taken(b, 200000), "held frame: single-bit injection stored");
    env.check(env.run_until([&] { return b.reg(PRS_ECC_CORR_COUNT) != 0; }, 100000), "held frame: corrected read");
    uint32_t last = 0;
    env.check(ecc_last_is(b, PRS_RAM_CFAR_DET, 0, false, last), "held frame: ECC_LAST names CFAR_DET, corrected (" + hex(last) + ")");
    hit_slot = (last >> PRS_ECC_ADDR_SHIFT) + held_detections + 2;
    env.check(env.run_until([&] {
      return frames[held].writeback_done && env.core_cycle >= frames[held].writeback_done + 3 * cfar_term;
    }, 400000), "held frame: cube answered and three CFAR terms passed");
    clear_errors(b);
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_DET, 0, true));
    hit_armed = env.core_cycle;
    hook = env.core_hooks.size();
    env.core_hooks.push_back([&] {
      if (env.top->err_major && !hit_rise) hit_rise = env.core_cycle;
    });
    next = b.next_frame++;
    push_frame(env.src, make_frame(p, pair_scene(803)));
    b.expect_closed(next, 0, prs::kAborted, PRS_RSN_ECC_DATA, "frame behind the held one, start marker hit");
  } else {
    b.push_good(0, setup, scene, "held frame");
    next = b.push_good(0, setup, pair_scene(803), "frame behind the held one");
  }
  const uint64_t starts_before = frame_starts;
  std::vector<uint16_t> dropped;
  for (unsigned k = 0; k < dropped_frames; ++k) {
    push_frame(env.src, make_frame(p, pair_scene(810 + k)));
    dropped.push_back(b.next_frame);
    b.expect_closed(b.next_frame++, 0, prs::kDropped, PRS_RSN_NO_HALF, "queued frame " + std::to_string(k));
  }

  // Hold until every frame has entered and the markers have had time to reach the FIFO: the next frame's
  // cube answered, then three CFAR terms, and 20,000 cycles after the last beat.
  const uint64_t all_starts = starts_before + (hit ? 1 : 2) + dropped_frames;
  const bool queued = env.run_until([&] {
    return frame_starts >= all_starts && env.src.queue.empty() && frames[next].writeback_done &&
           env.core_cycle >= frames[next].writeback_done + 3 * cfar_term && env.core_cycle >= last_beat + 20000;
  }, 1200000);
  env.check(queued, "every frame start taken and the next frame's cube answered while the gathers are held (" +
                        std::to_string(frame_starts - starts_before) + " starts)");
  const uint32_t status = b.reg(PRS_STATUS);
  const unsigned next_number = status >> PRS_STATUS_NEXT_FRAME_SHIFT;
  env.check(next_number == b.next_frame, "STATUS names frame " + std::to_string(b.next_frame) + " next (seen " +
                                             std::to_string(next_number) + ")");
  env.check(frames[held].gathers < held_detections,
            "held frame: " + std::to_string(frames[held].gathers) + " gathers issued of " + std::to_string(held_detections));
  env.check(b.reg(PRS_RING_HEAD) == head_before, "no frame record published while the held frame waits");
  env.check(b.reg(PRS_FRAMES_DROPPED) == dropped_before, "no queued frame closed while the held frame waits");
  const uint64_t lifted = env.core_cycle;
  std::printf("  hold lifted at %llu: %u gathers of the held frame, next frame's cube answered at %llu, last beat %llu\n",
              (unsigned long long)env.core_cycle, frames[held].gathers, (unsigned long long)frames[next].writeback_done,
              (unsigned long long)last_beat);
  holding = false;

  // every frame in order, then one more on a free half, or two with hit or --opt all=1
  env.check(b.wait_frames(1200000), "held, next and queued frames recorded");
  b.check_reg(PRS_FRAMES_DROPPED, dropped_before + dropped_frames, "FRAMES_DROPPED");
  if (hit) {
    env.core_hooks[hook] = [] {};
    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr == 1 && major == 1, "start marker hit: ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                             " and ERR_MAJOR_COUNT " + std::to_string(major) + ", 1 each");
    uint32_t last = 0;
    env.check(ecc_last_is(b, PRS_RAM_CFAR_DET, 0, true, last), "start marker hit: ECC_LAST names CFAR_DET, uncorrectable (" +
                                                                   hex(last) + ")");
    env.check((last >> PRS_ECC_ADDR_SHIFT) == hit_slot % 64, "start marker hit: ECC_LAST slot " + std::to_string(hit_slot % 64) +
                                                                 " (seen " + std::to_string(last >> PRS_ECC_ADDR_SHIFT) + ")");
    const uint32_t first_major = b.reg(PRS_ERR_FIRST_MAJOR), last_major = b.reg(PRS_ERR_LAST_MAJOR);
    env.check(first_major == log_word(PRS_RSN_ECC_DATA, next) && last_major == first_major,
              "start marker hit: ERR_FIRST_MAJOR and ERR_LAST_MAJOR " + error_word(PRS_RSN_ECC_DATA, next) + " (" +
                  hex(first_major) + ", " + hex(last_major) + ")");
    std::printf("  start marker of frame %u hit in slot %u: armed %llu, err_major %llu, hold lifted %llu\n", next, hit_slot % 64,
                (unsigned long long)hit_armed, (unsigned long long)hit_rise, (unsigned long long)lifted);
  }
  b.push_good(0, setup, pair_scene(830), "frame after the queue");
  if (hit || all) b.push_good(0, setup, held_scene(831), "second frame after the queue");
  env.check(b.wait_frames(600000), "frames after the queue recorded");
  b.check_reg(PRS_FRAMES_ABORTED, hit ? 1 : 0, "FRAMES_ABORTED");
  if (!hit) env.check(!env.top->err_major, "err_major low");
  b.check_src_ready("detection FIFO frame queue");
  std::printf("  %u frame records checked, %llu core cycles\n", b.frames_checked, (unsigned long long)env.core_cycle);

  env.src.on_accept = nullptr;
  env.axi.on_write_resp = nullptr;
  env.axi.on_read_addr = nullptr;
  env.axi.read_due = nullptr;
}

CaseRegistration queue_registration("fifo_queue", named_case("fifo_queue", [](Bench &b) { fifo_queue_run(b, false); }),
                                    Layout(), 4000000);
CaseRegistration hit_registration("ecc_fifo_queue", named_case("ecc_fifo_queue", [](Bench &b) { fifo_queue_run(b, true); }),
                                  Layout(), 4000000);

}  // namespace

}  // namespace prs_tb
