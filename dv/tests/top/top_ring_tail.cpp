#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

namespace {

uint32_t ring_position(uint32_t value, uint32_t size) {
  return (value & PRS_RING_INDEX_MASK) + ((value & PRS_RING_WRAP) ? size : 0);
}

uint32_t ring_value(uint32_t position, uint32_t size) {
  position %= 2 * size;
  return (position % size) | (position >= size ? PRS_RING_WRAP : 0);
}

// written tail counted forward from the tail must not pass the head
bool tail_legal(uint32_t value, uint32_t tail, uint32_t head, uint32_t size) {
  if ((value & PRS_RING_INDEX_MASK) >= size) return false;
  const uint32_t span = 2 * size;
  return (ring_position(value, size) + span - tail) % span <= (head + span - tail) % span;
}

struct TailCheck {
  Bench &b;
  uint32_t size;
  prs::Ring model;
  uint32_t thresh = 0;
  uint32_t tail = 0;           // position the block should hold
  uint16_t next_read = 0;      // frame number of the next frame record read
  uint32_t read_at = 0;        // position of that record
  uint64_t ring_changes = 0;   // irq_ring edges
  uint64_t log_rises = 0;      // err_minor and err_major edges
  bool irq_ring = false, err_minor = false, err_major = false;
  bool running = false;        // the head can move, so irq_ring is checked at idle points only

  TailCheck(Bench &bench, uint32_t records) : b(bench), size(records), model(records) {}

  uint32_t head() { return ring_position(b.reg(PRS_RING_HEAD), size); }
  uint32_t unread() const { return model.unread(); }

  void watch() {
    Env &env = b.env;
    env.core_hooks.push_back([this, &env] {
      if (bool(env.top->irq_ring) != irq_ring) ring_changes++;
      if ((env.top->err_minor && !err_minor) || (env.top->err_major && !err_major)) log_rises++;
      irq_ring = env.top->irq_ring;
      err_minor = env.top->err_minor;
      err_major = env.top->err_major;
    });
  }

  // PSLVERR, read-back, no log and a steady irq_ring for a write that the rule refuses or takes
  void write(uint32_t value, const std::string &what) {
    Env &env = b.env;
    const uint32_t head_now = head();
    const bool legal = tail_legal(value, tail, head_now, size);
    const uint32_t before = ring_value(tail, size);
    const uint64_t changes = ring_changes, logs = log_rises;
    const uint32_t minor = b.reg(PRS_ERR_MINOR_COUNT), major = b.reg(PRS_ERR_MAJOR_COUNT);
    const bool error = env.apb.write(PRS_RING_TAIL, value);
    env.run_core(10);
    const uint32_t seen = b.reg(PRS_RING_TAIL);
    const std::string label = what + ", RING_TAIL " + hex(value) + " against tail " + hex(before) + " and head " +
                              hex(ring_value(head_now, size));
    if (legal) {
      env.check(!error && seen == value, label + ": taken without PSLVERR (read " + hex(seen) +
                                             (error ? ", PSLVERR" : "") + ")");
      tail = ring_position(value, size);
      model.set_tail_register(value);
    } else {
      env.check(error && seen == before, label + ": refused with PSLVERR, tail kept (read " + hex(seen) +
                                             (error ? ", PSLVERR" : ", no PSLVERR") + ")");
      if (!running) env.check(ring_changes == changes, label + ": irq_ring steady after the refusal");
      // a stored illegal tail is put back, so later steps check against the same tail
      if (seen != before) env.apb.write(PRS_RING_TAIL, before);
    }
    env.check(log_rises == logs && b.reg(PRS_ERR_MINOR_COUNT) == minor && b.reg(PRS_ERR_MAJOR_COUNT) == major,
              label + ": nothing logged");
    if (!running) check_irq(label);
  }

  void check_irq(const std::string &label) {
    Env &env = b.env;
    const bool want = thresh && model.unread() >= thresh;
    const bool status = b.reg(PRS_IRQ_STATUS) & PRS_IRQ_RING;
    env.check(status == want && bool(env.top->irq_ring) == want,
              label + ": IRQ_STATUS.RING and irq_ring " + std::to_string(want) + " with " +
                  std::to_string(model.unread()) + " unread and RING_THRESH " + std::to_string(thresh));
  }

  // published head equals the model's, every record equals the model's, and the frame records from the
  // last read up to the head carry consecutive frame numbers
  void compare(const std::string &label) {
    Env &env = b.env;
    const uint32_t seen_head = head();
    env.check(ring_value(seen_head, size) == model.head_register(),
              label + ": RING_HEAD " + hex(model.head_register()) + " (seen " + hex(ring_value(seen_head, size)) + ")");
    unsigned differ = 0;
    for (uint32_t k = 0; k < size; ++k) {
      prs::Record seen;
      for (unsigned w = 0; w < 8; ++w) seen[w] = env.mem.read32(b.host.layout.ring_base + 32ull * k + 4 * w);
      if (seen != model.memory[k] && ++differ <= 4) {
        std::printf("  ring %u expected:", k);
        for (uint32_t x : model.memory[k]) std::printf(" %08x", x);
        std::printf("\n  ring %u seen:    ", k);
        for (uint32_t x : seen) std::printf(" %08x", x);
        std::printf("\n");
      }
    }
    env.check(differ == 0, label + ": every ring record equals the model's (" + std::to_string(differ) + " differ)");
    unsigned broken = 0;
    while (read_at != seen_head) {
      const uint32_t word0 = env.mem.read32(b.host.layout.ring_base + 32ull * (read_at % size));
      const uint32_t word1 = env.mem.read32(b.host.layout.ring_base + 32ull * (read_at % size) + 4);
      if ((word0 & 0xFF) != 0xF1 || uint16_t(word0 >> 16) != next_read) {
        broken++;
        break;
      }
      next_read++;
      read_at = (read_at + 1 + ((word1 >> 16) & 0x7FF)) % (2 * size);
    }
    env.check(broken == 0, label + ": frame records up to the head numbered without a gap, next " +
                               std::to_string(next_read));
    check_irq(label);
  }
};

void idle(Bench &b) {
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0; }, 200000);
  b.env.run_core(40);
}

// RING_TAIL writes that the rule refuses and takes, on a 64-record ring. With the head still, the
// written index is RING_SIZE and above, past the head, behind the tail, or the wrapped complement of
// the head and of the tail, each placed between legal writes. While frames run, only clearly illegal
// values and heads already read are written. Every record must then equal the model's.
void ring_tail_check_case(Bench &b) {
  Env &env = b.env;
  const uint32_t size = b.host.layout.ring_size;
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(profile, b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  TailCheck check(b, size);

  // dropped frames move the head close to the end of the ring
  env.reset_all();
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set with no slot, so frames are dropped with NO_SLOT");
  const std::vector<Beat> first = frame_beats(make_frame(p, simple_scene(480, 2)));
  const std::vector<Beat> stub(first.begin(), first.begin() + 16);
  const uint32_t dropped = size - 4;
  uint16_t frame = 0;
  for (unsigned k = 0; k < dropped; ++k) {
    push_beats(env.src, stub);
    check.model.write_frame(prs::closed_frame(frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT), {});
  }
  env.check(env.run_until([&] { return check.head() == dropped; }, 300000),
            std::to_string(dropped) + " dropped frames recorded");
  env.run_core(40);
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR | PRS_IRQ_FRAME);
  check.watch();
  check.write(ring_value(dropped, size), "every dropped frame read, tail equal to the head");
  check.thresh = 6;
  env.apb.write(PRS_RING_THRESH, check.thresh);
  check.next_read = frame;
  check.read_at = check.tail;

  // two good frames wrap the head
  const uint32_t status = b.host.load_slot(0, setup);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed (" + hex(status) + ")");
  auto run_good = [&](uint64_t seed) {
    const FrameSamples samples = make_frame(p, simple_scene(seed, 3));
    const prs::FrameOutput out = prs::run_frame(p, setup.steer, frame_chirps(samples), frame, 0);
    check.model.write_frame(out.summary, out.detection_records);
    std::printf("  frame %u: %zu detections in the model\n", frame, out.detection_records.size());
    frame++;
    push_frame(env.src, samples);
  };
  run_good(481);
  idle(b);
  run_good(482);
  idle(b);
  check.compare("two good frames");
  const uint32_t head = check.head();
  env.check(head > size && check.unread() > 2 && check.unread() < size,
            "head wrapped with a few unread records (" + std::to_string(check.unread()) + ")");

  // head still: refusals around legal writes
  const uint32_t tail = check.tail;
  check.write(size, "index RING_SIZE");
  check.write(size + 1, "index RING_SIZE + 1");
  check.write(PRS_RING_INDEX_MASK, "largest index");
  check.write(PRS_RING_WRAP | size, "index RING_SIZE with the wrap bit");
  check.write(ring_value(head + 1, size), "one past the head");
  check.write(ring_value(head + size, size), "wrapped complement of the head");
  check.write(ring_value(tail + size, size), "wrapped complement of the tail");
  check.write(ring_value(tail, size), "equal to the tail");
  const uint32_t middle = tail + check.unread() / 2;
  check.write(ring_value(middle, size), "between the tail and the head");
  check.write(ring_value(tail, size), "back to the tail before");
  check.write(ring_value(middle - 1, size), "one behind the tail");
  check.write(ring_value(head + 1, size), "one past the head, again");
  check.write(ring_value(head, size), "equal to the head");
  check.write(ring_value(head + 1, size), "one past the head of an empty ring");
  check.write(ring_value(head + size, size), "wrapped complement of the head of an empty ring");
  check.write(ring_value(head - 1, size), "one behind the tail of an empty ring");
  check.compare("after the writes with the head still");

  // frames run: writes that are illegal for any head, and heads already read
  check.running = true;
  for (unsigned k = 0; k < 3; ++k) {
    const uint32_t done = b.reg(PRS_FRAMES_DONE);
    run_good(483 + k);
    unsigned step = 0;
    while (b.reg(PRS_FRAMES_DONE) == done && step < 400) {
      env.run_core(200);
      const uint32_t illegal[] = {size, PRS_RING_INDEX_MASK, ring_value(check.tail - 1, size),
                                  ring_value(check.tail + size + 1, size)};
      if (step % 5 == 4)
        check.write(b.reg(PRS_RING_HEAD), "frame " + std::to_string(frame - 1) + " running, head already read");
      else
        check.write(illegal[step % 5], "frame " + std::to_string(frame - 1) + " running, illegal for any head");
      step++;
    }
    idle(b);
  }
  check.running = false;
  check.compare("three frames with writes while they ran");
  check.write(ring_value(check.head(), size), "every record read");
  b.check_reg(PRS_FRAMES_DONE, 5, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_DROPPED, dropped, "FRAMES_DROPPED");
  b.check_reg(PRS_DET_DROPPED, 0, "DET_DROPPED");
  b.check_src_ready("ring tail check");
}

Layout minimum_ring() {
  Layout l;
  l.ring_size = 64;
  return l;
}

}  // namespace

CaseRegistration ring_tail_check_registration("ring_tail_check", ring_tail_check_case, minimum_ring(), 1500000);

}  // namespace prs_tb
