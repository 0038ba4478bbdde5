#include <algorithm>
#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

// The last Doppler write-back burst of a frame, found at its address handshake by the bytes the
// frame has written into the range-Doppler cube of either half.
struct LastDopplerWrite {
  const Bench &b;
  const prs::Profile &p;
  uint16_t frame = 0;
  uint64_t bytes = 0;
  uint64_t addr = 0;
  bool chosen = false;

  LastDopplerWrite(const Bench &bench, const prs::Profile &profile, uint16_t number)
      : b(bench), p(profile), frame(number) {}
  uint64_t total() const { return uint64_t(p.R) * p.N_d * p.C * 4; }
  bool take(uint64_t address, unsigned beats, uint32_t user) {
    if (uint16_t(user) != frame || chosen) return false;
    bool doppler = false;
    for (int half = 0; half < 2; ++half) {
      const uint64_t base = b.host.layout.half[half] + p.rd_base;
      doppler |= address >= base && address < base + total();
    }
    if (!doppler) return false;
    bytes += 32ull * beats;
    if (bytes < total()) return false;
    chosen = true;
    addr = address;
    return true;
  }
  bool is(uint64_t address, uint32_t user) const { return chosen && uint16_t(user) == frame && address == addr; }
};

bool in_ring(const Bench &b, uint64_t addr) {
  const Layout &l = b.host.layout;
  return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
}

void clear_hooks(Env &env) {
  env.axi.write_error = nullptr;
  env.axi.write_due = nullptr;
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
}

void idle(Bench &b) {
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0; }, 100000);
}

// the last Doppler write of a frame is answered with SLVERR 20,000 cycles late; the frame is
// recorded aborted and the next one is exact
void late_axi_error_case(Bench &b) {
  Env &env = b.env;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &derived = setup.profile;

  constexpr uint64_t delay = 20000;
  const uint16_t victim = b.next_frame;
  LastDopplerWrite last(b, derived, victim);
  uint64_t record_addr_cycle = 0, error_cycle = 0;
  env.axi.write_error = [&](uint64_t addr, unsigned beats, uint32_t user) -> uint8_t {
    return last.take(addr, beats, user) ? 2 : 0;
  };
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t due) -> uint64_t {
    return last.is(addr, user) ? due + delay : 0;
  };
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (uint16_t(user) == victim && in_ring(b, addr) && !record_addr_cycle) record_addr_cycle = env.core_cycle;
  };
  env.axi.on_write_resp = [&](uint64_t, unsigned, uint32_t user, uint8_t resp) {
    if (uint16_t(user) == victim && resp && !error_cycle) error_cycle = env.core_cycle;
  };

  push_frame(env.src, make_frame(derived, simple_scene(401, 3)));
  b.next_frame++;
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame whose last Doppler write fails late");
  b.push_good(0, setup, simple_scene(402, 3), "frame after the late error");
  b.wait_frames(200000);
  clear_hooks(env);

  env.check(last.chosen, "last Doppler write of frame " + std::to_string(victim) + " answered with SLVERR");
  std::printf("  error response at cycle %llu, first ring write of the frame at cycle %llu\n",
              (unsigned long long)error_cycle, (unsigned long long)record_addr_cycle);
  const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((major & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (major >> PRS_ERR_FRAME_SHIFT) == victim,
            "ERR_LAST_MAJOR AXI_RESP of frame " + std::to_string(victim) + " (" + hex(major) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE");
}

// The frame watchdog fires in the cycles around the close of a frame, one frame per offset. The
// response to the frame record write is pinned at the last capture write response plus the
// watchdog limit plus the offset. A frame whose WATCHDOG error is logged must be recorded aborted
// with WATCHDOG, and a frame without one must be recorded good.
void abort_at_close_case(Bench &b) {
  Env &env = b.env;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  p.frame_watchdog = 40000;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &derived = setup.profile;

  const int first = int(case_option("first_offset", 103)) - 100;
  const int step = int(case_option("offset_step", 1));
  const int count = int(case_option("offsets", 1));
  unsigned aborted = 0;
  for (int offset = first; offset < first + count * step; offset += step) {
    const uint16_t victim = b.next_frame;
    uint64_t capture_last = 0, record_written = 0, record_due = 0, record_answer = 0;
    env.axi.on_write_resp = [&](uint64_t addr, unsigned, uint32_t user, uint8_t) {
      if (uint16_t(user) != victim) return;
      if (in_ring(b, addr)) {
        if (record_due && env.core_cycle >= record_due && !record_answer) record_answer = env.core_cycle;
        return;
      }
      for (int half = 0; half < 2; ++half) {
        const uint64_t base = b.host.layout.half[half];
        if (addr >= base && addr < base + derived.rd_base) capture_last = env.core_cycle;
      }
    };
    env.axi.write_due = [&](uint64_t addr, unsigned beats, uint32_t user, uint64_t) -> uint64_t {
      if (uint16_t(user) != victim || record_due || !in_ring(b, addr) || beats != 1) return 0;
      if ((env.mem.read32(addr) & 0xFF) != 0xF1) return 0;
      record_written = env.core_cycle;
      const int64_t due = int64_t(capture_last) + int64_t(p.frame_watchdog) + offset;
      if (!capture_last || due <= int64_t(env.core_cycle)) return 0;
      record_due = uint64_t(due);
      return record_due;
    };

    auto samples = std::make_shared<FrameSamples>(make_frame(derived, simple_scene(460 + offset, 3)));
    push_frame(env.src, *samples);
    b.next_frame++;
    const std::string label = "frame record answered " + std::to_string(offset) + " cycles after the watchdog limit";
    env.check(env.run_until([&] { return record_answer != 0; }, 120000), label + ": frame record answered");
    env.run_core(200);
    const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
    const bool fired = (major & PRS_ERR_REASON_MASK) == PRS_RSN_WATCHDOG && (major >> PRS_ERR_FRAME_SHIFT) == victim;
    std::printf("  offset %d: capture answered %llu, record written %llu, answer pinned at %llu, ERR_LAST_MAJOR %s\n",
                offset, (unsigned long long)capture_last, (unsigned long long)record_written,
                (unsigned long long)record_due, hex(major).c_str());
    if (fired) {
      aborted++;
      b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_WATCHDOG, label + ", watchdog logged");
    } else {
      Expect e;
      e.frame = victim;
      e.slot = 0;
      e.setup = &setup;
      e.samples = samples;
      e.label = label + ", no watchdog logged";
      b.expected.push_back(e);
    }
    b.wait_frames(60000);
    clear_hooks(env);
    env.check(record_due != 0, label + ": frame record answer pinned at cycle " + std::to_string(record_due));
  }
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
}

// RING_SIZE, RING_LO and RING_HI written with their own values once idle; head, tail, the unread
// count and irq_ring restart at 0, and the next frame record is written at index 0
void ring_same_settings_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  b.push_good(0, setup, simple_scene(21), "frame before the ring restart");
  env.check(b.wait_frames(400000), "first frame recorded");
  idle(b);

  const uint32_t head = b.reg(PRS_RING_HEAD);
  env.check(head != 0 && b.reg(PRS_RING_TAIL) == head, "records read up to head " + hex(head));
  env.check(b.host.enable(false) == 0, "CTRL.ENABLE cleared");
  env.check(!env.apb.write(PRS_RING_THRESH, 1), "RING_THRESH 1");
  bool irq_ring = false;
  env.core_hooks.push_back([&] { irq_ring |= env.top->irq_ring != 0; });

  const uint32_t size = b.reg(PRS_RING_SIZE);
  const uint32_t low = b.reg(PRS_RING_LO);
  const uint32_t high = b.reg(PRS_RING_HI);
  env.check(!env.apb.write(PRS_RING_SIZE, size), "RING_SIZE written unchanged (" + hex(size) + ")");
  env.check(!env.apb.write(PRS_RING_LO, low), "RING_LO written unchanged (" + hex(low) + ")");
  env.check(!env.apb.write(PRS_RING_HI, high), "RING_HI written unchanged (" + hex(high) + ")");
  env.run_core(40);
  const uint32_t head_after = b.reg(PRS_RING_HEAD);
  const uint32_t tail_after = b.reg(PRS_RING_TAIL);
  env.run_core(40);
  env.core_hooks.pop_back();
  env.check(head_after == 0 && tail_after == 0,
            "RING_HEAD and RING_TAIL read 0 after the restart (" + hex(head_after) + ", " + hex(tail_after) + ")");
  env.check(!irq_ring, "irq_ring stays low through the restart");

  b.host.ring_restarted();
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set again");
  b.push_good(0, setup, simple_scene(22), "frame after the ring restart");
  env.check(b.wait_frames(400000), "second frame recorded");
  env.check((b.reg(PRS_RING_HEAD) & PRS_RING_INDEX_MASK) != 0 && b.reg(PRS_RING_TAIL) == b.reg(PRS_RING_HEAD),
            "second frame written from index 0 and read up to the head (" + hex(b.reg(PRS_RING_HEAD)) + ")");
}


// a frame cut in the given chirp by a chirp-start beat
std::vector<Beat> cut_in_chirp(const SlotSetup &setup, const Scene &scene, unsigned chirp) {
  const FrameSamples frame = make_frame(setup.profile, scene);
  std::vector<Beat> beats = frame_beats(frame);
  beats.resize(size_t(frame.instants) * 2 * chirp + 41);
  beats.back().user |= TUSER_CHIRP_START;
  return beats;
}

// Frame N has many detections and 256 beams on a slot without a frame watchdog, and the responses to
// its ring writes are held, so prs_post and then prs_angle stay busy with it. Frame N + 1 runs on a
// slot with a short watchdog, which fires once its Doppler and CFAR work is done and its markers wait
// behind frame N. Frame N + 2 takes the half of N + 1 and is cut in chirp 8, late enough for its cube
// writes to show the half, and only then are the ring writes of N answered. N + 1 must still be
// recorded with WATCHDOG.
void abort_reason_late_case(Bench &b) {
  Env &env = b.env;
  prs::Profile p = small_profile(7);
  p.alpha = 128;
  p.max_dets = case_option("max_dets", 320);
  p.n_az = 16;
  p.n_el = 16;
  const SlotSetup busy_setup = prepare_slot(p, b.host.layout.steer(0));
  prs::Profile q = small_profile(7);
  q.alpha = 256;
  q.frame_watchdog = case_option("watchdog", 30000);
  const SlotSetup victim_setup = prepare_slot(q, b.host.layout.steer(1));
  if (!b.bring_up(0, busy_setup)) return;

  const uint16_t busy = b.next_frame;
  const uint16_t victim = uint16_t(busy + 1);

  const Layout &layout = b.host.layout;
  auto half_of = [&](uint64_t addr) {
    for (int half = 0; half < 2; ++half)
      if (addr >= layout.half[half] && addr < layout.half[half] + layout.half_size) return half;
    return -1;
  };
  const uint64_t rd_bytes = uint64_t(victim_setup.profile.R) * victim_setup.profile.N_d * victim_setup.profile.C * 4;
  uint16_t cut = 0;
  bool cut_sent = false;
  int victim_half = -1, cut_half = -1;
  uint64_t doppler_bytes = 0, doppler_done = 0, victim_ring_cycle = 0, busy_ring_last = 0;
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    const uint16_t frame = uint16_t(user);
    if (in_ring(b, addr)) {
      if (frame == victim && !victim_ring_cycle) victim_ring_cycle = env.core_cycle;
      if (frame == busy) busy_ring_last = env.core_cycle;
      return;
    }
    const int half = half_of(addr);
    if (frame == victim && victim_half < 0) victim_half = half;
    if (cut_sent && frame == cut && cut_half < 0) cut_half = half;
  };
  uint64_t capture_done = 0;
  bool holding = true;
  std::vector<uint64_t> held;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (!holding || uint16_t(user) != busy || !in_ring(b, addr)) return 0;
    held.push_back(addr);
    return env.core_cycle + 10000000;
  };
  env.axi.on_write_resp = [&](uint64_t addr, unsigned beats, uint32_t user, uint8_t) {
    const int half = half_of(addr);
    if (uint16_t(user) != victim || half < 0) return;
    if (addr < layout.half[half] + victim_setup.profile.rd_base) {
      capture_done = env.core_cycle;
      return;
    }
    doppler_bytes += 32ull * beats;
    if (doppler_bytes >= rd_bytes && !doppler_done) doppler_done = env.core_cycle;
  };

  b.push_good(0, busy_setup, simple_scene(431, 24), "frame with many detections and 256 beams");

  // slot 1 is committed once the busy frame has taken slot 0, and takes effect at the victim frame
  env.check(env.run_until([&] { return (b.reg(PRS_STATUS) >> 16) == victim; }, 20000), "busy frame started");
  const uint32_t armed = b.host.load_slot(1, victim_setup, true, victim);
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed for frame " + std::to_string(victim) +
                                                              ", COMMIT_STATUS " + hex(armed));
  b.next_frame++;
  push_frame(env.src, make_frame(victim_setup.profile, simple_scene(432, 1)));
  b.expect_closed(victim, 1, prs::kAborted, PRS_RSN_WATCHDOG, "frame aborted by its watchdog behind the busy frame");

  // the next frame is sent once the watchdog has aborted the victim
  env.check(env.run_until([&] { return env.top->err_major != 0; }, 300000), "watchdog abort of the victim logged");
  const uint64_t watchdog_cycle = env.core_cycle;
  const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((major & PRS_ERR_REASON_MASK) == PRS_RSN_WATCHDOG && (major >> PRS_ERR_FRAME_SHIFT) == victim,
            "ERR_LAST_MAJOR WATCHDOG of frame " + std::to_string(victim) + " (" + hex(major) + ")");
  cut = b.next_frame++;
  cut_sent = true;
  push_beats(env.src, cut_in_chirp(victim_setup, simple_scene(433, 1), 8));
  b.expect_closed(cut, 1, prs::kAborted, PRS_RSN_CHIRP_START, "frame in the victim's half, cut in chirp 8");
  env.check(env.run_until([&] { return env.top->err_minor != 0; }, 40000), "framing error of the cut frame logged");
  const uint64_t cut_abort_cycle = env.core_cycle;
  holding = false;
  for (uint64_t addr : held) env.check(env.axi.repin_write(addr, env.core_cycle + 1), "held ring write answered");
  b.wait_frames(300000);
  clear_hooks(env);

  std::printf("  victim capture answered %llu, Doppler write-back answered %llu, watchdog logged %llu, cut frame "
              "logged %llu, victim record %llu, last busy ring write %llu, halves %d and %d\n",
              (unsigned long long)capture_done, (unsigned long long)doppler_done, (unsigned long long)watchdog_cycle,
              (unsigned long long)cut_abort_cycle, (unsigned long long)victim_ring_cycle,
              (unsigned long long)busy_ring_last, victim_half, cut_half);

  // set-up of the case as the ports show it
  const prs::Profile &v = victim_setup.profile;
  const uint64_t cfar_bound = uint64_t(v.rg_guard + v.t_r + 2) * v.N_d * std::max(4u, v.C / 4);
  env.check(doppler_done && watchdog_cycle > doppler_done + cfar_bound,
            "victim aborted more than the CFAR drain bound (" + std::to_string(cfar_bound) +
                " cycles) after its last Doppler write-back response (set-up of the case)");
  env.check(!held.empty() && busy_ring_last > cut_abort_cycle,
            "busy frame still writing its ring records when the cut frame was aborted, " + std::to_string(held.size()) +
                " ring writes held (set-up of the case)");
  env.check(victim_half >= 0 && cut_half == victim_half,
            "cut frame captured into the victim's half (set-up of the case)");
  env.check(victim_ring_cycle > cut_abort_cycle,
            "victim reached prs_post after the cut frame was aborted (set-up of the case)");
  b.check_reg(PRS_FRAMES_ABORTED, 2, "FRAMES_ABORTED");
}

}  // namespace

Layout large_ring() {
  Layout layout;
  layout.ring_size = 1024;
  return layout;
}

CaseRegistration abort_reason_late_registration("abort_reason_late", abort_reason_late_case, large_ring(), 400000);
CaseRegistration late_axi_error_registration("late_axi_error", late_axi_error_case, Layout(), 400000);
CaseRegistration abort_at_close_registration("abort_at_close", abort_at_close_case, Layout(), 400000);
CaseRegistration ring_same_settings_registration("ring_same_settings", ring_same_settings_case, Layout(), 400000);

}  // namespace prs_tb
