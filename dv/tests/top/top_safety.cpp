#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "top_safety.h"

namespace prs_tb {

namespace {

prs::Profile safety_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  return p;
}

Scene target_scene(uint64_t seed, unsigned targets = 3) { return simple_scene(seed, targets); }

// Persistent single-bit errors in table words of four units are read while frames run. Each is
// measured alone, then all four in one slot, where reads of different units fall in the same cycles.
void ecc_multi_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const prs::Profile p = safety_profile();
  static std::deque<SlotSetup> setups;
  for (unsigned s = 0; s < 4; ++s) setups.push_back(prepare_slot(p, b.host.layout.steer(s)));
  const Scene scene = target_scene(500);
  const bool all = case_option("all", 0) != 0;

  const RamSite sites[] = {{PRS_RAM_RWIN, 0, Phase::Capture, true},
                           {PRS_RAM_DWIN, 0, Phase::Doppler, true},
                           {PRS_RAM_CAL, 0, Phase::Gather, true},
                           {PRS_RAM_IQ, 0, Phase::Capture, true}};
  unsigned slot = 0;
  // load the next slot with injections taken one after another during its table load
  auto load_with = [&](const std::vector<RamSite> &list, const std::string &who) {
    slot = (slot + 1) % 4;
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 200000),
              who + ": slot " + std::to_string(slot) + " IDLE");
    b.host.place_steer(setups[slot]);
    env.check(b.host.write_image(slot, setups[slot].image) == 0, who + ": image written");
    unsigned taken = 0;
    size_t next = 0;
    env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_INJECT_INST(list[0].inst) | list[0].ram);
    b.host.commit(slot, setups[slot].seal);
    uint32_t status = 0;
    for (unsigned k = 0; k < 20000; ++k) {
      if (!(b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM)) {
        taken++;
        if (++next < list.size())
          env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_INJECT_INST(list[next].inst) | list[next].ram);
        else
          break;
      }
      status = b.reg(PRS_COMMIT_STATUS);
      if ((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED || (status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED) break;
    }
    status = b.host.wait_commit();
    env.check(taken == list.size(), who + ": " + std::to_string(taken) + " of " + std::to_string(list.size()) +
                                        " injections taken by one table load");
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot armed (" + hex(status) + ")");
    if (taken < list.size()) env.apb.write(PRS_ECC_INJECT, 0);
  };
  // a measurement starts once its first frame start is taken, so that the next slot can be loaded meanwhile
  auto start_frames = [&](const std::string &who, unsigned frames) {
    b.wait_frames(600000);
    b.env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
    b.env.apb.write(PRS_ECC_CORR_COUNT, 0);
    for (unsigned k = 0; k < frames; ++k) b.push_good(slot, setups[slot], scene, who);
    const size_t pushed = env.src.queue.size();
    env.check(env.run_until([&] { return env.src.queue.size() < pushed; }, 100000), who + ": first frame start taken");
  };
  auto finish_frames = [&](const std::string &who) {
    b.wait_frames(600000);
    uint32_t corr = b.reg(PRS_ECC_CORR_COUNT), minor = b.reg(PRS_ERR_MINOR_COUNT);
    env.check(minor == corr, who + ": every corrected read logged as minor (" + std::to_string(corr) + " reads, " +
                                 std::to_string(minor) + " minor)");
    b.check_reg(PRS_ECC_UNCORR_COUNT, 0, who + ": ECC_UNCORR_COUNT");
    return corr;
  };

  // Without --opt all=1 the load of slot 0 at bring-up takes the first injection, so that no frame runs
  // ahead of the injections. With it, a good frame on slot 0 comes first and every site is loaded into a
  // slot of its own.
  if (all) {
    if (!b.bring_up(0, setups[0])) return;
    b.push_good(0, setups[0], scene, "frame before the injections");
    b.wait_frames(600000);
  } else {
    b.bring_up_empty();
    slot = 3;
  }

  // Each slot after the first is loaded while the frame of the slot before runs. Its table words are read only
  // by frames on that slot.
  unsigned sum = 0;
  const auto alone = [](const RamSite &site) { return "single-bit " + site_name(site) + " alone"; };
  load_with({sites[0]}, alone(sites[0]));
  for (size_t k = 0; k < 4; ++k) {
    const std::string who = alone(sites[k]);
    start_frames(who, 1);
    if (k + 1 < 4)
      load_with({sites[k + 1]}, alone(sites[k + 1]));
    else
      load_with({sites[0], sites[1], sites[2], sites[3]}, "four tables");
    const unsigned reads = finish_frames(who);
    env.check(reads >= 1, who + ": " + std::to_string(reads) + " corrected reads in one frame");
    sum += reads;
  }

  // two frames back to back, so Doppler and angle reads of the first meet front-end reads of the second
  start_frames("four tables in one slot", 2);
  const unsigned together = finish_frames("four tables in one slot");
  env.check(together == 2 * sum, "four tables in one slot, two frames: " + std::to_string(together) +
                                     " corrected reads, twice the sum of the four alone is " + std::to_string(2 * sum));
  b.check_src_ready("ecc_multi");
}

struct PinnedError {
  uint64_t offset = 0;     // tile in a half
  uint64_t extra = 0;      // response delay after the data
  uint64_t due = 0;
  uint16_t frame = 0;
  bool seen = false;
};

void errpair_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup setup = prepare_slot(safety_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const Layout &l = b.host.layout;

  // a minor error alone, behind a good frame with --opt all=1 only
  if (case_option("all", 0)) {
    b.push_good(0, setup, target_scene(600), "frame before the error pair");
    b.wait_frames(600000);
  }
  env.check(!env.top->err_minor && !env.top->err_major && !env.top->irq_error, "error pair low after bring-up");
  FrameSamples bad = make_frame(p, target_scene(601));
  std::vector<Beat> beats = frame_beats(bad);
  const unsigned per_chirp = 2 * p.R * p.D;
  beats[3 * per_chirp - 1].user &= ~TUSER_CHIRP_END;
  push_beats(env.src, beats);
  const uint16_t framing = b.next_frame++;
  b.expect_closed(framing, 0, prs::kAborted, PRS_RSN_CHIRP_END, "framing error");
  b.push_good(0, setup, target_scene(602), "frame after the framing error");
  b.wait_frames(800000);
  env.check(env.top->err_minor && !env.top->err_major, "framing error: err_minor high, err_major low");
  env.check(env.top->irq_error && (b.reg(PRS_IRQ_STATUS) & PRS_IRQ_ERROR), "framing error: IRQ_STATUS.ERROR and irq_error");
  b.check_reg(PRS_ERR_MINOR_COUNT, 1, "framing error: ERR_MINOR_COUNT");
  b.check_reg(PRS_ERR_FIRST_MINOR, PRS_RSN_CHIRP_END | uint32_t(framing) << PRS_ERR_FRAME_SHIFT, "framing error: ERR_FIRST_MINOR");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 0, "framing error: ERR_MAJOR_COUNT");

  // then a major one: SLVERR on one capture tile
  PinnedError pin;
  pin.offset = prs::range_cube_offset(p, 12, 3, 0);
  for (int h = 0; h < 2; ++h) env.axi.errors.push_back(ErrorRange{l.half[h] + pin.offset, 256, false, true, 2});
  const uint16_t axi_frame = b.next_frame;
  FrameSamples victim = make_frame(p, target_scene(603));
  push_frame(env.src, victim);
  b.expect_closed(b.next_frame++, 0, prs::kAborted, PRS_RSN_AXI_RESP, "AXI error response");
  b.wait_frames(800000);
  env.check(env.top->err_minor && env.top->err_major, "AXI error: both outputs high");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 1, "AXI error: ERR_MAJOR_COUNT");
  b.check_reg(PRS_ERR_FIRST_MAJOR, PRS_RSN_AXI_RESP | uint32_t(axi_frame) << PRS_ERR_FRAME_SHIFT, "AXI error: ERR_FIRST_MAJOR");
  b.check_reg(PRS_AXI_ERRORS, 1, "AXI error: AXI_ERRORS");
  b.check_reg(PRS_ERR_MINOR_COUNT, 1, "AXI error: ERR_MINOR_COUNT unchanged");

  // each clear acts on its own severity; the interrupt stays until its own clear
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR);
  env.run_core(3);
  env.check(!env.top->err_minor && env.top->err_major, "minor clear: err_minor low, err_major still high");
  b.check_reg(PRS_ERR_MINOR_COUNT, 0, "minor clear: ERR_MINOR_COUNT");
  b.check_reg(PRS_ERR_FIRST_MINOR, 0, "minor clear: ERR_FIRST_MINOR");
  b.check_reg(PRS_ERR_LAST_MINOR, PRS_RSN_CHIRP_END | uint32_t(framing) << PRS_ERR_FRAME_SHIFT, "minor clear: ERR_LAST_MINOR kept");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 1, "minor clear: ERR_MAJOR_COUNT kept");
  env.check(env.top->irq_error, "minor clear: irq_error stays until IRQ_STATUS is cleared");
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MAJOR);
  env.run_core(3);
  env.check(!env.top->err_minor && !env.top->err_major, "major clear: both outputs low");
  b.check_reg(PRS_ERR_FIRST_MAJOR, 0, "major clear: ERR_FIRST_MAJOR");
  b.check_reg(PRS_ERR_LAST_MAJOR, PRS_RSN_AXI_RESP | uint32_t(axi_frame) << PRS_ERR_FRAME_SHIFT, "major clear: ERR_LAST_MAJOR kept");
  env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR);
  env.run_core(3);
  env.check(!env.top->irq_error && !(b.reg(PRS_IRQ_STATUS) & PRS_IRQ_ERROR), "IRQ_STATUS.ERROR cleared by writing 1");

  // A second error response of the same frame meets the clear that removes the first. The
  // clear's access phase is swept across the second response; the specification keeps a report
  // presented one cycle before the access phase or later and removes an earlier one.
  env.axi.errors.clear();
  PinnedError early, late;
  early.offset = prs::range_cube_offset(p, 12, 3, 0);
  late.offset = prs::range_cube_offset(p, 12, 4, 0);
  early.extra = 2500;
  late.extra = 3000;
  for (int h = 0; h < 2; ++h)
    for (PinnedError *e : {&early, &late}) env.axi.errors.push_back(ErrorRange{l.half[h] + e->offset, 256, false, true, 2});
  uint64_t late_handshake = 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    for (PinnedError *e : {&early, &late})
      for (int h = 0; h < 2; ++h)
        if (addr == l.half[h] + e->offset) {
          e->due = env.core_cycle + e->extra;
          e->frame = uint16_t(user);
          e->seen = true;
          return e->due;
        }
    return 0;
  };
  env.axi.on_write_resp = [&](uint64_t addr, unsigned, uint32_t, uint8_t resp) {
    for (int h = 0; h < 2; ++h)
      if (addr == l.half[h] + late.offset && resp) late_handshake = env.core_cycle + 1;
  };
  std::map<int, int> outcome;
  const int first_offset = -3, last_offset = 10;
  int rise_offset = 0;
  auto trial = [&](int offset) {
    const std::string who = "clear at the late response " + std::string(offset < 0 ? "" : "+") + std::to_string(offset);
    early.seen = late.seen = false;
    late_handshake = 0;
    const uint32_t axi_before = b.reg(PRS_AXI_ERRORS);
    FrameSamples f = make_frame(p, target_scene(610 + offset));
    push_frame(env.src, f);
    const uint16_t number = b.next_frame++;
    b.expect_closed(number, 0, prs::kAborted, PRS_RSN_AXI_RESP, who);
    env.check(env.run_until([&] { return late.seen; }, 200000), who + ": late error burst written");
    // the handshake edge is one cycle after the response is driven; the access phase is the
    // second edge of an APB write
    const uint64_t handshake = late.due + 1;
    const uint64_t start = handshake + offset - 2;
    env.check(env.core_cycle < start, who + ": clear placed in time");
    env.run_until([&] { return env.core_cycle >= start; }, 100000);
    env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MAJOR);
    uint64_t rise = 0;
    for (unsigned k = 0; k < 20; ++k) {
      env.step_core();
      if (!rise && env.top->err_major) rise = env.core_cycle;
    }
    env.check(late_handshake == handshake, who + ": late response taken on cycle " + std::to_string(handshake) +
                                               " (seen " + std::to_string(late_handshake) + ")");
    if (offset == first_offset) rise_offset = rise ? int(rise - handshake) : -100;
    const uint32_t count = b.reg(PRS_ERR_MAJOR_COUNT), first = b.reg(PRS_ERR_FIRST_MAJOR), last = b.reg(PRS_ERR_LAST_MAJOR);
    const bool high = env.top->err_major;
    const uint32_t want = PRS_RSN_AXI_RESP | uint32_t(number) << PRS_ERR_FRAME_SHIFT;
    const bool kept = count == 1 && first == want && high;
    const bool removed = count == 0 && first == 0 && !high;
    env.check(kept || removed, who + ": the late error either kept (count 1, first error, err_major) or removed with the "
                                     "early one; count " + std::to_string(count) + ", ERR_FIRST_MAJOR " + hex(first) +
                                     ", err_major " + std::to_string(high));
    env.check(last == want, who + ": ERR_LAST_MAJOR names the frame (" + hex(last) + ")");
    b.wait_frames(800000);
    env.check(b.reg(PRS_AXI_ERRORS) == axi_before + 2, who + ": AXI_ERRORS counts both responses");
    outcome[offset] = kept ? 1 : removed ? 0 : -1;
  };

  // Every offset with --opt all=1. Otherwise both ends, then the two offsets either side of the change that the
  // rise of err_major in the first trial predicts, or a search for the change where that rise was not seen.
  if (case_option("all", 0)) {
    for (int offset = first_offset; offset <= last_offset; ++offset) trial(offset);
  } else {
    trial(first_offset);
    trial(last_offset);
    if (rise_offset > first_offset && rise_offset + 1 < last_offset) {
      trial(rise_offset);
      trial(rise_offset + 1);
    }
    int lo = first_offset, hi = last_offset;
    for (const auto &o : outcome)
      if (o.second == 1) lo = std::max(lo, o.first);
    for (const auto &o : outcome)
      if (o.second == 0 && o.first > lo) hi = std::min(hi, o.first);
    while (outcome[lo] == 1 && outcome[hi] == 0 && hi - lo > 1) {
      const int mid = (lo + hi) / 2;
      trial(mid);
      if (outcome[mid] == 1)
        lo = mid;
      else if (outcome[mid] == 0)
        hi = mid;
      else
        break;
    }
  }
  std::string pattern;
  unsigned changes = 0;
  int previous = 2, first_removed = last_offset + 1;
  for (const auto &o : outcome) {
    pattern += std::to_string(o.first) + (o.second == 1 ? "K " : o.second == 0 ? "R " : "? ");
    if (previous != 2 && o.second != previous) changes++;
    if (o.second == 0 && first_removed > last_offset) first_removed = o.first;
    previous = o.second;
  }
  std::printf("  clear offsets %d to %d: %s(K kept, R removed)\n", first_offset, last_offset, pattern.c_str());
  env.check(outcome.begin()->second == 1 && outcome.rbegin()->second == 0 && changes == 1,
            "late error kept while the clear comes early enough, removed after, with one change over the offsets tried (" +
                pattern + ")");
  // An output that rises at edge r shows in cycle r + 1, so the report was presented in cycle r - 1,
  // and the first clear that removes it has its access phase in cycle r + 1.
  env.check(first_removed == rise_offset + 1, "the first clear that removes the late error has its access phase in the "
                                              "cycle after err_major rises without a clear (" + std::to_string(first_removed) +
                                              " and " + std::to_string(rise_offset) + " cycles after the response)");
  env.axi.write_due = nullptr;
  env.axi.on_write_resp = nullptr;
  env.axi.errors.clear();
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MAJOR | PRS_ERR_CLEAR_MINOR);
  b.push_good(0, setup, target_scene(640), "frame after the sweep");
  b.wait_frames(800000);
  b.check_reg(PRS_ERR_MAJOR_COUNT, 0, "no error after the sweep");
  b.check_src_ready("errpair");
}

// Ring-write responses and the second frame's write-back are held, so both half owners hold bursts
// and two frames dropped for want of a half have records to write. A commit check of another slot
// then asks for a new entry in the table of frames with bursts in flight.
void inflight_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  env.axi.cfg.ready_stall = 0.2;
  env.axi.cfg.valid_stall = 0.2;
  prs::Profile p = safety_profile();
  p.alpha = 0xFFFF;   // no detections, one ring burst per frame
  static std::deque<SlotSetup> setups;
  for (unsigned s = 0; s < 3; ++s) setups.push_back(prepare_slot(p, b.host.layout.steer(s)));
  if (!b.bring_up(0, setups[0])) return;
  const Layout &l = b.host.layout;
  auto in_ring = [&](uint64_t addr) { return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32; };

  std::map<uint16_t, unsigned> writes_out;
  env.axi.on_write_addr = [&](uint64_t, unsigned, uint32_t user) { writes_out[uint16_t(user)]++; };
  env.axi.on_write_resp = [&](uint64_t, unsigned, uint32_t user, uint8_t) {
    if (--writes_out[uint16_t(user)] == 0) writes_out.erase(uint16_t(user));
  };
  uint64_t steer_request = 0;
  uint64_t steer_from = 0, steer_to = 0;
  env.core_hooks.push_back([&] {
    if (!steer_request && env.top->m_axi_arvalid && env.top->m_axi_araddr >= steer_from && env.top->m_axi_araddr < steer_to)
      steer_request = env.core_cycle;
  });
  auto measure_commit = [&](unsigned slot) {
    b.host.place_steer(setups[slot]);
    env.check(b.host.write_image(slot, setups[slot].image) == 0, "slot " + std::to_string(slot) + " image written");
    steer_from = setups[slot].profile.steer_base;
    steer_to = steer_from + 4 * setups[slot].steer.size();
    steer_request = 0;
    env.apb.write(PRS_COMMIT_CRC, setups[slot].seal);
    env.apb.write(PRS_COMMIT_FRAME, 0);
    const uint64_t written = env.core_cycle;
    env.apb.write(PRS_COMMIT, slot);
    env.run_until([&] { return steer_request != 0; }, 20000);
    return steer_request ? steer_request - written : 0;
  };

  // the commit check alone
  b.push_good(0, setups[0], target_scene(700, 0), "frame before the measurement");
  b.wait_frames(600000);
  const uint64_t alone = measure_commit(1);
  env.check(alone != 0, "commit check of slot 1 reads the steering matrix (" + std::to_string(alone) + " cycles after COMMIT)");
  env.check((b.host.wait_commit() & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed");

  // frames holding bursts
  const uint64_t release = env.core_cycle + 140000;
  // The second frame's write-back is held as well, so it keeps its half with bursts in flight. Its
  // port limit leaves write IDs for the ring.
  const uint16_t held_frame = uint16_t(b.next_frame + 1);
  const prs::Profile &q = setups[1].profile;
  auto in_rd = [&](uint64_t addr) {
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] + q.rd_base && addr < l.half[h] + q.footprint) return true;
    return false;
  };
  env.apb.write(PRS_AXI_WR_CFG(PRS_WR_PORT_DFFT), (8u << 4) | 1u);
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    return in_ring(addr) || (uint16_t(user) == held_frame && in_rd(addr)) ? release : 0;
  };
  const uint16_t f0 = b.push_good(1, setups[1], target_scene(701, 0), "first frame, record held");
  const uint16_t f1 = b.push_good(1, setups[1], target_scene(702, 0), "second frame, record held");
  env.run_until([&] { return writes_out.count(f0) && writes_out.count(f1) && env.src.queue.empty(); }, 300000);
  for (unsigned k = 0; k < 2; ++k) {
    FrameSamples f = make_frame(setups[1].profile, target_scene(703 + k, 0));
    push_frame(env.src, f);
    b.expect_closed(b.next_frame++, 1, prs::kDropped, PRS_RSN_NO_HALF, "frame without a half");
  }
  env.run_until([&] { return writes_out.size() >= 4 && env.src.queue.empty(); }, 50000);
  env.run_core(2000);
  std::string holders;
  for (const auto &w : writes_out) holders += " " + std::to_string(w.first) + ":" + std::to_string(w.second);
  env.check(writes_out.size() >= 4, "four frames hold bursts in flight (frame:bursts" + holders + ")");
  env.check(env.core_cycle + 20000 < release, "measurement before the ring responses are released");

  // CI stops at the set-up check above, which fails; the rest runs with --opt all=1
  if (!case_option("all", 0)) {
    env.core_hooks.clear();
    env.axi.on_write_addr = nullptr;
    env.axi.on_write_resp = nullptr;
    env.axi.write_due = nullptr;
    return;
  }

  const uint64_t loaded = measure_commit(2);
  env.check(loaded != 0 && loaded <= alone + 2,
            "commit check of slot 2 with the frames above holding bursts requests within 2 cycles of the unloaded case (" +
                std::to_string(loaded) + " against " + std::to_string(alone) + " cycles)");
  const uint32_t status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 2 armed while the ring bursts are held (" + hex(status) + ")");

  // release, every record in order, and a frame on the new slot
  env.run_until([&] { return env.core_cycle > release; }, 500000);
  b.wait_frames(600000);
  env.axi.write_due = nullptr;
  b.push_good(2, setups[2], target_scene(710, 0), "frame on the slot committed under load");
  b.wait_frames(600000);
  env.core_hooks.clear();
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
}

void watermark_case(Bench &b, unsigned late_max) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = safety_profile();
  p.alpha = 5 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const Layout &l = b.host.layout;
  const prs::Profile &q = setup.profile;
  const uint64_t bin_bytes = uint64_t(q.N_d) * q.C * 4;

  struct Burst {
    uint64_t addr;
    unsigned bytes;
    bool answered;
  };
  std::map<uint16_t, std::vector<Burst>> rd_writes;   // range-Doppler writes of each frame in issue order
  auto rd_bin = [&](uint64_t addr, uint64_t &bin) {
    for (int h = 0; h < 2; ++h) {
      const uint64_t base = l.half[h] + q.rd_base;
      if (addr >= base && addr < l.half[h] + q.footprint) {
        bin = (addr - base) / bin_bytes;
        return true;
      }
    }
    return false;
  };
  // a share of the range-Doppler writes is answered late, after later bins
  const double late_share = case_option("late_pct", 30) / 100.0;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<unsigned> extra(200, case_option("late_max", late_max));
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t) -> uint64_t {
    uint64_t bin;
    if (!rd_bin(addr, bin) || unit(env.rng) >= late_share) return 0;
    return env.core_cycle + extra(env.rng);
  };
  unsigned span_violations = 0, max_span = 0;
  env.axi.on_write_addr = [&](uint64_t addr, unsigned beats, uint32_t user) {
    uint64_t bin;
    if (!rd_bin(addr, bin)) return;
    std::vector<Burst> &list = rd_writes[uint16_t(user)];
    list.push_back(Burst{addr, beats * 32, false});
    size_t oldest = list.size() - 1;
    for (size_t k = 0; k < list.size(); ++k)
      if (!list[k].answered) {
        oldest = k;
        break;
      }
    const unsigned span = unsigned(list.size() - oldest);
    max_span = std::max(max_span, span);
    if (span > 32) span_violations++;
  };
  env.axi.on_write_resp = [&](uint64_t addr, unsigned, uint32_t user, uint8_t) {
    auto it = rd_writes.find(uint16_t(user));
    if (it == rd_writes.end()) return;
    for (Burst &w : it->second)
      if (w.addr == addr && !w.answered) {
        w.answered = true;
        break;
      }
  };
  unsigned gathers = 0, early = 0, overlapped = 0;
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    uint64_t bin;
    if (!rd_bin(addr, bin)) return;
    gathers++;
    const std::vector<Burst> &list = rd_writes[uint16_t(user)];
    uint64_t answered = 0;
    bool later_open = false;
    uint64_t base = 0;
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] && addr < l.half[h] + q.footprint) base = l.half[h] + q.rd_base;
    for (const Burst &w : list) {
      const uint64_t w_bin = (w.addr - base) / bin_bytes;
      if (w_bin <= bin && w.answered) answered += w.bytes;
      if (w_bin > bin && !w.answered) later_open = true;
    }
    if (answered != (bin + 1) * bin_bytes) {
      if (++early <= 5)
        std::printf("  gather of frame %u bin %llu issued with %llu of %llu bytes of bins 0 to %llu answered\n", user & 0xFFFF,
                    (unsigned long long)bin, (unsigned long long)answered, (unsigned long long)((bin + 1) * bin_bytes),
                    (unsigned long long)bin);
    }
    overlapped += later_open;
  };

  for (unsigned pair = 0; pair < case_option("pairs", 1); ++pair) {
    for (unsigned k = 0; k < 2; ++k) {
      Scene s = target_scene(800 + 2 * pair + k, 0);
      for (unsigned t = 0; t < 8; ++t) {
        Target target;
        target.range_bin = 6.0 + 15.0 * t + 0.3 * k;
        target.doppler_bin = -10.0 + 3.0 * t;
        target.sine_angle = -0.4 + 0.1 * t;
        target.amplitude = 0.08;
        s.targets.push_back(target);
      }
      b.push_good(0, setup, s, "frame with reordered write responses");
    }
    b.wait_frames(900000);
  }
  std::printf("  %u gathers, %u issued while later bins still had writes in flight, widest span %u bursts\n", gathers,
              overlapped, max_span);
  env.check(gathers > 0 && overlapped > 0, "gathers overlap the write-back of later bins");
  env.check(early == 0, "no gather before every write of its bins 0 to r has a response (" + std::to_string(early) + " early)");
  env.check(span_violations == 0, "at most 32 write bursts from the oldest unanswered one to the newest (widest " +
                                      std::to_string(max_span) + ")");
  env.axi.write_due = nullptr;
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
  env.axi.on_read_addr = nullptr;
  b.check_src_ready("watermark");
}

void reset_edges_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup setup = prepare_slot(safety_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  const unsigned per_frame = p.Nc * p.R * 2;
  uint64_t accepted = 0;
  env.src.on_accept = [&](const Beat &) { accepted++; };

  // ingress reset alone while the frame before is in Doppler; memory responses are held over the
  // reset and come back in the first core cycle after it
  b.push_good(0, setup, target_scene(900), "frame in processing over the ingress reset");
  FrameSamples cut = make_frame(p, target_scene(901));
  push_frame(env.src, cut);
  const uint16_t cut_number = b.next_frame++;
  env.run_until([&] { return accepted >= per_frame + per_frame / 4; }, 400000);
  const double valid_stall = env.axi.cfg.valid_stall;
  env.axi.cfg.valid_stall = 0.0;
  env.axi.cfg.resp_hold_until = ~0ull;
  env.ing_reset(true);
  env.src.flush();
  env.run_core(50);
  b.expect_closed(cut_number, 0, prs::kAborted, PRS_RSN_INGRESS_RESET, "frame cut by the ingress reset");
  b.push_good(0, setup, target_scene(902), "frame offered from the first ingress cycle after the reset");
  const uint64_t before = accepted;
  uint64_t response_cycle = 0;
  env.axi.on_write_resp = [&](uint64_t, unsigned, uint32_t, uint8_t) {
    if (!response_cycle) response_cycle = env.core_cycle;
  };
  const unsigned held = env.axi.writes_outstanding();
  env.ing_reset(false);
  const uint64_t release = env.core_cycle;
  env.axi.cfg.resp_hold_until = release + 1;
  uint32_t id = 0;
  const bool error = env.apb.read(PRS_ID, id);
  // a register read takes exactly one wait state
  env.check(!error && id == PRS_ID_VALUE && env.apb.last_wait == 1, "APB read from the first core cycle after the ingress reset (" +
                                                                        std::to_string(env.apb.last_wait) + " wait states)");
  env.run_core(2);
  env.check(held > 0 && response_cycle == release + 1,
            "a write response held over the ingress reset is taken in the first core cycle after it (" +
                std::to_string(held) + " held, first taken " + std::to_string(response_cycle ? response_cycle - release : 0) +
                " cycles after the release)");
  env.axi.cfg.valid_stall = valid_stall;
  env.check(env.top->m_axi_bready && env.top->m_axi_rready, "BREADY and RREADY high after the ingress reset");
  env.check(accepted == before, "no beat accepted in the first ingress cycle after the reset");
  b.wait_frames(900000);
  b.check_reg(PRS_ERR_LAST_MINOR, PRS_RSN_INGRESS_RESET | uint32_t(cut_number) << PRS_ERR_FRAME_SHIFT,
              "ERR_LAST_MINOR INGRESS_RESET of the cut frame");
  env.axi.on_write_resp = nullptr;

  // core reset alone with Doppler, capture and ring traffic in flight
  b.push_good(0, setup, target_scene(903), "frame in processing at the core reset");
  FrameSamples lost = make_frame(p, target_scene(904));
  push_frame(env.src, lost);
  accepted = 0;
  env.run_until([&] { return accepted >= per_frame + per_frame / 2; }, 400000);
  std::printf("  core reset with %u writes and %u reads outstanding\n", env.axi.writes_outstanding(), env.axi.reads_outstanding());
  env.core_reset(true);
  bool quiet = true;
  for (unsigned k = 0; k < 30; ++k) {
    env.step_core();
    quiet &= !env.top->s_axis_tready && !env.top->m_axi_awvalid && !env.top->m_axi_arvalid && !env.top->m_axi_wvalid &&
             !env.top->err_minor && !env.top->err_major && !env.top->irq_error;
  }
  env.check(quiet, "during the core reset: no TREADY, no AXI request, error pair and interrupts low");
  // the rest of the cut frame is offered from the first ingress cycle after the release
  const uint64_t offered = accepted;
  env.core_reset(false);
  const uint64_t core_release = env.core_cycle, ing_release = env.ing_cycle;
  bool axi_quiet = true;
  env.core_hooks.push_back([&] {
    if (env.core_cycle <= core_release + 3)
      axi_quiet &= !env.top->m_axi_awvalid && !env.top->m_axi_arvalid && !env.top->m_axi_wvalid;
  });
  // an APB write from the first core cycle after the release is held until the logic leaves reset
  const bool write_error = env.apb.write(PRS_IRQ_ENABLE, 0x5);
  const uint64_t write_wait = env.apb.last_wait;
  env.run_until([&] { return env.core_cycle > core_release + 3; }, 10);
  env.core_hooks.pop_back();
  env.check(!write_error, "APB write in the first cycle after the core reset completes without PSLVERR (" +
                              std::to_string(write_wait) + " wait states)");
  b.check_reg(PRS_IRQ_ENABLE, 0x5, "IRQ_ENABLE written in the first cycle after the core reset");
  env.check(axi_quiet, "no AXI request in the first cycles after the core reset");
  env.check(env.top->m_axi_bready && env.top->m_axi_rready, "BREADY and RREADY high within 3 cycles of the core reset");
  env.run_until([&] { return env.ing_cycle > ing_release; }, 100);
  env.check(accepted == offered, "no beat accepted in the first ingress cycle after the core reset (" +
                                     std::to_string(env.core_cycle - core_release) + " core cycles)");
  b.check_reg(PRS_CTRL, 0, "CTRL 0 after the core reset");
  b.check_reg(PRS_ERR_MINOR_COUNT, 0, "ERR_MINOR_COUNT 0 after the core reset");
  b.check_reg(PRS_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT 0 after the core reset");
  b.forget();
  b.next_frame = 0;
  env.run_until([&] { return env.src.queue.empty(); }, 400000);
  env.check(env.src.queue.empty(), "the rest of the cut frame is taken and discarded");
  env.check(b.host.configure() == 0, "layout registers written again");
  const uint32_t status = b.host.load_slot(0, setup);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed again (" + hex(status) + ")");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  b.host.enable(true);
  b.push_good(0, setup, target_scene(905), "first frame after the core reset");
  b.push_good(0, setup, target_scene(906), "second frame after the core reset");
  b.wait_frames(900000);
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE after the core reset");
  env.check(!env.top->err_minor && !env.top->err_major, "error pair low after the core reset and two good frames");
  env.src.on_accept = nullptr;
  b.check_src_ready("reset edges");
}

// Error sources not driven by the other pair cases, each alone after a clear: detections over max_dets
// and a frame without a half (minor), and a steering matrix changed in memory after its commit (major).
void errpair_sources_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const Layout &l = b.host.layout;
  prs::Profile p = safety_profile();
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(p, l.steer(0)));
  const SlotSetup &setup = setups.back();
  prs::Profile capped = p;
  capped.max_dets = 1;
  setups.push_back(prepare_slot(capped, l.steer(1)));
  const SlotSetup &capped_setup = setups.back();
  const prs::Profile &q = setup.profile;
  // without --opt all=1 no slot runs ahead of the capped one, so no good frame comes first
  if (case_option("all", 0)) {
    if (!b.bring_up(0, setup)) return;
    b.push_good(0, setup, target_scene(1200), "frame before the error sources");
    b.wait_frames(600000);
  } else {
    b.bring_up_empty();
  }

  auto clear = [&] {
    env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
    env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR);
    env.run_core(4);
  };
  auto expect_pair = [&](const std::string &who, bool minor, bool major, unsigned reason, uint16_t frame) {
    const uint32_t want = reason | uint32_t(frame) << PRS_ERR_FRAME_SHIFT;
    env.check(env.top->err_minor == minor && env.top->err_major == major,
              who + ": err_minor " + std::to_string(minor) + ", err_major " + std::to_string(major) + " (seen " +
                  std::to_string(env.top->err_minor) + ", " + std::to_string(env.top->err_major) + ")");
    env.check(env.top->irq_error && (b.reg(PRS_IRQ_STATUS) & PRS_IRQ_ERROR), who + ": IRQ_STATUS.ERROR and irq_error");
    const uint32_t first = b.reg(minor ? PRS_ERR_FIRST_MINOR : PRS_ERR_FIRST_MAJOR);
    const uint32_t last = b.reg(minor ? PRS_ERR_LAST_MINOR : PRS_ERR_LAST_MAJOR);
    env.check(first == want && last == want, who + ": ERR_FIRST and ERR_LAST " + reason_name(reason) + " of frame " +
                                                 std::to_string(frame) + " (" + hex(first) + ", " + hex(last) + ")");
    env.check(b.reg(minor ? PRS_ERR_MAJOR_COUNT : PRS_ERR_MINOR_COUNT) == 0,
              who + ": nothing counted in the other severity");
    env.check(b.reg(minor ? PRS_ERR_MINOR_COUNT : PRS_ERR_MAJOR_COUNT) >= 1, who + ": counted");
  };

  // detections over max_dets: the frame is truncated and checked against the model
  const uint32_t capped_status = b.host.load_slot(1, capped_setup);
  env.check((capped_status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot with max_dets 1 armed (" + hex(capped_status) + ")");
  const Scene many = target_scene(1201);
  const prs::FrameOutput model = prs::run_frame(capped_setup.profile, capped_setup.steer,
                                                frame_chirps(make_frame(capped_setup.profile, many)), b.next_frame, 1);
  const size_t found = model.cfar.detections.size() + model.cfar.over_max;
  env.check(found > 1, "the scene has " + std::to_string(found) + " detections for max_dets 1");
  clear();
  const uint16_t truncated = b.push_good(1, capped_setup, many, "frame over max_dets");
  b.wait_frames(600000);
  expect_pair("detections over max_dets", true, false, PRS_RSN_DET_MAX, truncated);

  // a frame without a half: F0 and F1 keep both halves with their ring responses held until F2 has started
  const uint32_t running = b.host.load_slot(0, setup);
  env.check((running & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed again (" + hex(running) + ")");
  clear();
  const uint64_t per_frame = uint64_t(q.Nc) * q.R * q.D * 2;
  const uint64_t third_start = env.core_cycle + uint64_t(2.0 * per_frame * ING_PERIOD_PS / CORE_PERIOD_PS) + 3000;
  const uint16_t held0 = b.push_good(0, setup, target_scene(1202), "F0 of the pair that keeps both halves");
  const uint16_t held1 = b.push_good(0, setup, target_scene(1203), "F1 of the pair that keeps both halves");
  FrameSamples extra = make_frame(q, target_scene(1204));
  push_frame(env.src, extra);
  const uint16_t no_half = b.next_frame++;
  b.expect_closed(no_half, 0, prs::kDropped, PRS_RSN_NO_HALF, "frame without a half");
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    const bool ring = addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
    const uint16_t f = uint16_t(user);
    return ring && (f == held0 || f == held1) ? std::max(env.core_cycle + 1, third_start) : 0;
  };
  b.wait_frames(800000);
  env.axi.write_due = nullptr;
  expect_pair("frame without a half", true, false, PRS_RSN_NO_HALF, no_half);
  b.check_reg(PRS_ERR_MINOR_COUNT, 1, "frame without a half: ERR_MINOR_COUNT");

  // steering matrix changed in memory after its commit, then restored
  clear();
  const uint64_t word = q.steer_base + 4;
  const uint32_t kept = env.mem.read32(word);
  env.mem.write32(word, kept ^ 0x00010000u);
  FrameSamples bent = make_frame(q, target_scene(1205));
  push_frame(env.src, bent);
  const uint16_t steer_frame = b.next_frame++;
  b.expect_closed(steer_frame, 0, prs::kAborted, PRS_RSN_STEER_CRC, "frame with a changed steering matrix");
  b.wait_frames(800000);
  env.mem.write32(word, kept);
  expect_pair("steering matrix CRC", false, true, PRS_RSN_STEER_CRC, steer_frame);
  b.check_reg(PRS_ERR_MAJOR_COUNT, 1, "steering matrix CRC: ERR_MAJOR_COUNT");
  b.push_good(0, setup, target_scene(1206), "frame after the steering matrix is restored");
  b.wait_frames(800000);
  b.check_src_ready("error sources");
}

CaseRegistration multi_registration("ecc_multi", named_case("ecc_multi", ecc_multi_case), Layout(), 3000000);
CaseRegistration pair_registration("errpair", named_case("errpair", errpair_case), Layout(), 3000000);
CaseRegistration inflight_registration("inflight", named_case("inflight", inflight_case), Layout(), 3000000);
CaseRegistration watermark_registration("watermark", named_case("watermark", [](Bench &b) { watermark_case(b, 3000); }),
                                        Layout(), 3000000);
CaseRegistration short_registration("watermark_short", named_case("watermark_short", [](Bench &b) { watermark_case(b, 400); }),
                                    Layout(), 3000000);
CaseRegistration sources_registration("errpair_sources", named_case("errpair_sources", errpair_sources_case),
                                      Layout(), 3000000);
CaseRegistration edges_registration("reset_edges", named_case("reset_edges", reset_edges_case), Layout(), 3000000);

}  // namespace

}  // namespace prs_tb
