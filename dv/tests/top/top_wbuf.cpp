#include <cstdio>
#include <deque>

#include "top_safety.h"

namespace prs_tb {

namespace {

prs::Profile wbuf_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  return p;
}

uint32_t wbuf_injection(unsigned instance) {
  return PRS_ECC_ARM | PRS_ECC_DOUBLE | PRS_ECC_INJECT_INST(instance) | PRS_RAM_AXI_WBUF;
}

void clear_errors(Bench &b) {
  b.env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  b.env.apb.write(PRS_ECC_CORR_COUNT, 0);
  b.env.apb.write(PRS_ECC_UNCORR_COUNT, 0);
  b.env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR);
  b.env.run_core(4);
}

void check_ecc_last(Bench &b, unsigned instance, const std::string &who) {
  const uint32_t last = b.reg(PRS_ECC_LAST);
  const unsigned ram = last & PRS_ECC_RAM_MASK;
  const unsigned inst = (last & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
  b.env.check(ram == PRS_RAM_AXI_WBUF && inst == instance && (last & PRS_ECC_DOUBLE),
              who + ": ECC_LAST names AXI_WBUF instance " + std::to_string(instance) + ", uncorrectable (" +
                  hex(last) + ")");
}

void check_strobes(Bench &b, uint64_t before, const std::string &who) {
  const uint64_t errors = b.env.axi.stats.strobe_errors - before;
  b.env.check(errors == 0, who + ": every W beat left with the WSTRB of the AXI4 master rule (" +
                               std::to_string(errors) + " beats broke it)");
}

void idle(Bench &b) {
  b.env.run_until([&] { return (b.reg(PRS_STATUS) & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) == 0; }, 100000);
}

enum class Region { Capture, Doppler };

// A double-bit error in the write buffer of the capture port or the Doppler write-back port, injected at the
// address handshake of the victim's first burst in that region. The victim is aborted with ECC_DATA, no beat
// leaves with other strobes than the rule gives, and the frame behind it is exact.
void wbuf_data_case(Bench &b, unsigned instance, Region region) {
  Env &env = b.env;
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(wbuf_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const std::string who = std::string("double-bit AXI_WBUF instance ") + std::to_string(instance) +
                          (region == Region::Capture ? " during capture tiles" : " during Doppler write-backs");

  clear_errors(b);
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
  const uint32_t axi_errors_before = b.reg(PRS_AXI_ERRORS);
  const uint64_t strobes_before = env.axi.stats.strobe_errors;

  // the victim and the frame behind it go in together, so that the next capture overlaps the victim's work
  const uint16_t victim = b.next_frame;
  uint64_t first_burst = 0, injected = 0, bursts_after = 0;
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (uint16_t(user) != victim) return;
    if (injected) {
      bursts_after++;
      return;
    }
    for (int half = 0; half < 2; ++half) {
      const uint64_t base = b.host.layout.half[half];
      const bool capture = addr >= base && addr < base + p.exponent_base;
      const bool doppler = addr >= base + p.rd_base && addr < base + p.footprint;
      if (!first_burst && (region == Region::Capture ? capture : doppler)) first_burst = env.core_cycle;
    }
  };
  push_frame(env.src, make_frame(p, simple_scene(812, 3)));
  b.next_frame++;
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who + ", victim");
  b.push_good(0, setup, simple_scene(813, 3), who + ", frame after");

  env.check(env.run_until([&] { return first_burst != 0; }, 400000),
            who + ": first burst of the victim in the region seen");
  env.apb.write(PRS_ECC_INJECT, wbuf_injection(instance));
  injected = env.core_cycle;
  const bool taken = env.run_until([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, 100000);
  env.check(taken, who + ": injection taken by a write of the buffer");
  if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
  std::printf("  first burst at cycle %llu, ECC_INJECT written at %llu\n", (unsigned long long)first_burst,
              (unsigned long long)injected);

  env.check(b.wait_frames(1500000), who + ": victim and frame after recorded");
  env.axi.on_write_addr = nullptr;
  idle(b);

  env.check(bursts_after > 0, who + ": " + std::to_string(bursts_after) +
                                  " write bursts of the victim after the injection (set-up of the case)");
  check_strobes(b, strobes_before, who);
  uint32_t uncorrectable = b.reg(PRS_ECC_UNCORR_COUNT);
  const uint32_t major = b.reg(PRS_ERR_MAJOR_COUNT);
  env.check(uncorrectable >= 1 && major == uncorrectable,
            who + ": ECC_UNCORR_COUNT " + std::to_string(uncorrectable) + " at least 1 and equal to ERR_MAJOR_COUNT " +
                std::to_string(major));
  check_ecc_last(b, instance, who);
  const uint32_t want = PRS_RSN_ECC_DATA | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT);
  b.check_reg(PRS_ERR_FIRST_MAJOR, want, who + ": ERR_FIRST_MAJOR ECC_DATA of the victim");
  b.check_reg(PRS_ERR_LAST_MAJOR, want, who + ": ERR_LAST_MAJOR ECC_DATA of the victim");
  env.check(env.top->err_major && env.top->irq_error, who + ": err_major and irq_error high");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": FRAMES_ABORTED stepped once");
  b.check_reg(PRS_AXI_ERRORS, axi_errors_before, who + ": AXI_ERRORS unchanged");
  b.check_src_ready(who);
}

// The first write of a frame record is answered with SLVERR, and the response is held while a double-bit
// injection is armed in the ring port's buffer, so the rewrite of the record as aborted is the word that
// fails. No record written from that word may be published.
void wbuf_record_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(wbuf_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const std::string who = "frame record answered SLVERR, double-bit AXI_WBUF instance 2 before its rewrite";

  clear_errors(b);
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
  const uint32_t axi_errors_before = b.reg(PRS_AXI_ERRORS);
  const uint64_t strobes_before = env.axi.stats.strobe_errors;

  // the frame record goes to the index that the head shows once the frame before is published
  const Layout &layout = b.host.layout;
  const uint32_t size = layout.ring_size;
  const uint32_t head_reg = b.reg(PRS_RING_HEAD);
  const uint32_t head = (head_reg & PRS_RING_INDEX_MASK) + ((head_reg & PRS_RING_WRAP) ? size : 0);
  const uint32_t next = (head + 1) % (2 * size);
  const uint32_t next_reg = (next % size) | (next >= size ? PRS_RING_WRAP : 0);
  const uint64_t record_addr = layout.ring_base + 32ull * (head % size);

  const uint16_t victim = b.next_frame;
  const Scene scene = simple_scene(822, 3);
  const FrameSamples samples = make_frame(p, scene);
  const prs::FrameOutput model = prs::run_frame(p, setup.steer, frame_chirps(samples), victim, 0);
  env.check(!model.detection_records.empty(), who + ": the model gives the victim " +
                                                  std::to_string(model.detection_records.size()) +
                                                  " detections (set-up of the case)");

  bool chosen = false;
  unsigned ring_writes_before = 0;
  env.axi.hold_write = [&](uint64_t addr, unsigned, uint32_t user) {
    if (uint16_t(user) != victim || chosen) return false;
    if (addr != record_addr) {
      ring_writes_before += addr >= layout.ring_base && addr < layout.ring_base + 32ull * size;
      return false;
    }
    chosen = true;
    return true;
  };
  push_frame(env.src, samples);
  b.next_frame++;

  env.check(env.run_until([&] { return env.axi.writes_held() == 1; }, 600000),
            who + ": first write of the victim's frame record held with SLVERR");
  env.axi.hold_write = nullptr;
  env.check(ring_writes_before > 0, who + ": " + std::to_string(ring_writes_before) +
                                        " detection records written ahead of the frame record (set-up of the case)");
  env.apb.write(PRS_ECC_INJECT, wbuf_injection(2));
  env.run_core(8);
  env.check(env.axi.release_writes() == 1, who + ": held response released");

  // the record as the ring shows it once the head moves
  env.check(env.run_until([&] { return b.reg(PRS_RING_HEAD) != head_reg; }, 200000), who + ": RING_HEAD moved");
  env.run_core(200);
  b.check_reg(PRS_RING_HEAD, next_reg, who + ": RING_HEAD just past the frame record");
  const prs::Record want = prs::frame_record(prs::closed_frame(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP));
  prs::Record seen;
  for (unsigned w = 0; w < 8; ++w) seen[w] = env.mem.read32(record_addr + 4 * w);
  std::printf("  published record expected:");
  for (uint32_t w : want) std::printf(" %08x", w);
  std::printf("\n  published record seen:    ");
  for (uint32_t w : seen) std::printf(" %08x", w);
  std::printf("\n");
  env.check((seen[0] & 0xFF) == 0xF1 && (seen[0] >> 16) == victim,
            who + ": word 0 type 0xF1 and frame " + std::to_string(victim) + " (" + hex(seen[0]) + ")");
  env.check(((seen[0] >> 8) & 3) == prs::kAborted, who + ": word 0 status aborted (seen " +
                                                       std::to_string((seen[0] >> 8) & 3) + ")");
  env.check(((seen[1] >> 8) & 0x1F) == PRS_RSN_AXI_RESP && ((seen[1] >> 16) & 0x7FF) == 0 && (seen[1] & 3) == 0,
            who + ": word 1 slot 0, reason AXI_RESP, no detections (" + hex(seen[1]) + ")");
  env.check(seen == want, who + ": published record equals the model's aborted record");

  // the ring is read through the bench, which compares the record again
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP, who);
  b.service();
  env.check(b.expected.empty(), who + ": victim record read from the ring");

  env.check(chosen && b.reg(PRS_ECC_INJECT) == (wbuf_injection(2) & ~PRS_ECC_ARM),
            who + ": injection taken by the rewrite (ECC_INJECT " + hex(b.reg(PRS_ECC_INJECT)) + ")");
  b.check_reg(PRS_ECC_UNCORR_COUNT, 1, who + ": ECC_UNCORR_COUNT");
  check_ecc_last(b, 2, who);
  b.check_reg(PRS_AXI_ERRORS, axi_errors_before + 1, who + ": AXI_ERRORS stepped once");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 2, who + ": ERR_MAJOR_COUNT, the error response and the buffer read");
  b.check_reg(PRS_ERR_FIRST_MAJOR, PRS_RSN_AXI_RESP | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT),
              who + ": ERR_FIRST_MAJOR AXI_RESP of the victim");
  b.check_reg(PRS_ERR_LAST_MAJOR, PRS_RSN_ECC_DATA | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT),
              who + ": ERR_LAST_MAJOR ECC_DATA of the victim");
  b.check_reg(PRS_ERR_MINOR_COUNT, 0, who + ": no minor error");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": FRAMES_ABORTED stepped once");

  b.push_good(0, setup, simple_scene(823, 3), "frame after the victim");
  env.check(b.wait_frames(400000), "frame after the victim recorded");
  check_strobes(b, strobes_before, who);
  b.check_src_ready(who);
}

}  // namespace

CaseRegistration ecc_wbuf_capture_registration(
    "ecc_wbuf_capture", named_case("ecc_wbuf_capture", [](Bench &b) { wbuf_data_case(b, 0, Region::Capture); }),
    Layout(), 3000000);
CaseRegistration ecc_wbuf_doppler_registration(
    "ecc_wbuf_doppler", named_case("ecc_wbuf_doppler", [](Bench &b) { wbuf_data_case(b, 1, Region::Doppler); }),
    Layout(), 3000000);
CaseRegistration ecc_wbuf_record_registration("ecc_wbuf_record", named_case("ecc_wbuf_record", wbuf_record_case),
                                              Layout(), 3000000);

}  // namespace prs_tb
