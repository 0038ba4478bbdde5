#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

namespace {

bool ring_write(const Bench &b, uint64_t addr) {
  const Layout &l = b.host.layout;
  return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
}

// processing time of a frame by the frame timing rule, with no frame captured alongside and the AXI ports
// at their reset limits
uint64_t processing_time(const prs::Profile &p, unsigned detections) {
  const double cells = double(p.R) * p.C * p.N_d;
  const double drain = 4.0 * p.R + 6200.0;
  const double doppler = std::max(cells / 4.0 + 200.0 * p.R / 4.0, double(p.C) * p.N_d + cells / 8.0 / 0.5);
  const double cfar = double(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4.0, p.C / 4.0);
  const double bursts = p.mimo ? p.n_tx : std::ceil(p.n_tx / 8.0) + 1.0;
  const double gather = std::max(64.0 * p.n_tx, 32.0 * bursts * 175.0 / 16.0);
  const double beam = std::ceil(detections / 32.0 + 1.0) * (std::max(double(p.beams) * p.V, gather) + 300.0);
  return uint64_t(std::ceil(drain + doppler + cfar + beam));
}

// The frame watchdog of each frame fires in one cycle of a window around its close request. The
// response to the frame record write is pinned at the last capture write response plus the watchdog
// limit plus an offset, one frame per offset, so the ask of prs_post moves one cycle per frame
// against the watchdog. A frame whose WATCHDOG error is logged must be recorded aborted with WATCHDOG
// and a frame without one good and exact, and the sweep must cross from the second to the first once.
void close_refused_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  env.axi.cfg.ready_stall = 0;
  env.axi.cfg.valid_stall = 0;
  env.axi.cfg.reorder = false;
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;

  // The watchdog is the processing time of the frame timing rule at the profile's detection limit. A frame
  // that keeps the rule writes its record before its release, so ahead of the watchdog limit, which counts
  // from the end of capture, later than the last sample.
  const prs::Profile shape = prepare_slot(profile, b.host.layout.steer(0)).profile;
  const uint64_t processing = processing_time(shape, shape.max_dets);
  profile.frame_watchdog = case_option("watchdog", unsigned(processing));
  const SlotSetup setup = prepare_slot(profile, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &p = setup.profile;
  std::printf("  frame watchdog %u cycles, processing time %llu cycles\n", p.frame_watchdog,
              (unsigned long long)processing);

  // input of one frame at one beat per ingress cycle, TREADY never falling, and eight cycles for the start
  const uint64_t beats = uint64_t(p.Nc) * p.R * p.D * 2;
  const uint64_t input_time = (beats + 8) * ING_PERIOD_PS / CORE_PERIOD_PS;
  // the memory model presents a pinned response in its due cycle, and the handshake can take a few more
  const uint64_t answer_margin = 16;

  // CI runs offsets -1 and 0 on either side of the crossing, 3, where the abort reaches prs_post while it waits
  // for the answer to its ask, and 5, where the abort comes before the response to the good frame record, which
  // is then written again. --opt all=1 runs every offset of a wider window.
  const bool all = case_option("all", 0) != 0;
  std::vector<int> offsets = {-1, 0, 3, 5};
  if (all || case_option("offsets", 0) || case_option("first_offset", 0)) {
    const int first = int(case_option("first_offset", all ? 92 : 100)) - 100;
    const int count = int(case_option("offsets", all ? 21 : 7));
    offsets.clear();
    for (int k = 0; k < count; ++k) offsets.push_back(first + k);
  }
  std::vector<bool> outcomes;
  unsigned aborted = 0;
  uint16_t victim = 0;
  uint64_t capture_last = 0, record_written = 0, record_due = 0, record_answer = 0;
  env.axi.on_write_resp = [&](uint64_t addr, unsigned, uint32_t user, uint8_t) {
    if (uint16_t(user) != victim) return;
    if (ring_write(b, addr)) {
      if (record_due && env.core_cycle >= record_due && !record_answer) record_answer = env.core_cycle;
      return;
    }
    for (int half = 0; half < 2; ++half) {
      const uint64_t base = b.host.layout.half[half];
      if (addr >= base && addr < base + p.rd_base) capture_last = env.core_cycle;
    }
  };
  int offset = offsets.front();
  env.axi.write_due = [&](uint64_t addr, unsigned beats, uint32_t user, uint64_t) -> uint64_t {
    if (uint16_t(user) != victim || record_due || !ring_write(b, addr) || beats != 1) return 0;
    if ((env.mem.read32(addr) & 0xFF) != 0xF1) return 0;
    record_written = env.core_cycle;
    const int64_t due = int64_t(capture_last) + int64_t(p.frame_watchdog) + offset;
    if (!capture_last || due <= int64_t(env.core_cycle)) return 0;
    record_due = uint64_t(due);
    return record_due;
  };

  for (const int placed : offsets) {
    offset = placed;
    victim = b.next_frame;
    capture_last = record_written = record_due = record_answer = 0;
    const uint32_t major_before = b.reg(PRS_ERR_MAJOR_COUNT);
    auto samples = std::make_shared<FrameSamples>(make_frame(p, simple_scene(490 + offset, 3)));
    push_frame(env.src, *samples);
    b.next_frame++;
    const std::string label = "frame record answered " + std::to_string(offset) + " cycles after the watchdog limit";
    const uint64_t pushed = env.core_cycle;

    // last sample, record write within the processing time, then the pinned answer
    const bool input_done = env.run_until([&] { return env.src.queue.empty(); }, input_time);
    env.check(input_done, label + ": last sample accepted within " + std::to_string(input_time) + " cycles (" +
                              std::to_string(env.src.queue.size()) + " beats left)");
    if (!input_done) return;
    const uint64_t last_sample = env.core_cycle;
    const bool written = env.run_until([&] { return record_written != 0; }, processing);
    env.check(written, label + ": frame record written within the processing time of " + std::to_string(processing) +
                           " cycles after the last sample");
    if (!written) return;
    env.check(record_due != 0, label + ": frame record written " +
                                   std::to_string(int64_t(record_written) - int64_t(capture_last)) +
                                   " cycles after the last capture response, ahead of the pinned answer");
    if (!record_due) return;
    const uint64_t answer_limit = record_due - env.core_cycle + answer_margin;
    const bool answered = env.run_until([&] { return record_answer != 0; }, answer_limit);
    env.check(answered, label + ": frame record answered within " + std::to_string(answer_margin) +
                            " cycles of its pinned cycle " + std::to_string(record_due));
    if (!answered) return;
    env.run_core(200);
    const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
    const uint32_t logged = b.reg(PRS_ERR_MAJOR_COUNT) - major_before;
    const bool fired = (major & PRS_ERR_REASON_MASK) == PRS_RSN_WATCHDOG && (major >> PRS_ERR_FRAME_SHIFT) == victim;
    env.check(logged == (fired ? 1u : 0u), label + ": " + std::to_string(logged) + " major errors logged, " +
                                               (fired ? "the watchdog" : "none"));
    std::printf("  offset %d: input %llu cycles, record written %llu cycles after the last sample, answered %lld after "
                "the last capture response, watchdog %s\n",
                offset, (unsigned long long)(last_sample - pushed), (unsigned long long)(record_written - last_sample),
                (long long)(int64_t(record_answer) - int64_t(capture_last)), fired ? "logged" : "not logged");
    outcomes.push_back(fired);
    if (fired) {
      aborted++;
      b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_WATCHDOG, label + ", watchdog logged");
    } else {
      Expect e;
      e.frame = victim;
      e.setup = &setup;
      e.samples = samples;
      e.label = label + ", no watchdog logged";
      b.expected.push_back(e);
    }
    env.check(b.wait_frames(60000), label + ": frame recorded");
  }

  // one crossing from good to aborted
  bool crossed = false, back = false;
  for (size_t k = 1; k < outcomes.size(); ++k) {
    back |= crossed && !outcomes[k];
    crossed |= !outcomes[k - 1] && outcomes[k];
  }
  env.check(!outcomes.empty() && !outcomes.front() && outcomes.back() && crossed && !back,
            "the sweep crosses the close once, from good to aborted (" + std::to_string(aborted) + " of " +
                std::to_string(outcomes.size()) + " aborted)");

  // the frame after the sweep, with the memory's own latency
  env.axi.write_due = nullptr;
  env.axi.on_write_resp = nullptr;
  b.push_good(0, setup, simple_scene(489, 3), "frame after the sweep");
  env.check(b.wait_frames(input_time + processing + 2 * 1500), "frame after the sweep recorded");
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, unsigned(outcomes.size()) - aborted + 1, "FRAMES_DONE");
  b.check_src_ready("close refused");
}

}  // namespace

CaseRegistration close_refused_registration("close_refused", close_refused_case, Layout(), 1500000);

}  // namespace prs_tb
