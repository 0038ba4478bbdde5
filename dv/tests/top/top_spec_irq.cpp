#include <cstdio>
#include <memory>

#include "top_bench.h"

namespace prs_tb {

namespace {

// first cycle of the trial in which each output is seen high
struct Levels {
  uint64_t response = 0;
  uint64_t frame = 0, ring = 0;
};

std::string signed_text(int64_t value) { return (value >= 0 ? "+" : "") + std::to_string(value); }

// the hook and the response pin refer to the case's locals, so they go when it returns
struct Restore {
  Env &env;
  ~Restore() {
    env.core_hooks.clear();
    env.axi.write_due = nullptr;
  }
};

// Every frame is dropped with NO_SLOT and publishes one record, whose write response is pinned 80 cycles
// after its data, so the publication falls on the same cycle of every trial. Each trial reads one register
// in one access phase relative to that response. RING_HEAD gives the cycle H in which the head first shows.
// IRQ_STATUS.FRAME and the FRAMES_DROPPED step must read from H + 1, IRQ_STATUS.RING (RING_THRESH 1, tail
// not moved) from H + 3, and the outputs follow one cycle later.
void spec_irq_head_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  env.reset_all();
  b.forget();
  b.next_frame = 0;
  env.axi.cfg.valid_stall = 0.0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.check(!env.apb.write(PRS_IRQ_ENABLE, 0xF), "IRQ_ENABLE written");
  env.check(!env.apb.write(PRS_RING_THRESH, 1), "RING_THRESH 1");
  env.check(!b.host.enable(true), "CTRL.ENABLE set with no slot");

  auto levels = std::make_shared<Levels>();
  uint64_t &response = levels->response;
  Restore restore{env};
  env.core_hooks.push_back([&env, levels] {
    if (!levels->response) return;
    if (env.top->irq_frame && !levels->frame) levels->frame = env.core_cycle;
    if (env.top->irq_ring && !levels->ring) levels->ring = env.core_cycle;
  });
  bool pin = false;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t) -> uint64_t {
    if (!pin || response || addr < layout.ring_base || addr >= layout.ring_base + 32ull * layout.ring_size) return 0;
    response = env.core_cycle + 80;
    return response;
  };
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  uint64_t seed = 2700;

  // one trial: the register read at access phase response + offset, or no read when addr is 0
  auto trial = [&](uint32_t addr, int offset, uint32_t &value) -> bool {
    b.service();
    env.run_core(8);
    env.apb.write(PRS_IRQ_STATUS, 0xF);
    env.run_core(6);
    env.check(!env.top->irq_frame && !env.top->irq_ring, "irq_frame and irq_ring low with every record read");
    *levels = Levels();
    pin = true;
    std::vector<Beat> beats = frame_beats(make_frame(setup.profile, simple_scene(seed++, 2)));
    beats.resize(16);
    push_beats(env.src, beats);
    b.expect_closed(b.next_frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT, "record of a timing trial");
    if (!env.run_until([&] { return response != 0; }, 4000)) {
      env.check(false, "frame record written");
      return false;
    }
    pin = false;
    bool placed = true;
    if (addr) {
      const uint64_t access = uint64_t(int64_t(response) + offset);
      while (env.core_cycle + 1 < access) env.step_core();
      placed = env.core_cycle + 1 == access;
      env.apb.read(addr, value);
    }
    env.run_until([&] { return env.core_cycle >= response + 60; }, 200);
    env.check(placed, "read placed at response " + signed_text(offset));
    env.check(levels->frame && levels->ring, "irq_frame and irq_ring raised by the publication");
    return placed && levels->frame && levels->ring;
  };

  uint32_t unused = 0;
  if (!trial(0, 0, unused)) return;
  const int64_t frame_rise = int64_t(levels->frame) - int64_t(response);
  const int64_t ring_rise = int64_t(levels->ring) - int64_t(response);
  std::printf("  irq_frame rises %lld and irq_ring %lld cycles after the pinned response\n", (long long)frame_rise,
              (long long)ring_rise);

  // register reads around the publication
  const uint32_t dropped_before = b.reg(PRS_FRAMES_DROPPED);
  struct Read {
    int offset;
    uint32_t head, irq, dropped_step;
  };
  std::vector<Read> reads;
  unsigned drifted = 0;
  for (int offset = int(frame_rise) - 7; offset <= int(frame_rise) + 4; ++offset) {
    Read r{offset, 0, 0, 0};
    const uint32_t head_before = b.reg(PRS_RING_HEAD);
    bool ok = trial(PRS_RING_HEAD, offset, r.head);
    r.head = r.head != head_before;
    drifted += ok && int64_t(levels->frame) - int64_t(response) != frame_rise;
    ok &= trial(PRS_IRQ_STATUS, offset, r.irq);
    drifted += ok && int64_t(levels->frame) - int64_t(response) != frame_rise;
    const uint32_t dropped = b.reg(PRS_FRAMES_DROPPED);
    ok &= trial(PRS_FRAMES_DROPPED, offset, r.dropped_step);
    r.dropped_step = r.dropped_step != dropped;
    drifted += ok && int64_t(levels->frame) - int64_t(response) != frame_rise;
    if (!ok) return;
    reads.push_back(r);
  }
  env.check(drifted == 0, "irq_frame rose at the same offset from the pinned response in every trial (" +
                              std::to_string(drifted) + " differ)");

  // H is the first offset at which RING_HEAD shows the new head
  int head = 1 << 20;
  for (const Read &r : reads)
    if (r.head && r.offset < head) head = r.offset;
  env.check(head != (1 << 20), "RING_HEAD moved within the sweep");
  if (head == (1 << 20)) return;
  std::printf("  RING_HEAD shows the new head %d cycles after the pinned response\n", head);
  for (const Read &r : reads) {
    const std::string at = "read at H " + signed_text(r.offset - head);
    env.check(bool(r.head) == (r.offset >= head), at + ": RING_HEAD " + (r.offset >= head ? "moved" : "not moved"));
    env.check(bool(r.irq & PRS_IRQ_FRAME) == (r.offset >= head + 1),
              at + ": IRQ_STATUS.FRAME reads " + (r.offset >= head + 1 ? "1" : "0") + " (" + hex(r.irq) + ")");
    env.check(bool(r.irq & PRS_IRQ_RING) == (r.offset >= head + 3),
              at + ": IRQ_STATUS.RING reads " + (r.offset >= head + 3 ? "1" : "0") + " (" + hex(r.irq) + ")");
    env.check(bool(r.dropped_step) == (r.offset >= head + 1),
              at + ": FRAMES_DROPPED " + (r.offset >= head + 1 ? "stepped" : "not stepped"));
  }
  env.check(frame_rise == head + 2, "irq_frame rises at H + 2 (seen H " + signed_text(frame_rise - head) + ")");
  env.check(ring_rise == head + 4, "irq_ring rises at H + 4 (seen H " + signed_text(ring_rise - head) + ")");

  b.wait_frames(4000, 200);
  b.check_reg(PRS_FRAMES_DROPPED, dropped_before + 3 * unsigned(reads.size()), "FRAMES_DROPPED counts every trial");
  b.check_src_ready("irq head");
}

CaseRegistration spec_irq_head_registration("spec_irq_head", spec_irq_head_case, Layout(), 200000);

}  // namespace

}  // namespace prs_tb
