#include <array>
#include <cstdio>
#include <map>

#include "top_bench.h"

namespace prs_tb {

namespace {

// AT_FRAME commits for the next frame, with that frame started at a sweep of delays after the request.
// Loading that ends first arms the slot for the frame; a frame that starts first rejects the commit with
// COMMIT_FRAME and the slot goes back to IDLE unchanged
void commit_frame_passed_case(Bench &b) {
  Env &env = b.env;
  std::array<SlotSetup, 2> setups;
  prs::Profile other = small_profile(7);
  other.cfar_mode = 1;
  setups[0] = prepare_slot(small_profile(7), b.host.layout.steer(0));
  setups[1] = prepare_slot(other, b.host.layout.steer(1));
  if (!b.bring_up(0, setups[0])) return;
  b.host.place_steer(setups[1]);
  b.push_good(0, setups[0], simple_scene(381), "frame before the sweep");
  b.wait_frames(400000);

  unsigned running = 0, armed = 0, rejected = 0;
  std::array<unsigned, 4> profile_of{0, 1, 0, 1};
  std::map<unsigned, bool> in_time;
  auto trial = [&](unsigned delay) {
    const unsigned slot = 1 + (running % 3);
    const SlotSetup &setup = setups[profile_of[slot]];
    const std::string who = "delay " + std::to_string(delay) + ", slot " + std::to_string(slot);
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 100000),
              who + ": slot IDLE before the request");
    env.check(b.host.write_image(slot, setup.image) == 0, who + ": image written");
    const uint16_t target = b.next_frame;
    b.host.commit(slot, setup.seal, true, target);
    env.run_core(delay);
    b.push_good(running, setups[profile_of[running]], simple_scene(400 + delay), who + ", frame " + std::to_string(target));
    const uint32_t status = b.host.wait_commit();
    const unsigned result = status & PRS_CS_RESULT_MASK;
    const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
    if (result == PRS_CS_REJECTED) {
      rejected++;
      in_time[delay] = false;
      env.check(reason == PRS_RSN_COMMIT_FRAME, who + ": rejected with COMMIT_FRAME (" + hex(status) + ")");
      env.run_core(200);
      const uint32_t states = b.reg(PRS_SLOT_STATE);
      env.check(PRS_SLOT_STATE_OF(states, slot) == PRS_SLOT_IDLE, who + ": slot IDLE after the rejection (SLOT_STATE " + hex(states) + ")");
      b.wait_frames(400000);
      return;
    }
    // armed before the frame started: the frame must have run on the new slot, so its expectation is
    // corrected only if the commit armed in time
    armed++;
    in_time[delay] = true;
    env.check(result == PRS_CS_ARMED || result == PRS_CS_ACTIVE, who + ": armed or active (" + hex(status) + ")");
    b.expected.back().slot = slot;
    b.expected.back().setup = &setup;
    b.wait_frames(400000);
    const uint32_t after = b.reg(PRS_COMMIT_STATUS);
    env.check((after & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && uint16_t(after >> PRS_CS_FRAME_SHIFT) == target,
              who + ": active from frame " + std::to_string(target) + " (" + hex(after) + ")");
    running = slot;
  };

  // every delay with --opt all=1; otherwise both ends and a search for the end of loading between them,
  // stopped once it is bracketed within six steps
  const unsigned step = 200, last = 4800;
  if (case_option("all", 0)) {
    for (unsigned delay = 0; delay <= last; delay += step) trial(delay);
  } else {
    trial(0);
    trial(last);
    unsigned lo = 0, hi = last;
    while (!in_time[lo] && in_time[hi] && hi - lo > 6 * step) {
      const unsigned mid = (lo + hi) / 2 / step * step;
      trial(mid);
      (in_time[mid] ? hi : lo) = mid;
    }
  }
  std::printf("  %u commits armed in time, %u rejected with COMMIT_FRAME\n", armed, rejected);
  env.check(armed > 0 && rejected > 0, "the sweep crosses the end of loading");
  b.check_src_ready("late AT_FRAME commit");
}

CaseRegistration passed_registration("commit_frame_passed", commit_frame_passed_case, Layout(), 6000000);

}  // namespace

}  // namespace prs_tb
