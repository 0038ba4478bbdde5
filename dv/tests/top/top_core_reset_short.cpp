#include <cstdio>
#include <random>

#include "top_bench.h"

namespace prs_tb {

namespace {

// s_axis_tready as the stream source sees it, at every ingress edge from one core reset to the next
struct ReadyWatch {
  bool active = false;
  bool released = false;
  bool window = false;          // from the assertion to kWindowEdges edges after the release
  uint64_t release_ing = 0;
  unsigned edges = 0;
  bool first_high = false;      // TREADY at the first edge after the assertion
  unsigned edges_in_reset = 0;
  unsigned high_in_reset = 0;
  unsigned idle = 0;            // edges in the window without a beat offered
  unsigned rises = 0;
  unsigned falls = 0;
  uint64_t first_rise = 0;      // edges after the release, 1 for the first edge
  uint64_t last_rise = 0;
  uint64_t taken = 0;
  uint64_t taken_before_fall = 0;
  bool high = false;
};

constexpr uint64_t kWindowEdges = 64;

// the handshake completes within 24 ingress cycles of the release, so TREADY is high at the next edge
constexpr uint64_t kRiseEdge = 25;

// Core resets of one to four core edges, asserted at a random instant while frames run and the stream offers
// a beat in every ingress cycle. TREADY must be low from the assertion, rise once after the release and stay
// high up to the next reset.
void core_reset_short_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const unsigned per_frame = p.Nc * p.R * (1u << p.dec) * 2;
  const unsigned resets = case_option("resets", 8);
  std::mt19937_64 rng(env.rng());
  auto draw = [&](uint64_t below) { return below ? rng() % below : 0; };
  const uint64_t core_period = 2 * (CORE_PERIOD_PS / 2), ing_period = 2 * (ING_PERIOD_PS / 2);

  // ingress edge monitor
  ReadyWatch watch;
  env.ing_hooks.push_back([&] {
    if (!watch.active) return;
    const bool ready = env.top->s_axis_tready, valid = env.top->s_axis_tvalid;
    if (++watch.edges == 1) watch.first_high = ready;
    if (!env.top->core_rst_n) {
      watch.edges_in_reset++;
      watch.high_in_reset += ready;
      watch.idle += !valid;
      return;
    }
    if (!watch.released) return;
    const uint64_t edge = env.ing_cycle + 1 - watch.release_ing;
    if (edge > kWindowEdges) watch.window = false;
    if (watch.window) watch.idle += !valid;
    if (ready && !watch.high) {
      watch.rises++;
      if (!watch.first_rise) watch.first_rise = edge;
      watch.last_rise = edge;
    }
    if (!ready && watch.high) {
      watch.falls++;
      watch.taken_before_fall = watch.taken;
    }
    watch.taken += ready && valid;
    watch.high = ready;
  });

  // checks of one reset, from its assertion up to the next one
  auto close_watch = [&](const std::string &who) {
    // The handshake passes two-flop synchronizers, so it cannot have completed by the first ingress edge even
    // when the reset ends before that edge.
    env.check(!watch.first_high, who + ": s_axis_tready low at the first ingress edge after the assertion");
    env.check(watch.high_in_reset == 0, who + ": s_axis_tready low at every ingress edge while core_rst_n is asserted (" +
                                            std::to_string(watch.high_in_reset) + " of " +
                                            std::to_string(watch.edges_in_reset) + " high)");
    env.check(watch.idle == 0, who + ": a beat offered at every ingress edge from the assertion to " +
                                   std::to_string(kWindowEdges) + " edges after the release (" +
                                   std::to_string(watch.idle) + " idle)");
    env.check(watch.first_rise != 0 && watch.last_rise <= kRiseEdge,
              who + ": s_axis_tready high by ingress edge " + std::to_string(kRiseEdge) + " after the release (rose at " +
                  std::to_string(watch.first_rise) + ", stays from " + std::to_string(watch.last_rise) + ")");
    env.check(watch.falls == 0, who + ": s_axis_tready never fell after it rose (" + std::to_string(watch.rises) +
                                    " rises, " + std::to_string(watch.falls) + " falls)");
    env.check(watch.taken_before_fall == 0, who + ": no beat accepted before the rise that stays (" +
                                                std::to_string(watch.taken_before_fall) + " accepted)");
  };

  uint64_t accepted = 0;
  env.src.on_accept = [&](const Beat &) { accepted++; };
  std::string previous;

  for (unsigned k = 0; k < resets; ++k) {
    const std::string who = "core reset " + std::to_string(k);

    // two frames run, and the reset falls in the second half of the first or in the first half of the second
    const uint64_t start = accepted + env.src.queue.size();
    push_frame(env.src, make_frame(p, simple_scene(2100 + 2 * k)));
    push_frame(env.src, make_frame(p, simple_scene(2101 + 2 * k)));
    const uint64_t target = start + per_frame / 2 + draw(per_frame);
    env.check(env.run_until([&] { return accepted >= target; }, 200000),
              who + ": beat " + std::to_string(target - start) + " of the running frames accepted");

    // the source keeps offering beats over the reset and the reconfiguration
    push_frame(env.src, make_frame(p, simple_scene(2200 + k)));
    if (!previous.empty()) close_watch(previous);
    watch = ReadyWatch();

    // assertion at a random phase of both clocks, release between core edges hold and hold + 1 after it
    const uint64_t at = env.time_ps + 1 + draw(ing_period);
    env.run_to_ps(at);
    const uint64_t assert_core_phase = (core_period - (env.next_core_edge_ps() - at)) % core_period;
    const uint64_t assert_ing_phase = (ing_period - (env.next_ing_edge_ps() - at)) % ing_period;
    const uint64_t taken = accepted - start;
    watch.active = true;
    env.core_reset(true);
    const unsigned hold = 1 + unsigned(draw(4));
    const uint64_t release = env.next_core_edge_ps() + (hold - 1) * core_period + 1 + draw(core_period - 1);
    env.run_to_ps(release);
    const uint64_t release_ing_phase = (ing_period - (env.next_ing_edge_ps() - release)) % ing_period;
    watch.released = true;
    watch.window = true;
    watch.release_ing = env.ing_cycle;
    env.core_reset(false);
    env.run_until([&] { return env.ing_cycle >= watch.release_ing + kWindowEdges; }, 1000);
    std::printf("  %s: %llu beats of the running frames taken, asserted at core phase %llu ps and ingress phase %llu ps, "
                "held %u core edges, released at ingress phase %llu ps, s_axis_tready rose at ingress edge %llu, "
                "stays from %llu, %u falls, %llu beats before the last fall\n",
                who.c_str(), (unsigned long long)taken, (unsigned long long)assert_core_phase,
                (unsigned long long)assert_ing_phase, hold, (unsigned long long)release_ing_phase,
                (unsigned long long)watch.first_rise, (unsigned long long)watch.last_rise, watch.falls,
                (unsigned long long)watch.taken_before_fall);

    // registers back at reset values, then configured again
    b.check_reg(PRS_CTRL, 0, who + ": CTRL 0 after the reset");
    b.check_reg(PRS_SLOT_STATE, 0, who + ": every slot IDLE after the reset");
    b.forget();
    b.next_frame = 0;
    env.check(b.host.configure() == 0, who + ": layout registers written again");
    env.apb.write(PRS_IRQ_ENABLE, 0xF);
    const uint32_t status = b.host.load_slot(0, setup);
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot 0 armed again (" + hex(status) + ")");

    // The beats offered since the reset are discarded. The queue is cut behind the beat on offer and runs
    // dry before the enable, so that no frame start of them comes near the CTRL write.
    if (env.src.queue.size() > 1) env.src.queue.erase(env.src.queue.begin() + 1, env.src.queue.end());
    env.check(env.run_until([&] { return env.src.queue.empty(); }, 1000), who + ": beats offered since the reset taken");
    env.run_core(8);
    env.check(b.host.enable(true) == 0, who + ": CTRL.ENABLE set again");
    previous = who;
  }

  // frame after the last reset, against the model
  b.push_good(0, setup, simple_scene(2300), "frame after the last core reset");
  b.wait_frames(400000);
  if (!previous.empty()) close_watch(previous);
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE after the last core reset");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "FRAMES_ABORTED after the last core reset");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED after the last core reset");
  env.check(b.frames_checked == 1, "one frame checked against the model (" + std::to_string(b.frames_checked) + ")");
  b.check_src_ready("last core reset");
  env.ing_hooks.pop_back();
  env.src.on_accept = nullptr;
}

CaseRegistration core_reset_short_registration("core_reset_short", core_reset_short_case, Layout(), 1500000);

}  // namespace

}  // namespace prs_tb
