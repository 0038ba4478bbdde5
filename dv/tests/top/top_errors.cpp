#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct FramingError {
  const char *name;
  unsigned reason;
  std::function<void(std::vector<Beat> &, unsigned per_chirp, unsigned chirps)> corrupt;
  unsigned chirps_sent;   // in CI, the chirps sent of the faulty frame, 0 for all of them
};

void framing_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const unsigned instants = setup.profile.R * setup.profile.D;

  const FramingError errors[] = {
      {"group bit 0 on the group-1 beat of instant 10, chirp 2", PRS_RSN_GROUP_ORDER,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v[2 * per + 21].user &= ~TUSER_GROUP; }, 4},
      {"chirp start on instant 10 of chirp 2", PRS_RSN_CHIRP_START,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v[2 * per + 20].user |= TUSER_CHIRP_START; }, 4},
      {"chirp start missing on chirp 4", PRS_RSN_CHIRP_START,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v[4 * per].user &= ~TUSER_CHIRP_START; }, 6},
      {"chirp end missing on chirp 2", PRS_RSN_CHIRP_END,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v[3 * per - 1].user &= ~TUSER_CHIRP_END; }, 5},
      {"chirp end on a group-0 beat", PRS_RSN_CHIRP_END,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v[2 * per + 40].user |= TUSER_CHIRP_END; }, 4},
      {"chirp 2 ends at instant 50", PRS_RSN_SAMPLE_COUNT,
       [](std::vector<Beat> &v, unsigned per, unsigned) {
         v[2 * per + 101].user |= TUSER_CHIRP_END;
         v.erase(v.begin() + 2 * per + 102, v.begin() + 3 * per);
       }, 4},
      {"early frame start after 14 of 17 chirps", PRS_RSN_CHIRP_COUNT,
       [](std::vector<Beat> &v, unsigned per, unsigned chirps) { v.resize(size_t(per) * (chirps - 3)); }, 0},
      {"frame start in the middle of chirp 5", PRS_RSN_FRAME_START,
       [](std::vector<Beat> &v, unsigned per, unsigned) { v.resize(size_t(per) * 5 + 60); }, 0},
  };

  // One error of each reason, or every error with --opt all=1. In CI a faulty frame ends one chirp after the
  // chirp that reveals its error, because the ingress discards the rest of an aborted frame anyway.
  const bool all = case_option("all", 0) != 0;
  std::vector<const FramingError *> chosen;
  for (const FramingError &error : errors) {
    bool seen = false;
    for (const FramingError *c : chosen) seen |= c->reason == error.reason;
    if (all || !seen) chosen.push_back(&error);
  }

  // Each faulty frame follows a good frame that is still in processing and is itself followed by
  // the frame that must come out exact, which is the good frame before the next error.
  unsigned aborted = 0, good = 0;
  b.push_good(0, setup, simple_scene(71), std::string("good frame before: ") + chosen[0]->name);
  good++;
  for (const FramingError *error : chosen) {
    FrameSamples bad = make_frame(setup.profile, simple_scene(90 + aborted));
    std::vector<Beat> beats = frame_beats(bad);
    if (!all && error->chirps_sent) beats.resize(size_t(2 * instants) * error->chirps_sent);
    error->corrupt(beats, 2 * instants, setup.profile.Nc);
    push_beats(env.src, beats);
    const uint16_t number = b.next_frame++;
    b.expect_closed(number, 0, prs::kAborted, error->reason, error->name);
    b.push_good(0, setup, simple_scene(81 + good), std::string("frame after: ") + error->name);
    good++;
    aborted++;
    const bool recorded = env.run_until([&] {
      if ((env.core_cycle & 1023) == 0) b.service();
      for (const Expect &e : b.expected)
        if (e.frame == number) return false;
      return true;
    }, 700000);
    env.check(recorded, std::string(error->name) + ": frame " + std::to_string(number) + " recorded");
    const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
    env.check((last & PRS_ERR_REASON_MASK) == error->reason && (last >> PRS_ERR_FRAME_SHIFT) == number,
              std::string(error->name) + ": ERR_LAST_MINOR " + reason_name(error->reason) + " frame " + std::to_string(number) +
                  " (" + hex(last) + ")");
  }
  b.wait_frames(700000);
  b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, good, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED");
  b.check_reg(PRS_ERR_MINOR_COUNT, aborted, "ERR_MINOR_COUNT, one per framing error");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 0, "ERR_MAJOR_COUNT");
  b.check_src_ready("framing");
}

void resets_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const unsigned per_frame = setup.profile.Nc * setup.profile.R * 2;
  uint64_t accepted = 0;
  env.src.on_accept = [&](const Beat &) { accepted++; };

  // ingress reset alone in the middle of a frame, while the frame before is processed
  b.push_good(0, setup, simple_scene(101), "frame before the ingress reset");
  FrameSamples cut = make_frame(setup.profile, simple_scene(102));
  push_frame(env.src, cut);
  const uint16_t cut_number = b.next_frame++;
  env.run_until([&] { return accepted >= per_frame + per_frame / 2; }, 400000);
  env.ing_reset(true);
  env.src.flush();
  bool low = true;
  for (unsigned k = 0; k < 60; ++k) {
    env.step_core();
    low &= !env.top->s_axis_tready;
  }
  env.check(low, "s_axis_tready low during the ingress reset");
  b.expect_closed(cut_number, 0, prs::kAborted, PRS_RSN_INGRESS_RESET, "frame cut by the ingress reset");
  // the next frame is offered from the first ingress cycle after the release
  b.push_good(0, setup, simple_scene(103), "frame after the ingress reset");
  const uint64_t before = accepted;
  env.ing_reset(false);
  const uint64_t release_cycle = env.ing_cycle;
  env.run_until([&] { return env.ing_cycle > release_cycle; }, 100);
  env.check(accepted == before, "beat offered in the first ingress cycle after the reset is not accepted");
  env.check(env.run_until([&] { return accepted > before; }, 2000), "the offered beat is accepted after the handshake");
  b.wait_frames(600000);
  env.check((b.reg(PRS_ERR_LAST_MINOR) & PRS_ERR_REASON_MASK) == PRS_RSN_INGRESS_RESET, "ERR_LAST_MINOR INGRESS_RESET");
  b.check_src_ready("ingress reset");

  // core reset alone in the middle of a frame, with bursts in flight
  b.push_good(0, setup, simple_scene(104), "frame before the core reset");
  FrameSamples lost = make_frame(setup.profile, simple_scene(105));
  push_frame(env.src, lost);
  accepted = 0;
  env.run_until([&] { return accepted >= per_frame + per_frame / 3; }, 400000);
  env.run_until([&] { return env.axi.writes_outstanding() >= 2; }, 20000);
  const unsigned writes_in_flight = env.axi.writes_outstanding() + env.axi.reads_outstanding();
  std::printf("  core reset with %u bursts outstanding\n", writes_in_flight);
  env.core_reset(true);
  low = true;
  for (unsigned k = 0; k < 40; ++k) {
    env.step_core();
    low &= !env.top->s_axis_tready && !env.top->m_axi_awvalid && !env.top->m_axi_arvalid && !env.top->m_axi_wvalid;
  }
  env.check(low, "s_axis_tready low and no AXI request during the core reset");
  env.core_reset(false);
  uint32_t id = 0;
  bool error = env.apb.read(PRS_ID, id);
  env.check(!error && id == PRS_ID_VALUE, "ID read from the first cycle after the core reset (" + std::to_string(env.apb.last_wait) +
                                              " wait states)");
  b.check_reg(PRS_CTRL, 0, "CTRL back to 0 after the core reset");
  b.check_reg(PRS_SLOT_STATE, 0, "every slot IDLE after the core reset");
  b.check_reg(PRS_FRAME_COUNT, 0, "FRAME_COUNT back to 0");
  b.forget();
  b.next_frame = 0;

  // the rest of the cut frame is discarded; configure again and run a frame
  env.check(b.host.configure() == 0, "layout registers written again");
  const uint32_t status = b.host.load_slot(0, setup);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed again (" + hex(status) + ")");
  env.run_until([&] { return env.src.queue.empty(); }, 400000);
  env.check(env.src.queue.empty(), "beats of the cut frame drained at the ingress");
  b.host.enable(true);
  b.push_good(0, setup, simple_scene(106), "first frame after the core reset");
  b.push_good(0, setup, simple_scene(107), "second frame after the core reset");
  b.wait_frames(800000);
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE counts the frames after the core reset");
  b.check_src_ready("core reset");
  env.src.on_accept = nullptr;
}

CaseRegistration framing_registration("framing", framing_case, Layout(), 8000000);
CaseRegistration resets_registration("resets", resets_case, Layout(), 4000000);

}  // namespace

}  // namespace prs_tb
