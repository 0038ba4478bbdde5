#include <algorithm>
#include <cstdio>
#include <memory>

#include "top_bench.h"

namespace prs_tb {

namespace {

// irq_frame and irq_ring as seen in every core cycle from start
struct Trace {
  uint64_t start = 0;
  std::vector<uint8_t> frame, ring;
  void arm(uint64_t cycle) {
    start = cycle;
    frame.clear();
    ring.clear();
  }
  // first cycle from `from` in which the output is high, 0 when none
  uint64_t first_high(const std::vector<uint8_t> &levels, uint64_t from) const {
    for (uint64_t k = from > start ? from - start : 0; k < levels.size(); ++k)
      if (levels[k]) return start + k;
    return 0;
  }
  uint64_t first_low(const std::vector<uint8_t> &levels, uint64_t from) const {
    for (uint64_t k = from > start ? from - start : 0; k < levels.size(); ++k)
      if (!levels[k]) return start + k;
    return 0;
  }
  unsigned lows(const std::vector<uint8_t> &levels, uint64_t from) const {
    unsigned count = 0;
    for (uint64_t k = from > start ? from - start : 0; k < levels.size(); ++k) count += !levels[k];
    return count;
  }
};

// an APB write whose access phase is in cycle `access`, or as soon after as the bus allows; `access`
// returns the cycle taken
bool write_at(Env &env, uint64_t &access, uint32_t addr, uint32_t data) {
  while (env.core_cycle + 1 < access) env.step_core();
  access = env.core_cycle + 1;
  return env.apb.write(addr, data);
}

// a frame start and 8 sample instants
std::vector<Beat> frame_stub(const SlotSetup &setup, uint64_t seed) {
  std::vector<Beat> beats = frame_beats(make_frame(setup.profile, simple_scene(seed, 2)));
  beats.resize(16);
  return beats;
}

uint32_t tail_register(uint32_t pointer, uint32_t size) {
  pointer %= 2 * size;
  return (pointer % size) | (pointer >= size ? PRS_RING_WRAP : 0);
}

// frames dropped with NO_SLOT each publish one record, whose write response the test places; IRQ_STATUS
// is written with FRAME and RING around the publication that sets them, then RING_TAIL moves one record
// around the head's move with one record unread and RING_THRESH 1
void meet_irq_clears_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  const uint32_t size = layout.ring_size;
  env.reset_all();
  b.forget();
  env.axi.cfg.valid_stall = 0.0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.check(!env.apb.write(PRS_IRQ_ENABLE, 0xF), "IRQ_ENABLE written");
  env.check(!env.apb.write(PRS_RING_THRESH, 1), "RING_THRESH 1");
  env.check(!b.host.enable(true), "CTRL.ENABLE set with no slot, so every frame is dropped with NO_SLOT");

  auto trace = std::make_shared<Trace>();
  env.core_hooks.push_back([&env, trace] {
    trace->frame.push_back(env.top->irq_frame);
    trace->ring.push_back(env.top->irq_ring);
  });

  uint64_t response = 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t) -> uint64_t {
    if (response || addr < layout.ring_base || addr >= layout.ring_base + 32ull * size) return 0;
    response = env.core_cycle + 80;
    return response;
  };
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  uint64_t seed = 1600;
  auto send = [&](const std::string &label) {
    push_beats(env.src, frame_stub(setup, seed++));
    b.expect_closed(b.next_frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT, label);
  };
  auto consume = [&] {
    env.run_core(200);
    b.service();
    env.run_core(8);
  };

  // FRAME and RING set by one publication, without a clear
  trace->arm(env.core_cycle + 1);
  response = 0;
  send("record without a clear");
  env.check(env.run_until([&] { return response != 0; }, 4000), "frame record written");
  env.run_until([&] { return env.core_cycle >= response + 60; }, 200);
  const uint64_t frame_rise = trace->first_high(trace->frame, response);
  const uint64_t ring_rise = trace->first_high(trace->ring, response);
  env.check(frame_rise && ring_rise, "irq_frame and irq_ring raised by the publication");
  if (!frame_rise || !ring_rise) return;
  // IRQ_STATUS bits are set at the edge before the outputs rise; RING_HEAD moves three edges before RING
  const int64_t frame_set = int64_t(frame_rise) - 1 - int64_t(response);
  const int64_t ring_set = int64_t(ring_rise) - 1 - int64_t(response);
  const int64_t head_moved = ring_set - 3;
  std::printf("note: after the write response, IRQ_STATUS.FRAME set at +%lld, IRQ_STATUS.RING at +%lld, so RING_HEAD "
              "at +%lld\n",
              (long long)frame_set, (long long)ring_set, (long long)head_moved);
  consume();

  // write-one-to-clear of FRAME and RING around both set edges
  unsigned frame_met = 0, ring_met = 0, frame_kept = 0, frame_cleared = 0;
  const int64_t from = std::min(frame_set, ring_set) - 3, to = std::max(frame_set, ring_set) + 2;
  for (int64_t offset = from; offset <= to; ++offset) {
    env.check(!env.top->irq_ring, "irq_ring low with every record read");
    env.apb.write(PRS_IRQ_STATUS, 0xF);
    env.run_core(4);
    env.check(!env.top->irq_frame, "irq_frame low before the next record");
    trace->arm(env.core_cycle + 1);
    response = 0;
    send("record with IRQ_STATUS written at +" + std::to_string(offset));
    if (!env.run_until([&] { return response != 0; }, 4000)) {
      env.check(false, "frame record written");
      break;
    }
    uint64_t access = uint64_t(int64_t(response) + offset - 1);
    const uint64_t planned = access;
    write_at(env, access, PRS_IRQ_STATUS, PRS_IRQ_FRAME | PRS_IRQ_RING);
    env.check(access == planned, "IRQ_STATUS write placed at +" + std::to_string(offset));
    env.run_until([&] { return env.core_cycle >= response + 60; }, 200);
    const uint64_t rise = trace->first_high(trace->frame, response);
    const uint64_t ring_high = trace->first_high(trace->ring, response);
    if (!rise || !ring_high) {
      env.check(false, "irq_frame and irq_ring raised by the publication at +" + std::to_string(offset));
      continue;
    }
    // the write acts at the end of its access phase; a set in the next edge survives it
    const uint64_t set_edge = rise - 1, ring_edge = ring_high - 1;
    const bool stays = set_edge >= access + 1;
    frame_met += set_edge == access + 1;
    ring_met += ring_edge == access + 1;
    frame_kept += stays;
    frame_cleared += !stays;
    const uint32_t status = b.reg(PRS_IRQ_STATUS);
    env.check(bool(status & PRS_IRQ_FRAME) == stays && bool(env.top->irq_frame) == stays,
              "IRQ_STATUS.FRAME written in access phase " + std::to_string(access) + ", set at edge " +
                  std::to_string(set_edge) + ": " + (stays ? "stays set" : "cleared") + " (IRQ_STATUS " + hex(status) +
                  ", irq_frame " + std::to_string(env.top->irq_frame) + ")");
    env.check((status & PRS_IRQ_RING) && env.top->irq_ring && !trace->first_low(trace->ring, ring_high),
              "IRQ_STATUS.RING written in access phase " + std::to_string(access) + ", set at edge " +
                  std::to_string(ring_edge) + ": stays set and irq_ring never falls (IRQ_STATUS " + hex(status) + ")");
    consume();
  }
  env.check(frame_met > 0 && frame_kept > 0 && frame_cleared > 0,
            "FRAME: the clear met the set in one cycle (" + std::to_string(frame_met) + "), came before it (" +
                std::to_string(frame_kept) + ") and after it (" + std::to_string(frame_cleared) + ")");
  env.check(ring_met > 0, "RING: a write of the bit met its set");

  // RING_TAIL moved one record around the head's move, one record unread before and after
  unsigned dipped = 0, level = 0;
  for (int64_t offset = head_moved - 4; offset <= head_moved + 2; ++offset) {
    send("record read ahead of its neighbour");
    env.run_until([&] { return env.top->irq_ring != 0; }, 4000);
    env.run_core(8);
    env.check(env.top->irq_ring, "irq_ring high with one record unread");
    trace->arm(env.core_cycle + 1);
    response = 0;
    send("record published beside a RING_TAIL write at +" + std::to_string(offset));
    if (!env.run_until([&] { return response != 0; }, 4000)) {
      env.check(false, "frame record written");
      break;
    }
    const uint32_t tail = tail_register(b.host.ring_tail() + 1, size);
    uint64_t access = uint64_t(int64_t(response) + offset - 1);
    const uint64_t planned = access;
    write_at(env, access, PRS_RING_TAIL, tail);
    env.check(access == planned, "RING_TAIL write placed at +" + std::to_string(offset));
    env.run_until([&] { return env.core_cycle >= response + 60; }, 200);
    // the tail shows at access + 1 and the head at response + head_moved; irq_ring follows four edges later
    const uint64_t tail_shown = access + 1, head_shown = uint64_t(int64_t(response) + head_moved);
    const unsigned want = head_shown > tail_shown ? unsigned(head_shown - tail_shown) : 0;
    const unsigned seen = trace->lows(trace->ring, 0);
    const uint64_t fell = trace->first_low(trace->ring, 0);
    const bool placed = want == 0 ? seen == 0 : seen == want && fell == tail_shown + 4;
    dipped += want > 0;
    level += want == 0;
    env.check(placed, "RING_TAIL shown at " + std::to_string(tail_shown) + ", RING_HEAD at " + std::to_string(head_shown) +
                          ": irq_ring low for " + std::to_string(want) + " cycles" + (want ? " from " + std::to_string(tail_shown + 4) : "") +
                          " (seen " + std::to_string(seen) + (seen ? " from " + std::to_string(fell) : "") + ")");
    env.check(env.top->irq_ring && (b.reg(PRS_IRQ_STATUS) & PRS_IRQ_RING), "one record unread, RING set");
    consume();
  }
  env.check(dipped > 0 && level > 0, "the tail moved ahead of the head (" + std::to_string(dipped) + ") and with or after it (" +
                                         std::to_string(level) + ")");
  b.wait_frames(4000, 200);
  env.core_hooks.clear();
  env.axi.write_due = nullptr;
  b.check_reg(PRS_FRAMES_DROPPED, b.next_frame, "FRAMES_DROPPED counts every frame");
  b.check_src_ready("irq clears");
}

CaseRegistration meet_irq_clears_registration("meet_irq_clears", meet_irq_clears_case, Layout(), 200000);

}  // namespace

}  // namespace prs_tb
