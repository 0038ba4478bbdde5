#include <algorithm>
#include <cstdio>
#include <deque>

#include "top_safety_inject.h"

namespace prs_tb {

namespace {

// Doppler write-back and gathers of one frame tag as the port shows them
struct FrameTrack {
  uint64_t writeback_issued = 0;     // beats of the range-Doppler cube with their address taken
  uint64_t writeback_answered = 0;   // beats whose BRESP was taken
  uint64_t writeback_done = 0;       // cycle in which the last beat of the cube was answered
  uint64_t writeback_half = 0;       // cycle in which half of the cube had its address taken
  uint64_t first_gather = 0;
  unsigned gathers = 0;
};

// what the harness knows at the first rise of err_major
struct ErrorSnapshot {
  uint64_t cycle = 0;
  uint64_t next_half = 0;
  uint64_t next_done = 0;
  uint64_t victim_done = 0;
  uint64_t frame_starts = 0;
};

class FifoWatch {
 public:
  FifoWatch(Bench &bench, const prs::Profile &profile) : bench_(bench), profile_(profile) {
    Env &env = bench.env;
    cube_beats = uint64_t(profile.R) * profile.N_d * profile.C * 4 / 32;
    env.src.on_accept = [this](const Beat &beat) {
      if (beat.user & TUSER_FRAME_START) frame_starts++;
    };
    env.axi.on_write_addr = [this](uint64_t addr, unsigned beats, uint32_t user) {
      if (!in_rd_cube(addr)) return;
      FrameTrack &f = frames[uint16_t(user)];
      f.writeback_issued += beats;
      if (f.writeback_issued >= cube_beats / 2 && !f.writeback_half) f.writeback_half = bench_.env.core_cycle;
    };
    env.axi.on_write_resp = [this](uint64_t addr, unsigned beats, uint32_t user, uint8_t) {
      if (!in_rd_cube(addr)) return;
      FrameTrack &f = frames[uint16_t(user)];
      f.writeback_answered += beats;
      if (f.writeback_answered >= cube_beats && !f.writeback_done) f.writeback_done = bench_.env.core_cycle;
    };
    env.axi.on_read_addr = [this](uint64_t addr, unsigned, uint32_t user) {
      if (!in_rd_cube(addr)) return;
      FrameTrack &f = frames[uint16_t(user)];
      if (!f.first_gather) f.first_gather = bench_.env.core_cycle;
      f.gathers++;
    };
    // A gather of the held frame is answered hold_step cycles late while the hold lasts, so that prs_angle keeps
    // its batch and the frame's later detections wait in the detection FIFO. With one gather in flight the hold
    // ends at most hold_step cycles after it is lifted.
    env.axi.read_due = [this](uint64_t addr, unsigned, uint32_t user, uint64_t due) -> uint64_t {
      if (holding && uint16_t(user) == held_frame && in_rd_cube(addr))
        return std::max(due, bench_.env.core_cycle + hold_step);
      return 0;
    };
    hook_ = env.core_hooks.size();
    env.core_hooks.push_back([this] {
      if (!bench_.env.top->err_major || error.cycle) return;
      error.cycle = bench_.env.core_cycle;
      error.next_half = frames[next_frame].writeback_half;
      error.next_done = frames[next_frame].writeback_done;
      error.victim_done = frames[held_frame].writeback_done;
      error.frame_starts = frame_starts;
    });
  }

  ~FifoWatch() {
    Env &env = bench_.env;
    env.src.on_accept = nullptr;
    env.axi.on_write_addr = nullptr;
    env.axi.on_write_resp = nullptr;
    env.axi.on_read_addr = nullptr;
    env.axi.read_due = nullptr;
    env.core_hooks[hook_] = [] {};
  }

  bool in_rd_cube(uint64_t addr) const {
    const Layout &l = bench_.host.layout;
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] + profile_.rd_base && addr < l.half[h] + profile_.footprint) return true;
    return false;
  }

  uint64_t cube_beats = 0;
  uint64_t frame_starts = 0;
  std::map<uint16_t, FrameTrack> frames;
  bool holding = false;
  uint16_t held_frame = 0;
  uint16_t next_frame = 0;
  uint64_t hold_step = 2000;
  ErrorSnapshot error;

 private:
  Bench &bench_;
  const prs::Profile &profile_;
  size_t hook_ = 0;
};

// rectangular windows and the narrowest CFAR window, so that targets on exact bins three cells apart are
// each detected
prs::Profile fifo_profile() {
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

// err_major rises some cycles after the failing read, so the read is placed this far before the rise
constexpr uint64_t kReportMargin = 64;

constexpr unsigned kEarlyLast = 30;    // early group in range bins 8 to 17
constexpr unsigned kLateFirst = 90;    // late group in bins 100 and 103

// 40 targets in the first range bins, more than one batch, and four far out
Scene victim_scene(uint64_t seed) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned k = 0; k < 40; ++k) {
    Target t;
    t.range_bin = 8.0 + 3.0 * (k / 10);
    t.doppler_bin = -15.0 + 3.0 * (k % 10);
    t.sine_angle = -0.5 + 0.02 * k;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  for (unsigned k = 0; k < 4; ++k) {
    Target t;
    t.range_bin = 100.0 + 3.0 * (k / 3);
    t.doppler_bin = -12.0 + 9.0 * (k % 3);
    t.sine_angle = 0.3 - 0.1 * k;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

// The model's detections of the victim must fall into the two groups, with more early ones than one batch
// holds, or the FIFO would not keep a late entry behind the held batch.
void check_victim_scene(Bench &b, const SlotSetup &setup, const FrameSamples &samples, const std::string &who) {
  const prs::FrameOutput out = prs::run_frame(setup.profile, setup.steer, frame_chirps(samples), 0, 0);
  unsigned early = 0, late = 0, between = 0;
  for (const prs::Detection &d : out.cfar.detections) {
    if (d.r <= kEarlyLast)
      early++;
    else if (d.r >= kLateFirst)
      late++;
    else
      between++;
  }
  b.env.check(early >= 36 && late >= 1 && between == 0 && out.cfar.over_max == 0,
              who + ": model detections " + std::to_string(early) + " early, " + std::to_string(late) + " late, " +
                  std::to_string(between) + " between, none over max_dets");
}

bool advance_until(Bench &b, const std::function<bool()> &done, uint64_t limit) {
  const uint64_t start = b.env.core_cycle;
  while (!done()) {
    if (b.env.core_cycle - start > limit) return false;
    b.env.run_core(64);
  }
  return true;
}

// One victim frame whose late detections wait in the detection FIFO while its gathers are held. With a next
// frame, the hold lasts until half of that frame's range-Doppler cube has been written back, so prs_cfar works
// on it when the failing entry is read; without one, until the victim's cube has been answered and prs_cfar
// has had three times its CFAR term to drain.
void run_victim(Bench &b, FifoWatch &watch, const SlotSetup &setup, bool with_next, uint64_t seed) {
  Env &env = b.env;
  const prs::Profile &p = setup.profile;
  const std::string variant = with_next ? "next frame in CFAR" : "CFAR idle";
  const uint64_t cfar_term = uint64_t(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4u, p.C / 4);
  const uint64_t drain = 3 * cfar_term;

  // The first victim is sent straight behind the leading frame, whose record is written long before the arm.
  if (!with_next) b.wait_frames(600000);
  clear_errors(b);
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
  const uint32_t done_before = b.reg(PRS_FRAMES_DONE) + uint32_t(b.expected.size());
  env.check(!env.top->err_major, variant + ": err_major low before the victim");

  FrameSamples samples = make_frame(p, victim_scene(seed));
  const uint16_t victim = b.next_frame++;
  const std::string who = variant + ", victim frame " + std::to_string(victim);
  check_victim_scene(b, setup, samples, who);
  const uint64_t starts_before = watch.frame_starts;
  push_frame(env.src, samples);
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who);
  watch.held_frame = victim;
  watch.next_frame = uint16_t(victim + 1);
  watch.error = ErrorSnapshot();
  watch.holding = true;
  uint16_t next = 0;
  if (with_next) next = b.push_good(0, setup, simple_scene(seed + 1, 2), variant + ", next frame");

  // arm once the victim's first batch is gathering and its early detections are queued
  FrameTrack &held = watch.frames[victim];
  const bool gathering = advance_until(b, [&] {
    return held.first_gather && held.writeback_issued >= watch.cube_beats * 6 / 10;
  }, 400000);
  env.check(gathering, who + ": first gather seen and 60 % of the cube written back (" +
                           std::to_string(held.writeback_issued) + " of " + std::to_string(watch.cube_beats) + " beats)");
  env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_DET, 0, true));
  const uint64_t armed = env.core_cycle;
  uint64_t taken = 0;
  while (!taken && env.core_cycle - armed < 200000)
    if (!(b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM)) taken = env.core_cycle;
  env.check(taken != 0, who + ": injection taken by a FIFO write");
  if (!taken) env.apb.write(PRS_ECC_INJECT, 0);

  // The end marker leaves prs_dfft only after every write-back of the frame is answered, so a FIFO write
  // before that answer holds a detection of the victim. The start marker went ahead of the first gather.
  const bool victim_entry = taken && (!held.writeback_done || held.writeback_done > taken);
  env.check(victim_entry, who + ": injection stored before the victim's last write-back answer (taken at " +
                              std::to_string(taken) + ", answered at " + std::to_string(held.writeback_done) + ")");

  // lift the hold
  bool reached;
  if (with_next) {
    FrameTrack &later = watch.frames[next];
    reached = advance_until(b, [&] { return later.writeback_issued >= watch.cube_beats / 2; }, 600000);
  } else {
    reached = advance_until(b, [&] { return held.writeback_done && env.core_cycle >= held.writeback_done + drain; },
                            600000);
  }
  env.check(reached, who + ": hold lifted at the planned point");
  watch.holding = false;
  const uint64_t lifted = env.core_cycle;
  b.wait_frames(1000000);

  // the read that failed, as seen through err_major
  const ErrorSnapshot &e = watch.error;
  env.check(e.cycle != 0, who + ": err_major rose");
  std::printf("  %s: armed %llu, taken %llu, hold lifted %llu, err_major %llu, victim cube answered %llu\n",
              who.c_str(), (unsigned long long)armed, (unsigned long long)taken, (unsigned long long)lifted,
              (unsigned long long)e.cycle, (unsigned long long)held.writeback_done);
  if (with_next) {
    env.check(e.cycle && e.next_half && e.cycle >= e.next_half + kReportMargin && !e.next_done,
              who + ": failing read after half of frame " + std::to_string(next) +
                  "'s cube was written back and before its last answer (half at " + std::to_string(e.next_half) + ")");
  } else {
    env.check(e.cycle && e.victim_done && e.cycle >= e.victim_done + drain + kReportMargin && e.frame_starts == starts_before + 1,
              who + ": failing read " + std::to_string(e.cycle - e.victim_done) + " cycles after the victim's cube was " +
                  "answered, with no later frame start");
  }

  // log and counts
  uint32_t uncorr = 0, major = 0;
  read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
  env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
  uint32_t last = 0;
  const bool named = ecc_last_is(b, PRS_RAM_CFAR_DET, 0, true, last);
  env.check(named, who + ": ECC_LAST names CFAR_DET instance 0, uncorrectable (" + hex(last) + ")");
  const uint32_t first_major = b.reg(PRS_ERR_FIRST_MAJOR), last_major = b.reg(PRS_ERR_LAST_MAJOR);
  env.check(first_major == log_word(PRS_RSN_ECC_DATA, victim),
            who + ": ERR_FIRST_MAJOR " + error_word(PRS_RSN_ECC_DATA, victim) + " (" + hex(first_major) + ")");
  env.check(last_major == log_word(PRS_RSN_ECC_DATA, victim),
            who + ": ERR_LAST_MAJOR " + error_word(PRS_RSN_ECC_DATA, victim) + " (" + hex(last_major) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, done_before + (with_next ? 1 : 0), who + ": FRAMES_DONE");
}

void ecc_fifo_frame_case(Bench &b) {
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(fifo_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  b.env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);
  FifoWatch watch(b, setup.profile);

  // frame 0 first, so that no victim carries the number that a read of no frame is logged with
  b.push_good(0, setup, simple_scene(501, 2), "leading frame");
  run_victim(b, watch, setup, true, 510);
  run_victim(b, watch, setup, false, 520);
  b.push_good(0, setup, simple_scene(530, 2), "frame after the idle victim");
  b.env.check(b.wait_frames(600000), "frame after the idle victim recorded");
  b.check_src_ready("detection FIFO frame change");
}

CaseRegistration registration("ecc_fifo_frame", named_case("ecc_fifo_frame", ecc_fifo_frame_case), Layout(), 3000000);

}  // namespace

}  // namespace prs_tb
