#include <algorithm>
#include <cstdio>
#include <deque>

#include "top_safety_inject.h"

namespace prs_tb {

namespace {

prs::Profile plain_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  return p;
}

const SlotSetup &keep(const prs::Profile &p, uint64_t steer_base) {
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(p, steer_base));
  return setups.back();
}

// frame starts and beats as the ingress accepts them
struct BeatCount {
  Env &env;
  uint64_t starts = 0;
  uint64_t in_frame = 0;
  explicit BeatCount(Env &e) : env(e) {
    env.src.on_accept = [this](const Beat &beat) {
      if (beat.user & TUSER_FRAME_START) {
        starts++;
        in_frame = 0;
      }
      in_frame++;
    };
  }
  ~BeatCount() { env.src.on_accept = nullptr; }
};

uint64_t frame_beats_of(const prs::Profile &p) { return uint64_t(p.Nc) * p.R * p.D * 2; }

uint32_t closed_frames(Bench &b) {
  return b.reg(PRS_FRAMES_DONE) + b.reg(PRS_FRAMES_ABORTED) + b.reg(PRS_FRAMES_DROPPED);
}

void set_expect(Bench &b, uint16_t frame, unsigned status, unsigned reason, const std::string &label) {
  for (Expect &e : b.expected)
    if (e.frame == frame) {
      e.status = status;
      e.reason = reason;
      e.label = label;
    }
}

// Frame F0 is in Doppler when F1 starts capture. The write port then takes no address or data from a
// quarter into F1 until 256 cycles after the frame start of F2, so F1 overruns while F0 still holds
// the other half and F2 can only get F1's half.
void overrun_stall_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup &setup = keep(plain_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  // a good frame ahead of the overrun with --opt all=1 only
  if (case_option("all", 0)) {
    b.push_good(0, setup, simple_scene(1800), "frame before the overrun");
    b.wait_frames(600000);
  }
  clear_errors(b);
  const uint32_t dropped_before = b.reg(PRS_FRAMES_DROPPED);
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);

  BeatCount beats(env);
  const uint16_t held = b.push_good(0, setup, simple_scene(1801), "frame in Doppler during the overrun");
  FrameSamples over = make_frame(p, simple_scene(1802));
  push_frame(env.src, over);
  const uint16_t victim = b.next_frame++;
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_CAPTURE_OVR, "frame that overruns");
  const uint16_t next = b.push_good(0, setup, simple_scene(1803), "frame that starts while the write port is stalled");

  const uint64_t per_frame = frame_beats_of(p);
  env.check(env.run_until([&] { return beats.starts == 2 && beats.in_frame >= per_frame / 4; }, 400000),
            "a quarter of the overrun frame accepted");
  env.axi.cfg.hold_from = env.core_cycle;
  env.axi.cfg.hold_until = ~0ull;
  const uint64_t stall = env.core_cycle;
  env.check(env.run_until([&] { return beats.starts == 3; }, 400000), "frame start of the next frame accepted");
  env.axi.cfg.hold_until = env.core_cycle + 256;
  std::printf("  write port stalled from cycle %llu to %llu, frame start of frame %u at %llu\n", (unsigned long long)stall,
              (unsigned long long)env.axi.cfg.hold_until, next, (unsigned long long)env.core_cycle);
  b.wait_frames(1500000);

  const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR);
  env.check(first == log_word(PRS_RSN_CAPTURE_OVR, victim),
            "ERR_FIRST_MINOR " + error_word(PRS_RSN_CAPTURE_OVR, victim) + " (" + hex(first) + ")");
  b.check_reg(PRS_ERR_MINOR_COUNT, 1, "only the overrun logged as minor");
  b.check_reg(PRS_FRAMES_DROPPED, dropped_before, "no frame dropped");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, "one frame aborted");
  std::printf("  frames %u, %u and %u closed\n", held, victim, next);
  b.push_good(0, setup, simple_scene(1804), "frame after the stall");
  b.wait_frames(600000);
  b.check_src_ready("overrun with a stalled port");
}

// rectangular windows and the narrowest CFAR, so the 48 targets of lane_scene are all detections
prs::Profile lane_profile() {
  prs::Profile p = base_profile(7, 0, 1, 32, 5);
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  p.rg_guard = 0;
  p.rg_train_log2 = 1;
  p.dp_guard = 0;
  p.dp_train_log2 = 1;
  p.alpha = 8 * 256;
  p.n_az = 16;
  p.n_el = 16;
  return p;
}

Scene lane_scene(uint64_t seed) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned k = 0; k < 48; ++k) {
    Target t;
    t.range_bin = 8.0 + 3.0 * (k / 10);
    t.doppler_bin = -15.0 + 3.0 * (k % 10);
    t.sine_angle = -0.5 + 0.02 * k;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

// F0 runs slot 0, and the first steering burst of each of its batches answers 35,000 cycles late, so
// its batches hold prs_angle. F1 runs slot 1 with a frame watchdog and few detections. It passes
// Doppler and CFAR behind F0 and waits for prs_angle until its watchdog fires. F2 on slot 2 then
// starts and takes F1's half over while F0 still holds prs_angle. A further frame waits for F0's
// record, because until then both halves are held.
void abort_reason_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const Layout &l = b.host.layout;
  prs::Profile quiet = lane_profile();
  prs::Profile guarded = quiet;
  guarded.frame_watchdog = 40000;
  const SlotSetup &first_setup = keep(quiet, l.steer(0));
  const SlotSetup &watched = keep(guarded, l.steer(1));
  const SlotSetup &after = keep(quiet, l.steer(2));
  if (!b.bring_up(0, first_setup)) return;
  const prs::Profile &q = first_setup.profile;
  clear_errors(b);

  const uint64_t slow = l.steer(0);
  env.axi.read_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t due) -> uint64_t {
    return addr == slow ? due + 35000 : 0;
  };
  std::map<uint16_t, uint64_t> last_rd_write, first_ring, first_capture;
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    const uint16_t f = uint16_t(user);
    const bool ring = addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
    if (ring && !first_ring.count(f)) first_ring[f] = env.core_cycle;
    for (int h = 0; h < 2; ++h) {
      if (addr >= l.half[h] + q.rd_base && addr < l.half[h] + q.footprint) last_rd_write[f] = env.core_cycle;
      if (addr >= l.half[h] && addr < l.half[h] + q.rd_base && !first_capture.count(f)) first_capture[f] = env.core_cycle;
    }
  };

  BeatCount beats(env);
  const uint16_t busy = b.push_good(0, first_setup, lane_scene(1901), "frame whose beams hold prs_angle");
  const uint32_t armed = b.host.load_slot(1, watched);
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 with the frame watchdog armed (" + hex(armed) + ")");
  FrameSamples waiting = make_frame(watched.profile, simple_scene(1902));
  push_frame(env.src, waiting);
  const uint16_t victim = b.next_frame++;
  b.expect_closed(victim, 1, prs::kAborted, PRS_RSN_WATCHDOG, "frame aborted by its watchdog while queued for prs_angle");
  const bool started = env.run_until([&] { return beats.starts == 2; }, 200000);
  env.check(started, "frame start of the watched frame (" + std::to_string(beats.starts) + " starts, " +
                         std::to_string(env.src.queue.size()) + " beats queued, TREADY " +
                         std::to_string(env.top->s_axis_tready) + ")");
  if (!started) return;
  const uint32_t third = b.host.load_slot(2, after);
  env.check((third & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 2 armed (" + hex(third) + ")");

  env.check(env.run_until([&] { return env.top->err_major != 0; }, 600000), "watchdog abort logged");
  const uint64_t abort_seen = env.core_cycle;
  const uint16_t takeover = b.push_good(2, after, simple_scene(1903), "frame that takes the aborted frame's half");
  b.wait_frames(2500000);
  env.axi.read_due = nullptr;
  env.axi.on_write_addr = nullptr;
  // a second frame after the abort with --opt all=1 only
  if (case_option("all", 0)) {
    b.push_good(2, after, simple_scene(1904), "second frame after the abort");
    b.wait_frames(600000);
  }

  // the case stands only if the ports show the order it was built for
  const uint64_t rd_done = last_rd_write.count(victim) ? last_rd_write[victim] : 0;
  const uint64_t ring_busy = first_ring.count(busy) ? first_ring[busy] : 0;
  const uint64_t captured = first_capture.count(takeover) ? first_capture[takeover] : 0;
  std::printf("  frame %u: last Doppler write %llu, abort seen %llu; frame %u first capture write %llu; frame %u first ring "
              "write %llu\n", victim, (unsigned long long)rd_done, (unsigned long long)abort_seen, takeover,
              (unsigned long long)captured, busy, (unsigned long long)ring_busy);
  env.check(rd_done && rd_done < abort_seen, "the watched frame finished its Doppler write-back before the abort");
  env.check(captured && ring_busy && captured < ring_busy,
            "the next frame captured into a half before the busy frame wrote its record");
  const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR);
  env.check(first == log_word(PRS_RSN_WATCHDOG, victim), "ERR_FIRST_MAJOR " + error_word(PRS_RSN_WATCHDOG, victim) +
                                                            " (" + hex(first) + ")");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 1, "one major error");
  b.check_src_ready("abort reason");
}

// Both injections of a frame land as close together as the single injection register allows: a
// window word taken by the slot's table load is read from the first sample, and a data RAM armed
// while the unit is idle takes the first word of the victim. The ports cannot show whether the two
// reads fall in one cycle. The record must give the first major error of the frame, and the next
// frame must read the repaired window word.
struct TableAndData {
  unsigned table_ram;
  unsigned data_ram;
  unsigned data_inst;
};

void table_and_data(Bench &b, const std::vector<TableAndData> &pairs, uint64_t seed) {
  Env &env = b.env;
  b.full = true;
  const prs::Profile p = plain_profile();
  const SlotSetup *setups[2] = {&keep(p, b.host.layout.steer(0)), &keep(p, b.host.layout.steer(1))};
  // without --opt all=1 the first pair's load of slot 1 is the first, and no good frame comes first
  if (case_option("all", 0)) {
    if (!b.bring_up(0, *setups[0])) return;
    b.push_good(0, *setups[0], simple_scene(seed), "frame before the paired injections");
    b.wait_frames(600000);
  } else {
    b.bring_up_empty();
  }
  seed++;
  unsigned slot = 0;
  for (const TableAndData &pair : pairs) {
    const std::string who = std::string(pair.table_ram == PRS_RAM_DWIN ? "DWIN" : "RWIN") + " and " +
                            site_name(RamSite{pair.data_ram, pair.data_inst, Phase::Capture, false});
    slot = 1 - slot;
    b.wait_frames(600000);
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 200000),
              who + ": slot " + std::to_string(slot) + " IDLE");
    env.apb.write(PRS_ECC_INJECT, arm_word(pair.table_ram, 0, true));
    const uint32_t status = b.host.load_slot(slot, *setups[slot]);
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot armed (" + hex(status) + ")");
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": table injection taken by the load");
    clear_errors(b);
    const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
    const uint32_t closed_before = closed_frames(b);
    env.apb.write(PRS_ECC_INJECT, arm_word(pair.data_ram, pair.data_inst, true));
    env.run_core(200);
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, who + ": data injection still armed between frames");

    const uint16_t victim = b.push_good(slot, *setups[slot], simple_scene(seed++), who + ", victim");
    env.run_until([&] { return closed_frames(b) > closed_before; }, 1500000);
    const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR);
    const unsigned reason = first & PRS_ERR_REASON_MASK;
    env.check((reason == PRS_RSN_ECC_DATA || reason == PRS_RSN_ECC_TABLE) && (first >> PRS_ERR_FRAME_SHIFT) == victim,
              who + ": first major error ECC_DATA or ECC_TABLE of the victim (" + hex(first) + ")");
    set_expect(b, victim, prs::kAborted, reason, who + ", victim");
    b.wait_frames(600000);
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": data injection taken by the victim");
    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    // the word of the later read may never be read once the frame has stopped, so one read is enough here
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
    std::printf("  %s: victim frame %u aborted with %s, %u uncorrectable reads\n", who.c_str(), victim, reason_name(reason),
                uncorr);

    b.push_good(slot, *setups[slot], simple_scene(seed++), who + ", frame after the repair");
    b.wait_frames(600000);
    b.check_reg(PRS_ECC_UNCORR_COUNT, uncorr, who + ": no uncorrectable read in the frame after");
    b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": one frame aborted");
  }
  b.check_src_ready("paired injections");
}

// Frame P on a clean slot has a range FFT delay-line word of its last chirp poisoned, so its report
// leaves prs_rfft about when the first samples of frame V, on a slot whose first range window word is
// uncorrectable, read that word. The gap between P and V is stepped one ingress cycle at a time. P is
// exact or aborted with ECC_DATA, V is aborted with ECC_TABLE, and the frame after V reads the
// repaired window word.
void window_and_poison(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup *setups[2] = {&keep(plain_profile(), b.host.layout.steer(0)), &keep(plain_profile(), b.host.layout.steer(1))};
  const prs::Profile &p = setups[0]->profile;
  if (!b.bring_up(0, *setups[0])) return;
  uint64_t seed = 2000;
  b.push_good(0, *setups[0], simple_scene(seed++), "frame before the window cases");
  b.wait_frames(600000);
  const uint64_t per_frame = frame_beats_of(p);
  const uint64_t per_chirp = per_frame / p.Nc;
  unsigned clean = 0;
  const unsigned gaps = case_option("gaps", case_option("all", 0) ? 4 : 2);
  for (unsigned gap = 0; gap < gaps; ++gap) {
    const std::string who = "window word with a poisoned chirp, gap " + std::to_string(gap);
    const unsigned bad = 1 - clean;
    b.wait_frames(600000);
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), bad) == PRS_SLOT_IDLE; }, 200000),
              who + ": slot " + std::to_string(bad) + " IDLE");
    // the window slot is armed for V's frame number, so P still runs on the clean slot
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_RWIN, 0, true));
    const uint32_t status = b.host.load_slot(bad, *setups[bad], true, uint16_t(b.next_frame + 1));
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot armed (" + hex(status) + ")");
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": window injection taken by the load");
    clear_errors(b);
    const uint32_t closed_before = closed_frames(b);
    const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);

    BeatCount beats(env);
    const uint16_t poisoned = b.push_good(clean, *setups[clean], simple_scene(seed++), who + ", frame P");
    env.check(env.run_until([&] { return beats.starts == 1 && beats.in_frame >= per_frame - per_chirp / 2; }, 400000),
              who + ": last chirp of P entering");
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_RFFT_DLY, 4, true));
    const bool taken = wait_taken(b, 4000);
    env.check(taken, who + ": delay-line injection taken");
    if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
    env.run_until([&] { return env.src.queue.empty(); }, 400000);
    env.run_core(gap * ING_PERIOD_PS / CORE_PERIOD_PS + 1);
    FrameSamples window_frame = make_frame(p, simple_scene(seed++));
    push_frame(env.src, window_frame);
    const uint16_t victim = b.next_frame++;
    b.expect_closed(victim, bad, prs::kAborted, PRS_RSN_ECC_TABLE, who + ", frame V");

    // P's outcome is read from the counters before its record is polled
    env.run_until([&] { return closed_frames(b) > closed_before; }, 1500000);
    const bool p_aborted = b.reg(PRS_FRAMES_ABORTED) > aborted_before;
    if (p_aborted) set_expect(b, poisoned, prs::kAborted, PRS_RSN_ECC_DATA, who + ", frame P");
    b.push_good(bad, *setups[bad], simple_scene(seed++), who + ", frame after V");
    b.wait_frames(900000);
    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " equal to ERR_MAJOR_COUNT " + std::to_string(major));
    b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1 + (p_aborted ? 1 : 0), who + ": frames aborted");
    std::printf("  %s: P %s, %u uncorrectable reads\n", who.c_str(), p_aborted ? "aborted" : "exact", uncorr);
    clean = bad;
  }
  b.check_src_ready("window and poisoned chirp");
}

// Two neighbouring pipelines lose a word of the same stage in one chirp. The register arms one
// instance at a time and every pass of a line rewrites its words, so the two words cannot be at
// the same address; the second is armed as soon as the first is taken.
void rfft_pair_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup &setup = keep(plain_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  uint64_t seed = 2100;
  // a good frame ahead of the pairs with --opt all=1 only
  if (case_option("all", 0)) {
    b.push_good(0, setup, simple_scene(seed), "frame before the delay-line pairs");
    b.wait_frames(600000);
  }
  seed++;
  const uint64_t per_frame = frame_beats_of(p);
  // the first pair without --opt all=1
  const std::pair<unsigned, unsigned> pairs[] = {{9, 14}, {19, 4}, {7, 12}};
  const size_t count = case_option("all", 0) ? 3 : 1;
  for (size_t k = 0; k < count; ++k) {
    const auto &pair = pairs[k];
    const std::string who = "RFFT_DLY instances " + std::to_string(pair.first) + " and " + std::to_string(pair.second);
    b.wait_frames(600000);
    clear_errors(b);
    const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
    BeatCount beats(env);
    FrameSamples samples = make_frame(p, simple_scene(seed++));
    push_frame(env.src, samples);
    const uint16_t victim = b.next_frame++;
    b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who + ", victim");
    b.push_good(0, setup, simple_scene(seed++), who + ", frame after");
    env.check(env.run_until([&] { return beats.starts == 1 && beats.in_frame >= per_frame / 3; }, 400000),
              who + ": a third of the victim accepted");
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_RFFT_DLY, pair.first, true));
    const bool first_taken = wait_taken(b, 4000);
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_RFFT_DLY, pair.second, true));
    const bool second_taken = wait_taken(b, 4000);
    env.check(first_taken && second_taken, who + ": both injections taken in the victim");
    if (!second_taken) env.apb.write(PRS_ECC_INJECT, 0);
    b.wait_frames(900000);
    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
    const uint32_t last = b.reg(PRS_ECC_LAST);
    const unsigned inst = (last & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
    env.check((last & PRS_ECC_RAM_MASK) == PRS_RAM_RFFT_DLY && (inst == pair.first || inst == pair.second) &&
                  (last & PRS_ECC_DOUBLE),
              who + ": ECC_LAST names one of the two, uncorrectable (" + hex(last) + ")");
    const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR);
    env.check(first == log_word(PRS_RSN_ECC_DATA, victim), who + ": ERR_FIRST_MAJOR " +
                                                              error_word(PRS_RSN_ECC_DATA, victim) + " (" + hex(first) + ")");
    b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": exactly one frame aborted");
  }
  b.check_src_ready("delay-line pairs");
}

CaseRegistration overrun_registration("safety_overrun_stall", named_case("safety_overrun_stall", overrun_stall_case),
                                      Layout(), 4000000);
CaseRegistration reason_registration("safety_abort_reason", named_case("safety_abort_reason", abort_reason_case), Layout(),
                                     6000000);
// instance 0 in CI, every corner-turn instance with --opt all=1
CaseRegistration doppler_pair_registration("safety_dwin_ct", named_case("safety_dwin_ct", [](Bench &b) {
                                             std::vector<TableAndData> pairs;
                                             for (unsigned inst = 0; inst < 16; ++inst)
                                               if (case_option("all", 0) || inst == 0)
                                                 pairs.push_back({PRS_RAM_DWIN, PRS_RAM_DFFT_CT, inst});
                                             table_and_data(b, pairs, 2200);
                                           }), Layout(), 20000000);
CaseRegistration window_registration("safety_rwin_dly", named_case("safety_rwin_dly", window_and_poison), Layout(), 6000000);
CaseRegistration pair_registration("safety_rfft_pair", named_case("safety_rfft_pair", rfft_pair_case), Layout(), 6000000);

}  // namespace

}  // namespace prs_tb
