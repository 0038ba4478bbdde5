#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

namespace {

constexpr uint32_t kInjectRing = PRS_ECC_ARM | PRS_ECC_DOUBLE | PRS_ECC_INJECT_INST(2) | PRS_RAM_AXI_WBUF;
constexpr uint64_t kHeld = 1ull << 40;

// Writes of one frame record as the memory sees them. Write k is answered with SLVERR when bit k of
// fail is set, and its response is held until released when bit k of hold is set.
struct RecordWatch {
  Bench &b;
  uint16_t frame = 0;
  uint64_t addr = 0;
  unsigned fail = 0;
  unsigned hold = 0;
  unsigned addressed = 0;
  unsigned landed = 0;
  bool held = false;
  std::vector<uint32_t> word0;
  std::vector<uint32_t> word1;
  unsigned ring_writes = 0;

  explicit RecordWatch(Bench &bench) : b(bench) {}

  void attach() {
    Env &env = b.env;
    env.axi.write_error = [this](uint64_t a, unsigned, uint32_t user) -> uint8_t {
      if (uint16_t(user) != frame) return 0;
      const Layout &l = b.host.layout;
      if (a >= l.ring_base && a < l.ring_base + uint64_t(l.ring_size) * 32) ring_writes++;
      if (a != addr) return 0;
      const unsigned k = addressed++;
      return ((fail >> k) & 1) ? 2 : 0;
    };
    env.axi.write_due = [this](uint64_t a, unsigned, uint32_t user, uint64_t) -> uint64_t {
      if (uint16_t(user) != frame || a != addr) return 0;
      const unsigned k = landed++;
      word0.push_back(b.env.mem.read32(a));
      word1.push_back(b.env.mem.read32(a + 4));
      if (!((hold >> k) & 1)) return 0;
      held = true;
      return kHeld;
    };
  }

  void release() {
    b.env.check(b.env.axi.repin_write(addr, b.env.core_cycle + 2), "held frame record response released");
    held = false;
  }

  void detach() {
    b.env.axi.write_error = nullptr;
    b.env.axi.write_due = nullptr;
  }

  void print(const std::string &label) const {
    std::printf("  %s: %u ring writes of the frame, %u writes of its record:", label.c_str(), ring_writes, landed);
    for (size_t k = 0; k < word0.size(); ++k) std::printf(" [%08x %08x]", word0[k], word1[k]);
    std::printf("\n");
  }
};

struct Counts {
  uint32_t uncorr, axi_errors, aborted, done;
};

Counts counts(Bench &b) {
  return {b.reg(PRS_ECC_UNCORR_COUNT), b.reg(PRS_AXI_ERRORS), b.reg(PRS_FRAMES_ABORTED), b.reg(PRS_FRAMES_DONE)};
}

uint64_t record_address(Bench &b) {
  const uint32_t head = b.reg(PRS_RING_HEAD);
  return b.host.layout.ring_base + 32ull * (head & PRS_RING_INDEX_MASK);
}

void arm_ring_injection(Bench &b) {
  b.env.apb.write(PRS_ECC_INJECT, kInjectRing);
  b.env.run_core(4);
}

// The first write of the frame record is answered SLVERR and its response held. While it is held a
// double-bit error is armed in the write buffer of the ring port, so the record written again is read
// uncorrectable. The frame must be recorded aborted with AXI_RESP from a third write, and with fail = 3
// the second write is also answered SLVERR.
void slverr_then_poison(Bench &b, const SlotSetup &setup, const Scene &scene, unsigned fail) {
  Env &env = b.env;
  const std::string label = fail == 1 ? "SLVERR on the first record write, poison on the second"
                                      : "SLVERR on the first record write, SLVERR and poison on the second";
  const Counts before = counts(b);
  RecordWatch watch(b);
  watch.frame = b.next_frame;
  watch.addr = record_address(b);
  watch.fail = fail;
  watch.hold = 1;
  watch.attach();
  push_frame(env.src, make_frame(setup.profile, scene));
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_AXI_RESP, label);
  const bool held = env.run_until([&] { return watch.held; }, 400000);
  env.check(held, label + ": first record write held");
  if (!held) {
    watch.detach();
    return;
  }
  arm_ring_injection(b);
  env.run_core(200);
  env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, label + ": injection still armed while the response is held");
  watch.release();
  env.check(b.wait_frames(200000), label + ": frame recorded");
  env.run_core(100);
  watch.detach();
  watch.print(label);
  const Counts after = counts(b);
  env.check(watch.landed == 3, label + ": record written three times (" + std::to_string(watch.landed) + ")");
  env.check(after.uncorr - before.uncorr == 1,
            label + ": ECC_UNCORR_COUNT stepped once (" + std::to_string(after.uncorr - before.uncorr) + ")");
  const unsigned slverrs = fail == 1 ? 1 : 2;
  env.check(after.axi_errors - before.axi_errors == slverrs,
            label + ": AXI_ERRORS stepped " + std::to_string(after.axi_errors - before.axi_errors));
  env.check(after.aborted - before.aborted == 1 && after.done == before.done, label + ": frame counted aborted");
}

// The frame record is the first ring write of a frame without detections, and a double-bit error is
// armed before the frame, so its first write is poisoned. With poison_twice the error is armed again
// while that response is held, so the second write is poisoned as well. With slverr the first write is
// also answered SLVERR. The reason is ECC_DATA, the first abort of the frame.
void poison_first(Bench &b, unsigned slot, const SlotSetup &setup, const Scene &scene, bool slverr,
                  bool poison_twice) {
  Env &env = b.env;
  std::string label = "poison on the first record write";
  if (slverr) label += " answered SLVERR";
  if (poison_twice) label += ", poison again on the second";
  const Counts before = counts(b);
  RecordWatch watch(b);
  watch.frame = b.next_frame;
  watch.addr = record_address(b);
  watch.fail = slverr ? 1 : 0;
  watch.hold = poison_twice ? 1 : 0;
  arm_ring_injection(b);
  watch.attach();
  push_frame(env.src, make_frame(setup.profile, scene));
  b.expect_closed(b.next_frame++, slot, prs::kAborted, PRS_RSN_ECC_DATA, label);
  if (poison_twice) {
    const bool held = env.run_until([&] { return watch.held; }, 400000);
    env.check(held, label + ": first record write held");
    if (held) {
      arm_ring_injection(b);
      env.run_core(200);
      watch.release();
    }
  }
  env.check(b.wait_frames(400000), label + ": frame recorded");
  env.run_core(100);
  watch.detach();
  watch.print(label);
  const Counts after = counts(b);
  const unsigned writes = poison_twice ? 3 : 2;
  env.check(watch.ring_writes == watch.landed, label + ": only the frame record is written");
  env.check(watch.landed == writes, label + ": record written " + std::to_string(writes) + " times (" +
                                        std::to_string(watch.landed) + ")");
  env.check(after.uncorr - before.uncorr == (poison_twice ? 2u : 1u),
            label + ": ECC_UNCORR_COUNT stepped " + std::to_string(after.uncorr - before.uncorr));
  env.check(after.axi_errors - before.axi_errors == (slverr ? 1u : 0u),
            label + ": AXI_ERRORS stepped " + std::to_string(after.axi_errors - before.axi_errors));
  env.check(after.aborted - before.aborted == 1 && after.done == before.done, label + ": frame counted aborted");
}

void ring_poison_case(Bench &b) {
  Env &env = b.env;
  env.axi.cfg.ready_stall = 0;
  env.axi.cfg.valid_stall = 0;
  env.axi.cfg.reorder = false;
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(profile, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const Scene targets = simple_scene(480, 3);
  const Scene empty = simple_scene(481, 0);
  const bool all = case_option("all", 0) != 0;

  // The reference frames run with --opt all=1 only. Each poisoned frame without detections still checks
  // that its record is its only ring write.
  if (all) {
    b.push_good(0, setup, targets, "reference frame with targets");
    env.check(b.wait_frames(400000), "reference frame recorded");
  }
  slverr_then_poison(b, setup, targets, 1);
  slverr_then_poison(b, setup, targets, 3);

  // a threshold that no cell of a scene without targets reaches, so the frame record is the only ring write
  prs::Profile quiet = small_profile(7);
  quiet.alpha = 200 * 256;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(quiet, b.host.layout.steer(1)));
  const SlotSetup &silent = setups.back();
  const uint32_t status = b.host.load_slot(1, silent);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "quiet slot armed (" + hex(status) + ")");
  bool no_detections = true;
  if (all) {
    RecordWatch reference(b);
    reference.frame = b.next_frame;
    reference.addr = record_address(b);
    reference.attach();
    b.push_good(1, silent, empty, "reference frame without detections");
    env.check(b.wait_frames(400000), "reference frame without detections recorded");
    reference.detach();
    reference.print("reference frame without detections");
    no_detections = reference.ring_writes == 1;
    env.check(no_detections, "frame without detections writes only its frame record");
  }
  if (no_detections) {
    poison_first(b, 1, silent, empty, false, false);
    poison_first(b, 1, silent, empty, true, false);
    poison_first(b, 1, silent, empty, false, true);
  }

  b.push_good(1, silent, empty, "good frame after the poisoned record writes");
  env.check(b.wait_frames(400000), "good frame after the poisoned record writes recorded");
  b.check_src_ready("ring poison");
}

}  // namespace

CaseRegistration ring_poison_registration("ring_poison", ring_poison_case, Layout(), 3000000);

}  // namespace prs_tb
