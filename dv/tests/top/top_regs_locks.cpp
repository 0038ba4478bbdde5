#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct Setting {
  uint32_t addr;
  uint32_t value;
  const char *name;
};

const Setting settings[] = {
    {PRS_CUBE0_LO, 0x7F000000u, "CUBE0_LO"}, {PRS_CUBE1_HI, 0x3u, "CUBE1_HI"},     {PRS_HALF_SIZE, 0x00001000u, "HALF_SIZE"},
    {PRS_RING_LO, 0x7E000000u, "RING_LO"},   {PRS_RING_HI, 0x3u, "RING_HI"},       {PRS_RING_SIZE, 128u, "RING_SIZE"},
};

void try_locked(Bench &b, const std::string &phase) {
  for (const Setting &s : settings) {
    const uint32_t before = b.reg(s.addr);
    const bool error = b.env.apb.write(s.addr, s.value);
    const uint32_t after = b.reg(s.addr);
    b.env.check(error && after == before, std::string(s.name) + " " + phase + ": PSLVERR and no change (" + hex(before) +
                                              " -> " + hex(after) + ")");
  }
}

// ring and cube settings written while a frame is captured and processed after ENABLE was cleared,
// then a ring restart once idle with the old head equal to the tail
void regs_locks_case(Bench &b) {
  const SlotSetup setup = prepare_slot(small_profile(7), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  b.push_good(0, setup, simple_scene(11), "first frame");
  b.env.check(b.wait_frames(400000), "first frame recorded");

  b.push_good(0, setup, simple_scene(12), "frame drained with ENABLE clear");
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & PRS_STATUS_CAPTURE) != 0; }, 100000);
  b.env.check(b.host.enable(false) == 0, "CTRL.ENABLE cleared during the capture");
  uint32_t status = b.reg(PRS_STATUS);
  b.env.check((status & PRS_STATUS_CAPTURE) != 0, "frame still captured (" + hex(status) + ")");
  try_locked(b, "during the capture");
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & PRS_STATUS_CAPTURE) == 0; }, 400000);
  status = b.reg(PRS_STATUS);
  b.env.check((status & PRS_STATUS_PROCESS) != 0, "frame still processed (" + hex(status) + ")");
  try_locked(b, "during processing");
  b.env.check(b.wait_frames(400000), "frame recorded in the old ring with the old halves");
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0; }, 100000);

  // every record read, so the unread count is 0 and a threshold of 1 keeps irq_ring low
  const uint32_t head = b.reg(PRS_RING_HEAD);
  b.env.check(head != 0 && b.reg(PRS_RING_TAIL) == head, "records read up to head " + hex(head));
  b.env.check(!b.env.apb.write(PRS_RING_THRESH, 1), "RING_THRESH 1");
  bool irq_ring = false;
  b.env.core_hooks.push_back([&] { irq_ring |= b.env.top->irq_ring != 0; });
  b.env.run_core(20);
  b.env.check(!irq_ring, "irq_ring low before the restart");
  b.env.check(!b.env.apb.write(PRS_RING_SIZE, 128), "RING_SIZE written once idle");
  const uint32_t head_after = b.reg(PRS_RING_HEAD);
  const uint32_t tail_after = b.reg(PRS_RING_TAIL);
  b.env.run_core(40);
  b.env.core_hooks.pop_back();
  b.env.check(head_after == 0 && tail_after == 0,
              "RING_HEAD and RING_TAIL read 0 right after the restart (" + hex(head_after) + ", " + hex(tail_after) + ")");
  b.env.check(!irq_ring, "irq_ring stays low through the restart");
  b.env.check(b.reg(PRS_RING_HEAD) == 0, "RING_HEAD 0 once prs_post has restarted");
}

}  // namespace

CaseRegistration regs_locks_registration("regs_locks", regs_locks_case, Layout(), 1500000);

}  // namespace prs_tb
