#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

// DDM with one transmitter in two bands, a single beam and the DROP policy
prs::Profile ddm_single_beam_profile() {
  prs::Profile p = small_profile(7);
  p.mimo = 1;
  p.bands_log2 = 1;
  p.band_shift[0] = 16;
  p.n_az = 1;
  p.n_el = 1;
  p.policy = 1;
  p.alpha = 6 * 256;
  p.blank_thresh = 24000;
  p.blank_len = 3;
  return p;
}

Scene noisy_scene(uint64_t seed) {
  Scene s = simple_scene(seed, 3);
  s.noise_rms = 30.0;
  return s;
}

// Every frame is checked in full against the model. The middle frame is cut by an ingress reset
// alone, and the frame after it is offered through the reset, so that its first beat is on the port
// in the first ingress cycle after the release.
void modes_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup setup = prepare_slot(ddm_single_beam_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  env.check(p.mimo == 1 && p.K == 2 && p.beams == 1 && p.policy == 1,
            "profile decodes as DDM with K = 2, one beam and policy DROP");
  if (!b.bring_up(0, setup)) return;
  const unsigned per_frame = p.Nc * p.R * p.D * 2;
  uint64_t accepted = 0;
  env.src.on_accept = [&](const Beat &) { accepted++; };

  // first frame with a burst that saturates every receiver from the end of chirp 5 into chirp 6
  Scene burst_scene = noisy_scene(1201);
  Interference burst;
  burst.chirp = 5;
  burst.start = p.R * p.D - 6;
  burst.length = 12;
  burst.amplitude = 2.5;
  burst_scene.bursts.push_back(burst);
  b.push_good(0, setup, burst_scene, "DDM frame with a burst across a chirp boundary");
  const std::shared_ptr<FrameSamples> burst_frame = b.expected.back().samples;
  auto saturated = [&](unsigned chirp, unsigned instant) {
    unsigned count = 0;
    for (unsigned rx = 0; rx < 16; ++rx) {
      const int16_t i = burst_frame->si(chirp, rx, instant), q = burst_frame->sq(chirp, rx, instant);
      count += i == 32767 || i == -32768 || q == 32767 || q == -32768;
    }
    return count;
  };
  const unsigned last = p.R * p.D - 1;
  env.check(saturated(5, last) == 16 && saturated(6, 0) == 16,
            "burst saturates all receivers in the last instant of chirp 5 and the first of chirp 6");

  // the frame that the reset cuts
  FrameSamples cut = make_frame(p, noisy_scene(1202));
  push_frame(env.src, cut);
  const uint16_t cut_number = b.next_frame++;
  env.check(env.run_until([&] { return accepted >= per_frame + per_frame / 2; }, 400000),
            "half of the second frame accepted");
  env.check(env.top->s_axis_tvalid, "a beat is offered as the ingress reset asserts");

  // ingress reset alone
  env.ing_reset(true);
  env.src.flush();
  bool low = true;
  for (unsigned k = 0; k < 40; ++k) {
    env.step_core();
    low &= !env.top->s_axis_tready;
  }
  b.expect_closed(cut_number, 0, prs::kAborted, PRS_RSN_INGRESS_RESET, "DDM frame cut by the ingress reset");

  // the next frame is queued inside the reset, so its first beat waits on the port at the release
  b.push_good(0, setup, noisy_scene(1203), "DDM frame offered through the ingress reset");
  const uint64_t queued = env.ing_cycle;
  env.run_until([&] { return env.ing_cycle > queued + 3; }, 100);
  for (unsigned k = 0; k < 8; ++k) {
    env.step_core();
    low &= !env.top->s_axis_tready;
  }
  env.check(low, "s_axis_tready low during the ingress reset");
  env.check(env.top->s_axis_tvalid && (env.top->s_axis_tuser & TUSER_FRAME_START),
            "frame-start beat offered before the release");
  const uint64_t before = accepted;
  env.ing_reset(false);
  const uint64_t release = env.ing_cycle;
  env.run_until([&] { return env.ing_cycle > release; }, 100);
  env.check(accepted == before, "beat offered in the first ingress cycle after the release is not accepted");
  env.check(env.run_until([&] { return accepted > before; }, 2000), "the offered beat is accepted after the handshake");

  b.wait_frames(900000);
  b.check_reg(PRS_ERR_LAST_MINOR, PRS_RSN_INGRESS_RESET | uint32_t(cut_number) << PRS_ERR_FRAME_SHIFT,
              "ERR_LAST_MINOR INGRESS_RESET of the cut frame");
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_src_ready("DDM, one beam, DROP");
  env.src.on_accept = nullptr;
}

CaseRegistration modes_registration("cover_modes", modes_case, Layout(), 3000000);

}  // namespace

}  // namespace prs_tb
