#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

void send_stub(Bench &b, const SlotSetup &setup, uint64_t seed, const std::string &label) {
  std::vector<Beat> beats = frame_beats(make_frame(setup.profile, simple_scene(seed, 2)));
  beats.resize(16);
  push_beats(b.env.src, beats);
  b.expect_closed(b.next_frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT, label);
}

struct Rewrite {
  uint32_t addr;
  uint32_t value;
};

// COMMIT_CRC and COMMIT_FRAME as the COMMIT access phase sees them, then rewritten in the next access
// phases; the outcome must follow the values of the COMMIT access phase
uint32_t commit_then_rewrite(Bench &b, const SlotSetup &setup, uint32_t seal, uint32_t frame_word,
                             const std::vector<Rewrite> &rewrites, const std::string &who) {
  Env &env = b.env;
  prs::CommitRequest request;
  request.seal = seal;
  request.at_frame = (frame_word & PRS_COMMIT_AT_FRAME) != 0;
  request.frame = uint16_t(frame_word & PRS_COMMIT_FRAME_MASK);
  request.next_frame = b.next_frame;
  request.half_size = b.host.layout.half_size;
  const unsigned want = prs::commit_check(setup.image, request, setup.steer);

  env.apb.write(PRS_COMMIT_CRC, seal);
  env.apb.write(PRS_COMMIT_FRAME, frame_word);
  const uint64_t access = env.core_cycle + 1;
  env.apb.write(PRS_COMMIT, 0);
  uint64_t gap = 2;
  for (const Rewrite &r : rewrites) {
    env.check(env.core_cycle + 1 == access + gap, who + ": rewrite in access phase " + std::to_string(gap) +
                                                      " cycles after COMMIT");
    env.apb.write(r.addr, r.value);
    gap += 2;
  }
  const uint32_t status = b.host.wait_commit();
  const unsigned result = status & PRS_CS_RESULT_MASK;
  const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
  if (want == 0)
    env.check(result == PRS_CS_ARMED, who + ": armed (COMMIT_STATUS " + hex(status) + ")");
  else
    env.check(result == PRS_CS_REJECTED && reason == want,
              who + ": rejected with " + reason_name(want) + " (COMMIT_STATUS " + hex(status) + ")");
  return status;
}

void spec_commit_capture_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  env.reset_all();
  b.forget();
  b.next_frame = 0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set with no slot");
  b.full = true;
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  b.host.place_steer(setup);
  env.check(b.host.write_image(0, setup.image) == 0, "slot 0 image written");
  uint64_t seed = 2900;
  send_stub(b, setup, seed++, "frame 0");
  send_stub(b, setup, seed++, "frame 1");
  env.run_core(300);
  b.service();
  env.check(((b.reg(PRS_STATUS) >> PRS_STATUS_NEXT_FRAME_SHIFT) & 0xFFFF) == b.next_frame,
            "STATUS next frame " + std::to_string(b.next_frame));

  // a bad seal, corrected in the next access phase
  commit_then_rewrite(b, setup, setup.seal ^ 0x80u, 0, {{PRS_COMMIT_CRC, setup.seal}}, "bad seal, then the good one");

  // a passed frame number with AT_FRAME, then COMMIT_FRAME without it
  commit_then_rewrite(b, setup, setup.seal, PRS_COMMIT_AT_FRAME | 0u, {{PRS_COMMIT_FRAME, 0}},
                      "AT_FRAME frame 0 after frame 1 started, then COMMIT_FRAME cleared");

  // the good seal for two frames ahead, then COMMIT_FRAME cleared and a bad seal written
  const uint16_t target = uint16_t(b.next_frame + 2);
  const uint32_t status = commit_then_rewrite(
      b, setup, setup.seal, PRS_COMMIT_AT_FRAME | target,
      {{PRS_COMMIT_FRAME, 0}, {PRS_COMMIT_CRC, setup.seal ^ 0x80u}},
      "AT_FRAME frame " + std::to_string(target) + ", then COMMIT_FRAME cleared and the seal spoilt");
  if ((status & PRS_CS_RESULT_MASK) != PRS_CS_ARMED) return;

  // the frames before the target keep running without a slot; the target takes slot 0
  send_stub(b, setup, seed++, "frame before the target, dropped");
  send_stub(b, setup, seed++, "frame before the target, dropped");
  const uint16_t first = b.push_good(0, setup, simple_scene(seed++), "target frame");
  env.check(first == target, "target frame numbered " + std::to_string(target));
  b.wait_frames(300000);
  const uint32_t active = b.reg(PRS_COMMIT_STATUS);
  env.check((active & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (active & PRS_CS_FRAME_VALID) &&
                (active >> PRS_CS_FRAME_SHIFT) == target,
            "COMMIT_STATUS active from frame " + std::to_string(target) + " (" + hex(active) + ")");
  b.check_reg(PRS_FRAMES_DROPPED, 4, "FRAMES_DROPPED, the four frames without a slot");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE, the target frame");
  b.check_src_ready("commit capture");
}

CaseRegistration spec_commit_capture_registration("spec_commit_capture", spec_commit_capture_case, Layout(), 200000);

}  // namespace

}  // namespace prs_tb
