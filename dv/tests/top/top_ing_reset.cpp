#include <algorithm>
#include <cstdio>
#include <map>
#include <random>

#include "top_bench.h"

namespace prs_tb {

namespace {

enum class Point { FirstChirp, MidChirp, ChirpEnd, FrameEnd, FrameStart, Between };

const char *point_name(Point point) {
  switch (point) {
    case Point::FirstChirp:
      return "first chirp";
    case Point::MidChirp:
      return "middle of a chirp";
    case Point::ChirpEnd:
      return "chirp-end beat";
    case Point::FrameEnd:
      return "last chirp-end beat";
    case Point::FrameStart:
      return "frame-start beat";
    case Point::Between:
      return "gap between frames";
  }
  return "";
}

enum class Outcome { None, Previous, Cut, Invalid };

const char *outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::None:
      return "no frame aborted";
    case Outcome::Previous:
      return "frame before aborted";
    case Outcome::Cut:
      return "cut frame aborted";
    default:
      return "not allowed";
  }
}

// A beat accepted up to this many core cycles before the reset may still be in the FIFO and be lost with it.
// The bound is the case's own, far above the crossing of a beat at full rate, so an earlier beat must have
// reached the core side.
constexpr uint64_t kCrossingCycles = 64;

void ing_reset_phase_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const bool all = case_option("all", 0) != 0;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const unsigned per_chirp = 2 * p.R * p.D;
  const unsigned per_frame = per_chirp * p.Nc;
  std::mt19937_64 rng(env.rng());
  auto draw = [&](uint64_t below) { return below ? rng() % below : 0; };

  // CI cuts the first frame in its first two chirps and then resets on the frame-start beat behind the
  // next one. In the long version a frame-start beat follows a cut late in a frame, so that the frame two
  // back has released its half and the cut frame can follow the previous one without a gap.
  std::vector<Point> points;
  if (all) {
    const Point order[] = {Point::MidChirp,  Point::FrameStart, Point::FirstChirp,
                           Point::ChirpEnd, Point::FrameEnd,   Point::Between};
    for (unsigned k = 0; k < case_option("resets", 36); ++k) points.push_back(order[k % 6]);
  } else {
    const Point inside[] = {Point::FirstChirp, Point::MidChirp, Point::ChirpEnd};
    points = {inside[draw(3)], Point::FrameStart};
  }
  env.watchdog_cycles = env.core_cycle + 60000 * (points.size() + 2);

  // port and memory monitors
  uint64_t accepted = 0, accepted_in_reset = 0, ready_in_reset = 0;
  uint64_t last_accept_ing = 0, previous_last_index = 0, previous_last_cycle = 0, first_after = 0;
  bool in_reset = false, released = false;
  env.src.on_accept = [&](const Beat &) {
    if (in_reset) accepted_in_reset++;
    if (released && !first_after) first_after = env.ing_cycle + 1;
    if (accepted == previous_last_index) previous_last_cycle = env.core_cycle;
    last_accept_ing = env.ing_cycle + 1;
    accepted++;
  };
  env.core_hooks.push_back([&] {
    if (in_reset && env.top->s_axis_tready) ready_in_reset++;
  });
  const Layout &layout = b.host.layout;
  std::map<uint16_t, unsigned> tiles;
  std::map<uint16_t, bool> in_ring;
  env.axi.on_write_addr = [&](uint64_t addr, unsigned beats, uint32_t user) {
    if (addr >= layout.ring_base && addr < layout.ring_base + uint64_t(layout.ring_size) * 32) in_ring[uint16_t(user)] = true;
    if (beats != 8) return;
    for (unsigned h = 0; h < 2; ++h)
      if (addr >= layout.half[h] && addr < layout.half[h] + p.exponent_base) tiles[uint16_t(user)]++;
  };

  // the next frame number, expected good
  unsigned good = 0, aborted = 0;
  auto expect_good = [&](const FrameSamples &frame, const std::string &label) {
    Expect e;
    e.frame = b.next_frame++;
    e.slot = 0;
    e.setup = &setup;
    e.samples = std::make_shared<FrameSamples>(frame);
    e.label = label;
    b.expected.push_back(e);
    good++;
    return e.frame;
  };

  // in the long version a good frame runs ahead of the first cut frame
  bool have_previous = all;
  uint16_t previous = 0;
  if (all) {
    const FrameSamples first = make_frame(p, simple_scene(1700));
    previous_last_index = per_frame - 1;
    push_frame(env.src, first);
    previous = expect_good(first, "first frame");
  }

  struct TileBound {
    uint16_t frame;
    unsigned most;
    std::string who;
  };
  std::vector<TileBound> bounds;
  const uint32_t ctrl = b.reg(PRS_CTRL), irq_enable = b.reg(PRS_IRQ_ENABLE);
  unsigned in_processing = 0, previous_in_window = 0;
  std::map<Outcome, unsigned> seen;

  for (size_t k = 0; k < points.size(); ++k) {
    const Point point = points[k];
    const std::string who = "reset " + std::to_string(k) + " (" + point_name(point) + ")";

    // The frame two back is recorded, so the cut frame finds a free cube half. A frame cut on its last
    // beat can complete good, and then the next frame needs the half of the previous one at once.
    const size_t pending = point == Point::FrameEnd ? 0 : 1;
    env.check(env.run_until([&] {
      if ((env.core_cycle & 1023) == 0) b.service();
      return b.expected.size() <= pending;
    }, 400000), who + ": " + (pending ? "frames before the previous one recorded" : "every frame before recorded"));
    const uint32_t errors_before = b.reg(PRS_ERR_MINOR_COUNT);

    // the cut frame follows the previous one back to back, and the reset is placed around one of its beats
    const uint16_t cut_number = b.next_frame;
    const FrameSamples cut = make_frame(p, simple_scene(1800 + k));
    uint64_t cut_first = 0;
    unsigned index = 0;
    std::string where;
    if (point != Point::Between) {
      cut_first = accepted + env.src.queue.size();
      push_frame(env.src, cut);
      const unsigned chirps = all ? p.Nc - 2 : 2;
      switch (point) {
        case Point::FirstChirp:
          index = 32 + unsigned(draw(per_chirp - 32));
          break;
        case Point::MidChirp:
          index = unsigned(1 + draw(chirps - 1)) * per_chirp + 1 + unsigned(draw(per_chirp - 2));
          break;
        case Point::ChirpEnd:
          index = unsigned(draw(chirps)) * per_chirp + per_chirp - 1;
          break;
        case Point::FrameEnd:
          index = per_frame - 1;
          break;
        default:
          break;
      }
      where = "beat " + std::to_string(index);
      env.check(env.run_until([&] { return accepted >= cut_first + index; }, 400000),
                who + ": beat " + std::to_string(index) + " of the cut frame offered");
    } else {
      const uint64_t gap = draw(2) ? draw(8) : draw(40);
      where = "gap of " + std::to_string(gap) + " ingress cycles";
      env.check(env.run_until([&] { return env.src.queue.empty() && env.ing_cycle >= last_accept_ing + gap; }, 400000),
                who + ": previous frame taken and a gap of " + std::to_string(gap) + " ingress cycles");
    }

    // Assertion at any phase, on a clock edge or right after it. At the ends of a frame the window runs
    // three ingress cycles past the chosen beat, so that the beats before the reset can also cross.
    const uint64_t core_period = 2 * (CORE_PERIOD_PS / 2), ing_period = 2 * (ING_PERIOD_PS / 2);
    const uint64_t edge = env.next_ing_edge_ps();
    const uint64_t span = point == Point::FrameStart || point == Point::FrameEnd ? 3 * ing_period : ing_period;
    uint64_t at = env.time_ps + 1 + draw(edge + span - env.time_ps - 1);
    const unsigned mode = unsigned(draw(4));
    if (mode == 1) at = edge + draw(2);
    if (mode == 2) at = env.next_core_edge_ps() + core_period * draw(3) + draw(2);
    env.run_to_ps(at);
    const uint64_t core_phase = (core_period - (env.next_core_edge_ps() - at)) % core_period;
    const uint64_t ing_phase = (ing_period - (env.next_ing_edge_ps() - at)) % ing_period;
    const uint64_t taken = accepted;
    const uint64_t reset_cycle = env.core_cycle;
    const bool processing = have_previous && !in_ring[previous];
    const uint64_t reset_in = accepted_in_reset;
    in_reset = true;
    env.ing_reset(true);

    // beats of the cut frame taken before the reset; the source offers some more of them and the next frame
    const unsigned in_cut = point == Point::Between || taken <= cut_first
                                ? 0
                                : unsigned(std::min<uint64_t>(taken - cut_first, per_frame));
    const bool opened = point != Point::Between && point != Point::FrameStart;
    env.src.flush();
    unsigned strays = 0;
    if (opened && in_cut < per_frame) {
      const std::vector<Beat> rest = frame_beats(cut);
      strays = unsigned(draw(std::min(per_frame - in_cut, all ? 700u : 200u) + 1));
      for (unsigned n = 0; n < strays; ++n) env.src.queue.push_back(rest[in_cut + n]);
    }
    const FrameSamples next = make_frame(p, simple_scene(1900 + k));
    previous_last_index = accepted + env.src.queue.size() + per_frame - 1;
    push_frame(env.src, next);

    // release at any phase, after one core cycle to eight ingress cycles
    env.run_to_ps(at + CORE_PERIOD_PS + draw(8 * ING_PERIOD_PS));
    env.check(accepted_in_reset == reset_in, who + ": no beat accepted during the reset");
    in_reset = false;
    first_after = 0;
    released = true;
    env.ing_reset(false);
    const uint64_t release_ing = env.ing_cycle, release_core = env.core_cycle;
    uint32_t id = 0;
    const bool id_error = env.apb.read(PRS_ID, id);
    env.check(!id_error && id == PRS_ID_VALUE, who + ": ID read from the first core cycle after the release");
    env.check(env.run_until([&] { return first_after != 0; }, 2000), who + ": beats accepted again after the handshake");
    released = false;
    env.check(first_after > release_ing + 1, who + ": beat offered in the first ingress cycle after the release refused (" +
                                                 "first taken in ingress cycle " + std::to_string(first_after - release_ing) +
                                                 ")");

    // which frame the reset closed, from the error log
    env.run_core(200);
    const uint32_t errors = b.reg(PRS_ERR_MINOR_COUNT) - errors_before;
    const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
    const uint16_t last_frame = uint16_t(last >> PRS_ERR_FRAME_SHIFT);
    env.check(b.reg(PRS_CTRL) == ctrl && b.reg(PRS_IRQ_ENABLE) == irq_enable, who + ": CTRL and IRQ_ENABLE unchanged");
    Outcome outcome = Outcome::Invalid;
    if (errors == 0) outcome = Outcome::None;
    if (errors == 1 && (last & PRS_ERR_REASON_MASK) == PRS_RSN_INGRESS_RESET) {
      if (last_frame == cut_number && point != Point::Between) outcome = Outcome::Cut;
      if (have_previous && last_frame == previous) outcome = Outcome::Previous;
    }

    // Outcomes the specification allows. A frame whose beats were all accepted may lose the last of them
    // in the FIFO, and the frame after it then never opens.
    const bool tail_in_window = have_previous && previous_last_cycle + kCrossingCycles >= reset_cycle;
    std::vector<Outcome> allowed;
    if (opened) allowed.push_back(Outcome::Cut);
    if (point == Point::FrameEnd && in_cut == per_frame) allowed.push_back(Outcome::None);
    if (point == Point::FrameStart && in_cut > 0) allowed.push_back(Outcome::Cut);
    if (!opened) allowed.push_back(Outcome::None);
    if (!opened && tail_in_window) allowed.push_back(Outcome::Previous);
    const bool legal = std::find(allowed.begin(), allowed.end(), outcome) != allowed.end();
    std::string names;
    for (Outcome a : allowed) names += std::string(names.empty() ? "" : " or ") + outcome_name(a);
    env.check(legal, who + ": " + outcome_name(outcome) + ", allowed " + names + " (" + std::to_string(errors) +
                         " minor errors, ERR_LAST_MINOR " + hex(last) + ")");
    if (!legal) outcome = allowed.front();
    seen[outcome]++;

    // expected records
    if (outcome == Outcome::Previous) {
      for (Expect &e : b.expected)
        if (e.frame == previous) {
          e.status = prs::kAborted;
          e.reason = PRS_RSN_INGRESS_RESET;
          e.label += ", its last beats lost to " + who;
        }
      good--;
      aborted++;
    }
    if (outcome == Outcome::Cut) {
      b.expect_closed(cut_number, 0, prs::kAborted, PRS_RSN_INGRESS_RESET, "frame cut by " + who);
      b.next_frame++;
      aborted++;
      bounds.push_back({cut_number, p.R / 4 * (in_cut / per_chirp), "frame cut by " + who});
    }
    if (outcome == Outcome::None && point == Point::FrameEnd) expect_good(cut, "frame completed before " + who);
    previous = expect_good(next, "frame after " + who);
    have_previous = true;

    in_processing += processing;
    previous_in_window += !opened && tail_in_window;
    std::printf("  %s: %s, %u beats of the cut frame taken, core phase %llu ps, ingress phase %llu ps, held %llu "
                "core cycles, handshake %llu ingress cycles, %u strays, frame before %s, %s\n",
                who.c_str(), where.c_str(), in_cut, (unsigned long long)core_phase, (unsigned long long)ing_phase,
                (unsigned long long)(release_core - reset_cycle), (unsigned long long)(first_after - release_ing), strays,
                processing ? "not yet recorded" : "recorded or none", outcome_name(outcome));
  }

  // CI checks the capture of the last frame, once STATUS shows its exponent table written, and leaves its
  // processing out
  if (!all) {
    const uint16_t last = b.expected.back().frame;
    env.check(env.run_until([&] {
      if ((env.core_cycle & 1023) == 0) b.service();
      return b.expected.size() == 1 && b.capture_complete(last);
    }, 400000), "frames before the last recorded, and the last one's tiles written");
    env.check(env.run_until([&] { return (b.reg(PRS_STATUS) & PRS_STATUS_CAPTURE) == 0; }, 20000),
              "STATUS shows the capture of the last frame done");
    b.check_capture_only(last);
    good--;
  }
  b.wait_frames(400000);
  for (const TileBound &bound : bounds)
    env.check(tiles[bound.frame] <= bound.most, bound.who + ": at most " + std::to_string(bound.most) +
                                                    " range-cube tiles written, from chirps accepted before the reset (" +
                                                    std::to_string(tiles[bound.frame]) + ")");
  b.check_reg(PRS_FRAMES_DONE, good, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED, one per ingress reset that closed a frame");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  b.check_reg(PRS_FRAME_COUNT, b.next_frame, "FRAME_COUNT, no frame opened by a reset");
  b.check_reg(PRS_ERR_MINOR_COUNT, aborted, "ERR_MINOR_COUNT, one INGRESS_RESET per closed frame");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 0, "ERR_MAJOR_COUNT");
  env.check(ready_in_reset == 0, "s_axis_tready low in every core cycle of every ingress reset (" +
                                     std::to_string(ready_in_reset) + " high)");
  b.check_src_ready("ingress resets");
  std::printf("  %zu resets: %u with the frame before not yet recorded, %u at a frame start or gap within %llu cycles of "
              "the last beat, %u cut frames, %u frames before a reset aborted, %u with nothing aborted\n",
              points.size(), in_processing, previous_in_window, (unsigned long long)kCrossingCycles, seen[Outcome::Cut],
              seen[Outcome::Previous], seen[Outcome::None]);
  env.core_hooks.pop_back();
  env.src.on_accept = nullptr;
  env.axi.on_write_addr = nullptr;
}

CaseRegistration ing_reset_registration("ing_reset_phase", ing_reset_phase_case, Layout(), 3000000);

}  // namespace

}  // namespace prs_tb
