#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

// the Doppler write-back burst that ends at the end of the range-Doppler cube of either half
bool last_doppler_write(const Bench &b, const prs::Profile &p, uint64_t addr, unsigned beats) {
  const uint64_t end = p.rd_base + uint64_t(p.R) * p.N_d * p.C * 4;
  for (int half = 0; half < 2; ++half)
    if (addr + 32ull * beats == b.host.layout.half[half] + end) return true;
  return false;
}

bool in_ring(const Bench &b, uint64_t addr) {
  const Layout &l = b.host.layout;
  return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
}

void clear_hooks(Env &env) {
  env.axi.write_error = nullptr;
  env.axi.write_due = nullptr;
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
}

void idle(Bench &b) {
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0; }, 100000);
}

// the last Doppler write of a frame is answered with SLVERR long after the frame record was
// written; the frame is recorded aborted and the next one is exact
void late_axi_error_case(Bench &b) {
  Env &env = b.env;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &derived = setup.profile;

  constexpr uint64_t delay = 20000;
  const uint16_t victim = b.next_frame;
  bool chosen = false;
  uint64_t record_addr_cycle = 0, error_cycle = 0;
  env.axi.write_error = [&](uint64_t addr, unsigned beats, uint32_t user) -> uint8_t {
    if (uint16_t(user) != victim || chosen || !last_doppler_write(b, derived, addr, beats)) return 0;
    chosen = true;
    return 2;
  };
  env.axi.write_due = [&](uint64_t addr, unsigned beats, uint32_t user, uint64_t due) -> uint64_t {
    if (uint16_t(user) == victim && last_doppler_write(b, derived, addr, beats)) return due + delay;
    return 0;
  };
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (uint16_t(user) == victim && in_ring(b, addr) && !record_addr_cycle) record_addr_cycle = env.core_cycle;
  };
  env.axi.on_write_resp = [&](uint64_t, unsigned, uint32_t user, uint8_t resp) {
    if (uint16_t(user) == victim && resp && !error_cycle) error_cycle = env.core_cycle;
  };

  push_frame(env.src, make_frame(derived, simple_scene(401, 3)));
  b.next_frame++;
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame whose last Doppler write fails late");
  b.push_good(0, setup, simple_scene(402, 3), "frame after the late error");
  b.wait_frames(200000);
  clear_hooks(env);

  env.check(chosen, "last Doppler write of frame " + std::to_string(victim) + " answered with SLVERR");
  env.check(record_addr_cycle != 0 && error_cycle > record_addr_cycle,
            "error response at cycle " + std::to_string(error_cycle) + " after the first ring write at cycle " +
                std::to_string(record_addr_cycle));
  const uint32_t last = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((last & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (last >> PRS_ERR_FRAME_SHIFT) == victim,
            "ERR_LAST_MAJOR AXI_RESP of frame " + std::to_string(victim) + " (" + hex(last) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE");
}

// The last Doppler write of a frame fails in the cycles around the response to its frame record
// write, one frame per offset. The abort then reaches prs_seq close to the cycle in which the
// frame would be closed, and every such frame must be recorded aborted.
void abort_at_close_case(Bench &b) {
  Env &env = b.env;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &derived = setup.profile;

  constexpr uint64_t delay = 6000;
  const int offsets[] = {1, 3, 5};
  for (const int offset : offsets) {
    const uint16_t victim = b.next_frame;
    bool chosen = false, pinned = false;
    uint64_t error_due = 0, record_due = 0;
    env.axi.write_error = [&](uint64_t addr, unsigned beats, uint32_t user) -> uint8_t {
      if (uint16_t(user) != victim || chosen || !last_doppler_write(b, derived, addr, beats)) return 0;
      chosen = true;
      return 2;
    };
    env.axi.write_due = [&](uint64_t addr, unsigned beats, uint32_t user, uint64_t due) -> uint64_t {
      if (uint16_t(user) != victim) return 0;
      if (last_doppler_write(b, derived, addr, beats)) {
        error_due = due + delay;
        return error_due;
      }
      // the frame record is the one-beat ring write whose type is 0xF1, answered at the offset
      if (!pinned && in_ring(b, addr) && beats == 1 && (env.mem.read32(addr) & 0xFF) == 0xF1) {
        pinned = true;
        if (error_due && int64_t(error_due) + offset > int64_t(env.core_cycle)) {
          record_due = uint64_t(int64_t(error_due) + offset);
          return record_due;
        }
      }
      return 0;
    };

    push_frame(env.src, make_frame(derived, simple_scene(410 + offset, 3)));
    b.next_frame++;
    const std::string label = "frame whose Doppler write fails " + std::to_string(offset) + " cycles before its record answer";
    b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP, label);
    b.wait_frames(120000);
    clear_hooks(env);
    env.check(chosen && record_due != 0,
              label + ": error due at cycle " + std::to_string(error_due) + ", frame record answer pinned at cycle " +
                  std::to_string(record_due));
  }

  b.push_good(0, setup, simple_scene(419, 3), "frame after the failed writes");
  b.wait_frames(120000);
  b.check_reg(PRS_FRAMES_ABORTED, 3, "FRAMES_ABORTED");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE");
}

// RING_SIZE, RING_LO and RING_HI written with their own values once idle; head, tail, the unread
// count and irq_ring restart at 0, and the next frame record is written at index 0
void ring_same_settings_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  b.push_good(0, setup, simple_scene(21), "frame before the ring restart");
  env.check(b.wait_frames(400000), "first frame recorded");
  idle(b);

  const uint32_t head = b.reg(PRS_RING_HEAD);
  env.check(head != 0 && b.reg(PRS_RING_TAIL) == head, "records read up to head " + hex(head));
  env.check(b.host.enable(false) == 0, "CTRL.ENABLE cleared");
  env.check(!env.apb.write(PRS_RING_THRESH, 1), "RING_THRESH 1");
  bool irq_ring = false;
  env.core_hooks.push_back([&] { irq_ring |= env.top->irq_ring != 0; });

  const uint32_t size = b.reg(PRS_RING_SIZE);
  const uint32_t low = b.reg(PRS_RING_LO);
  const uint32_t high = b.reg(PRS_RING_HI);
  env.check(!env.apb.write(PRS_RING_SIZE, size), "RING_SIZE written unchanged (" + hex(size) + ")");
  env.check(!env.apb.write(PRS_RING_LO, low), "RING_LO written unchanged (" + hex(low) + ")");
  env.check(!env.apb.write(PRS_RING_HI, high), "RING_HI written unchanged (" + hex(high) + ")");
  env.run_core(40);
  const uint32_t head_after = b.reg(PRS_RING_HEAD);
  const uint32_t tail_after = b.reg(PRS_RING_TAIL);
  env.run_core(40);
  env.core_hooks.pop_back();
  env.check(head_after == 0 && tail_after == 0,
            "RING_HEAD and RING_TAIL read 0 after the restart (" + hex(head_after) + ", " + hex(tail_after) + ")");
  env.check(!irq_ring, "irq_ring stays low through the restart");

  b.host.ring_restarted();
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set again");
  b.push_good(0, setup, simple_scene(22), "frame after the ring restart");
  env.check(b.wait_frames(400000), "second frame recorded");
  env.check((b.reg(PRS_RING_HEAD) & PRS_RING_INDEX_MASK) != 0 && b.reg(PRS_RING_TAIL) == b.reg(PRS_RING_HEAD),
            "second frame written from index 0 and read up to the head (" + hex(b.reg(PRS_RING_HEAD)) + ")");
}

}  // namespace

CaseRegistration late_axi_error_registration("late_axi_error", late_axi_error_case, Layout(), 400000);
CaseRegistration abort_at_close_registration("abort_at_close", abort_at_close_case, Layout(), 400000);
CaseRegistration ring_same_settings_registration("ring_same_settings", ring_same_settings_case, Layout(), 400000);

}  // namespace prs_tb
