#include <array>
#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct Slots {
  std::array<prs::Image, 4> shadow;   // what the testbench last wrote into each slot
  std::array<bool, 4> known{};
};

// write only the words that differ from what the slot already holds
unsigned write_diff(Bench &b, Slots &slots, unsigned slot, const prs::Image &image) {
  unsigned errors = 0;
  for (unsigned w = 0; w < prs::kImageWords; ++w)
    if (!slots.known[slot] || slots.shadow[slot][w] != image[w]) errors += b.env.apb.write(PRS_SHADOW(slot, w), image[w]);
  slots.shadow[slot] = image;
  slots.known[slot] = true;
  return errors;
}

unsigned slot_state(Bench &b, unsigned slot) { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot); }

std::string slot_states(Bench &b) {
  uint32_t v = b.reg(PRS_SLOT_STATE);
  char text[64];
  std::snprintf(text, sizeof text, "[%u %u %u %u]", PRS_SLOT_STATE_OF(v, 0), PRS_SLOT_STATE_OF(v, 1), PRS_SLOT_STATE_OF(v, 2),
                PRS_SLOT_STATE_OF(v, 3));
  return text;
}

bool wait_slot(Bench &b, unsigned slot, unsigned state, uint64_t limit) {
  return b.env.run_until([&] { return slot_state(b, slot) == state; }, limit);
}

// commit, wait for the outcome and compare it with the model's reason
void commit_expect(Bench &b, unsigned slot, const prs::Image &image, uint32_t seal, const std::vector<uint32_t> &steer,
                   const std::string &what, bool at_frame = false, uint16_t frame = 0) {
  // the model gets the slot states the request meets
  const uint32_t states = b.reg(PRS_SLOT_STATE);
  prs::CommitRequest request;
  request.slot_idle = PRS_SLOT_STATE_OF(states, slot) == PRS_SLOT_IDLE;
  for (unsigned s = 0; s < 4; ++s) {
    const unsigned st = PRS_SLOT_STATE_OF(states, s);
    if (s != slot && (st == PRS_SLOT_CHECKING || st == PRS_SLOT_LOADING || st == PRS_SLOT_ARMED)) request.other_pending = true;
  }
  request.seal = seal;
  request.at_frame = at_frame;
  request.frame = frame;
  request.next_frame = b.next_frame;
  request.half_size = b.host.layout.half_size;
  const unsigned want = prs::commit_check(image, request, steer);
  const uint32_t before = states;
  b.host.commit(slot, seal, at_frame, frame);
  const uint32_t status = b.host.wait_commit();
  const unsigned result = status & PRS_CS_RESULT_MASK;
  const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
  const unsigned seen_slot = (status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT;
  if (want == 0) {
    b.env.check(result == PRS_CS_ARMED && seen_slot == slot, what + ": armed (COMMIT_STATUS " + hex(status) + ")");
  } else {
    b.env.check(result == PRS_CS_REJECTED && reason == want && seen_slot == slot,
                what + ": rejected with " + reason_name(want) + " (COMMIT_STATUS " + hex(status) + ", reason " +
                    reason_name(reason) + ")");
    b.env.check(b.reg(PRS_SLOT_STATE) == before, what + ": no slot changed " + slot_states(b));
    const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
    b.env.check((last & PRS_ERR_REASON_MASK) == want, what + ": ERR_LAST_MINOR reason " + reason_name(want) + " (seen " +
                                                          reason_name(last & PRS_ERR_REASON_MASK) + ")");
  }
}

void commit_case(Bench &b) {
  Env &env = b.env;
  Layout &layout = b.host.layout;
  Slots slots;

  prs::Profile a = small_profile();
  prs::Profile bp = small_profile();
  bp.dc_shift = 6;
  for (unsigned n = 0; n < 128; ++n) bp.range_window[n] = int16_t(24000 + 40 * (n % 7));
  const SlotSetup setup_a = prepare_slot(a, layout.steer(0));
  const SlotSetup setup_b = prepare_slot(bp, layout.steer(1));
  b.host.place_steer(setup_a);
  b.host.place_steer(setup_b);

  env.reset_all();
  b.next_frame = 0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);

  // accepted: busy, armed, then active with the first frame
  env.check(write_diff(b, slots, 0, setup_a.image) == 0, "slot 0 image written through the shadow window");
  b.host.commit(0, setup_a.seal);
  uint32_t status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_BUSY, "COMMIT_STATUS busy right after the request (" + hex(status) + ")");
  unsigned state = slot_state(b, 0);
  env.check(state == PRS_SLOT_CHECKING || state == PRS_SLOT_LOADING, "slot 0 CHECKING or LOADING " + slot_states(b));
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED && ((status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == 0,
            "slot 0 armed (" + hex(status) + ")");
  env.check(slot_state(b, 0) == PRS_SLOT_ARMED, "SLOT_STATE slot 0 ARMED " + slot_states(b));
  env.check((b.reg(PRS_IRQ_STATUS) & PRS_IRQ_PROFILE) != 0 && env.top->irq_profile, "IRQ_STATUS.PROFILE and irq_profile on arming");
  env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_PROFILE);
  env.run_core(2);
  env.check((b.reg(PRS_IRQ_STATUS) & PRS_IRQ_PROFILE) == 0 && !env.top->irq_profile, "IRQ_STATUS.PROFILE cleared by writing 1");
  env.check(b.host.enable(true) == 0, "enabled");

  b.push_good(0, setup_a, simple_scene(11), "first frame on slot 0");
  b.wait_frames(400000);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (status & PRS_CS_FRAME_VALID) && (status >> 16) == 0,
            "COMMIT_STATUS active with first frame 0 (" + hex(status) + ")");
  env.check(slot_state(b, 0) == PRS_SLOT_ACTIVE, "slot 0 ACTIVE " + slot_states(b));
  uint32_t st = b.reg(PRS_STATUS);
  env.check((st & PRS_STATUS_RUN_VALID) && ((st & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 0 && (st >> 16) == 1,
            "STATUS running slot 0, next frame 1 (" + hex(st) + ")");
  b.check_reg(PRS_FRAME_COUNT, 1, "FRAME_COUNT");

  // crc rejected
  env.apb.write(PRS_IRQ_STATUS, 0xF);
  env.apb.write(PRS_ERR_CLEAR, 3);
  env.check(write_diff(b, slots, 1, setup_b.image) == 0, "slot 1 image written");
  commit_expect(b, 1, setup_b.image, setup_b.seal ^ 0x00010000u, setup_b.steer, "stale seal");
  env.check((b.reg(PRS_IRQ_STATUS) & (PRS_IRQ_PROFILE | PRS_IRQ_ERROR)) == (PRS_IRQ_PROFILE | PRS_IRQ_ERROR),
            "IRQ_STATUS PROFILE and ERROR on a rejected commit");
  env.check(env.top->irq_error && env.top->irq_profile && env.top->err_minor && !env.top->err_major,
            "irq_error, irq_profile and err_minor high, err_major low");
  b.check_reg(PRS_ERR_MINOR_COUNT, 1, "ERR_MINOR_COUNT after one rejection");
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR);
  env.run_core(2);
  env.check(!env.top->err_minor, "err_minor cleared by ERR_CLEAR.MINOR");
  b.check_reg(PRS_ERR_MINOR_COUNT, 0, "ERR_MINOR_COUNT cleared by ERR_CLEAR.MINOR");

  // range rejected, one field at a time, each sealed correctly
  struct Variant {
    const char *name;
    std::function<void(prs::Profile &)> edit;
  };
  const Variant variants[] = {
      {"range_log2 6", [](prs::Profile &p) { p.range_log2 = 6; }},
      {"range_log2 11", [](prs::Profile &p) { p.range_log2 = 11; }},
      {"dec 3", [](prs::Profile &p) { p.dec = 3; }},
      {"n_tx 0", [](prs::Profile &p) { p.n_tx = 0; }},
      {"n_tx 13", [](prs::Profile &p) { p.n_tx = 13; }},
      {"loops N_d / 2", [](prs::Profile &p) { p.loops = 16; }},
      {"loops N_d + 1", [](prs::Profile &p) { p.loops = 33; }},
      {"dop_log2 4", [](prs::Profile &p) { p.dop_log2 = 4; }},
      {"dop_log2 10", [](prs::Profile &p) { p.dop_log2 = 10; p.loops = 600; }},
      {"blank_len 8", [](prs::Profile &p) { p.blank_len = 8; }},
      {"rg_guard 5", [](prs::Profile &p) { p.rg_guard = 5; }},
      {"rg_train_log2 0", [](prs::Profile &p) { p.rg_train_log2 = 0; }},
      {"dp_train_log2 5", [](prs::Profile &p) { p.dp_train_log2 = 5; }},
      {"os_k_range 0 in OS mode", [](prs::Profile &p) { p.cfar_mode = 3; p.os_k_range = 0; p.os_k_dop = 2; }},
      {"int_shift 9", [](prs::Profile &p) { p.int_shift = 9; }},
      {"max_dets 0", [](prs::Profile &p) { p.max_dets = 0; }},
      {"max_dets 1025", [](prs::Profile &p) { p.max_dets = 1025; }},
      {"n_az 0", [](prs::Profile &p) { p.n_az = 0; }},
      {"n_az x n_el 272", [](prs::Profile &p) { p.n_az = 16; p.n_el = 17; }},
      {"R x Nc over 262,144", [](prs::Profile &p) { p.range_log2 = 10; p.n_tx = 12; p.loops = 32; }},
      {"C x N_d over 8,192", [](prs::Profile &p) { p.n_tx = 12; p.dop_log2 = 6; p.loops = 33; }},
      {"Doppler arm 2 (g_d + t_d) + 1 > N_d", [](prs::Profile &p) { p.dp_guard = 4; p.dp_train_log2 = 4; }},
      {"DDM", [](prs::Profile &p) { p.mimo = 1; p.bands_log2 = 2; }},
  };
  for (const Variant &v : variants) {
    prs::Profile p = bp;
    v.edit(p);
    SlotSetup s = prepare_slot(p, layout.steer(1));
    b.host.place_steer(s);
    write_diff(b, slots, 1, s.image);
    commit_expect(b, 1, s.image, s.seal, s.steer, std::string("range check, ") + v.name);
  }
  b.host.place_steer(setup_b);

  // footprint rejected
  {
    prs::Profile p = base_profile(8, 0, 1, 32, 5);
    SlotSetup s = prepare_slot(p, layout.steer(1));
    env.check(s.profile.footprint > layout.half_size, "footprint profile exceeds HALF_SIZE (" + std::to_string(s.profile.footprint) + ")");
    b.host.place_steer(s);
    write_diff(b, slots, 1, s.image);
    commit_expect(b, 1, s.image, s.seal, s.steer, "footprint over HALF_SIZE");
    b.host.place_steer(setup_b);
  }

  // steering-matrix crc rejected: one corrupt word in memory
  {
    write_diff(b, slots, 1, setup_b.image);
    std::vector<uint32_t> corrupt = setup_b.steer;
    corrupt[3] ^= 0x100;
    env.mem.write32(setup_b.profile.steer_base + 12, corrupt[3]);
    commit_expect(b, 1, setup_b.image, setup_b.seal, corrupt, "steering matrix word 3 corrupt");
    b.host.place_steer(setup_b);
  }

  // the running profile is untouched by the rejections
  env.check(slot_state(b, 0) == PRS_SLOT_ACTIVE && slot_state(b, 1) == PRS_SLOT_IDLE, "slot 0 ACTIVE, slot 1 IDLE " + slot_states(b));
  b.push_good(0, setup_a, simple_scene(12), "frame after rejected commits");
  b.wait_frames(400000);

  // busy and pending
  commit_expect(b, 0, setup_a.image, setup_a.seal, setup_a.steer, "commit of the running slot");
  {
    prs::CommitRequest busy;
    busy.slot_idle = false;
    env.check(prs::commit_check(setup_a.image, busy, setup_a.steer) == PRS_RSN_COMMIT_BUSY, "model: running slot is COMMIT_BUSY");
  }
  b.host.commit(1, setup_b.seal);
  b.host.commit(2, setup_b.seal);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_PENDING,
            "commit of slot 2 while slot 1 is checked: COMMIT_PENDING (" + hex(status) + ")");
  b.host.commit(1, setup_b.seal);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_BUSY,
            "second commit of slot 1 while it is checked: COMMIT_BUSY (" + hex(status) + ")");
  env.check(wait_slot(b, 1, PRS_SLOT_ARMED, 40000), "slot 1 armed despite the rejected requests " + slot_states(b));
  b.host.commit(1, setup_b.seal);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check(((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_BUSY,
            "commit of the armed slot: COMMIT_BUSY (" + hex(status) + ")");
  b.host.commit(3, setup_b.seal);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check(((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_PENDING,
            "commit of slot 3 while slot 1 is armed: COMMIT_PENDING (" + hex(status) + ")");
  env.check(slot_state(b, 0) == PRS_SLOT_ACTIVE && slot_state(b, 1) == PRS_SLOT_ARMED && slot_state(b, 2) == PRS_SLOT_IDLE &&
                slot_state(b, 3) == PRS_SLOT_IDLE,
            "slots ACTIVE, ARMED, IDLE, IDLE after the rejections " + slot_states(b));

  // apb write to a slot that is not idle
  for (unsigned slot = 0; slot < 2; ++slot) {
    const prs::Image &image = slot == 0 ? setup_a.image : setup_b.image;
    bool error = env.apb.write(PRS_SHADOW(slot, 5), image[5] ^ 0xFFFFu);
    env.check(error, "shadow write to slot " + std::to_string(slot) + " (not IDLE) gets PSLVERR");
    b.check_reg(PRS_SHADOW(slot, 5), image[5], "shadow word 5 of slot " + std::to_string(slot) + " unchanged");
    env.check((b.reg(PRS_ERR_LAST_MINOR) & PRS_ERR_REASON_MASK) == PRS_RSN_APB_BUSY_SLOT, "ERR_LAST_MINOR APB_BUSY_SLOT");
  }

  // the armed slot takes effect at the next frame start
  uint16_t f = b.push_good(1, setup_b, simple_scene(13), "frame on newly armed slot 1");
  b.wait_frames(400000);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (status >> 16) == f && ((status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == 1,
            "COMMIT_STATUS active, slot 1, first frame " + std::to_string(f) + " (" + hex(status) + ")");
  env.check(wait_slot(b, 0, PRS_SLOT_IDLE, 20000), "superseded slot 0 back to IDLE " + slot_states(b));

  // AT_FRAME: takes effect at that frame, one frame ahead or two with --opt all=1
  const unsigned ahead = case_option("all", 0) ? 2 : 1;
  const uint16_t target = uint16_t(b.next_frame + ahead);
  const std::string at_frame_label = std::string("AT_FRAME ") + (ahead == 1 ? "one frame" : "two frames") + " ahead";
  commit_expect(b, 0, setup_a.image, setup_a.seal, setup_a.steer, at_frame_label, true, target);
  for (unsigned k = 0; k < ahead; ++k) b.push_good(1, setup_b, simple_scene(14 + k), "frame before AT_FRAME, slot 1");
  b.wait_frames(600000);
  b.push_good(0, setup_a, simple_scene(16), "AT_FRAME frame, slot 0");
  b.wait_frames(600000);
  status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (status >> 16) == target,
            "COMMIT_STATUS active with first frame " + std::to_string(target) + " (" + hex(status) + ")");
  env.check(wait_slot(b, 1, PRS_SLOT_IDLE, 20000), "slot 1 back to IDLE " + slot_states(b));

  // AT_FRAME with a passed number, and equal to the next number
  commit_expect(b, 1, setup_b.image, setup_b.seal, setup_b.steer, "AT_FRAME one frame behind", true, uint16_t(b.next_frame - 1));
  commit_expect(b, 1, setup_b.image, setup_b.seal, setup_b.steer, "AT_FRAME equal to the next frame", true, b.next_frame);
  f = b.push_good(1, setup_b, simple_scene(17), "frame at AT_FRAME equal to the next number");
  b.wait_frames(400000);
  env.check(wait_slot(b, 0, PRS_SLOT_IDLE, 20000), "slot 0 back to IDLE " + slot_states(b));

  // commit written around the frame-start cycle. A slot is armed, so a second commit is rejected as pending
  // while the armed slot waits; the frame start makes the armed slot active, and a second commit ordered after
  // it is accepted. A request in the frame-start cycle itself is handled after the frame start.
  uint64_t accepted_at = 0;
  env.src.on_accept = [&](const Beat &beat) {
    if ((beat.user & TUSER_FRAME_START) && !accepted_at) accepted_at = env.core_cycle;
  };
  write_diff(b, slots, 2, setup_a.image);
  write_diff(b, slots, 3, setup_b.image);
  unsigned running = 1;
  auto setup_of = [&](unsigned slot) -> const SlotSetup & { return slot == 0 || slot == 2 ? setup_a : setup_b; };
  std::map<int, bool> outcome;   // offset from queueing the frame to the second COMMIT write: rejected as pending

  // Without --opt all=1, a second commit accepted after the first check stays armed and serves as the next
  // trial's first commit, so that trial's frame also shows it taking effect at the following frame.
  const bool all = case_option("all", 0) != 0;
  bool follow_checked = false;
  int carried = -1;
  int carried_from = 0;
  auto trial = [&](int offset) {
    const std::string name = "trial " + std::to_string(offset);
    std::vector<unsigned> idle;
    for (unsigned s = 0; s < 4; ++s)
      if (s != running && int(s) != carried && slot_state(b, s) == PRS_SLOT_IDLE) idle.push_back(s);
    const size_t needed = carried >= 0 ? 1 : 2;
    env.check(idle.size() >= needed, name + ": " + std::to_string(needed) + " idle slots " + slot_states(b));
    if (idle.size() < needed) return;
    const uint16_t frame = b.next_frame;
    unsigned first, second;
    if (carried >= 0) {
      first = unsigned(carried);
      second = idle[0];
      env.check(slot_state(b, first) == PRS_SLOT_ARMED,
                name + ": slot " + std::to_string(first) + " still armed from trial " + std::to_string(carried_from) + " " +
                    slot_states(b));
    } else {
      first = idle[0];
      second = idle[1];
      b.host.commit(first, setup_of(first).seal);
      const uint32_t armed_cs = b.host.wait_commit();
      env.check((armed_cs & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, name + ": first commit armed (" + hex(armed_cs) + ")");
    }
    const bool was_carried = carried >= 0;
    carried = -1;
    env.apb.write(PRS_COMMIT_CRC, setup_of(second).seal);
    env.apb.write(PRS_COMMIT_FRAME, 0);
    accepted_at = 0;
    const uint64_t pushed = env.core_cycle;
    b.push_good(first, setup_of(first), simple_scene(100 + offset), "frame-start trial " + std::to_string(offset));
    // the write completes two edges after it starts, with no wait state
    while (env.core_cycle + 2 < pushed + offset) env.step_core();
    env.apb.write(PRS_COMMIT, second);
    const uint64_t written = env.core_cycle;
    const uint32_t first_status = b.reg(PRS_COMMIT_STATUS);
    // a rejection shows at once; the armed slot taking effect may replace it a few cycles later
    const uint32_t cs = (first_status & PRS_CS_RESULT_MASK) == PRS_CS_BUSY ? b.host.wait_commit() : first_status;
    const bool armed = (cs & PRS_CS_RESULT_MASK) == PRS_CS_ARMED && ((cs & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == second;
    const bool pending = (cs & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                         ((cs & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_PENDING;
    env.check(armed || pending, "trial " + std::to_string(offset) + ": second commit armed or rejected as pending (" +
                                    hex(cs) + ")");
    outcome[offset] = pending;
    std::printf("  trial %d: frame %u, write done %lld cycles after queueing, frame-start beat accepted at %lld, "
                "COMMIT_STATUS %s right after the write, %s at cycle %llu\n",
                offset, frame, (long long)(written - pushed), (long long)(accepted_at - pushed), hex(first_status).c_str(),
                hex(cs).c_str(), (unsigned long long)(env.core_cycle - pushed));
    b.wait_frames(600000);
    uint32_t st = b.reg(PRS_STATUS);
    env.check((st & PRS_STATUS_RUN_VALID) && ((st & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == first,
              name + ": first slot running after the frame (" + hex(st) + ")");
    if (was_carried)
      env.check(((st & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == first && (st >> 16) == uint16_t(frame + 1),
                "trial " + std::to_string(carried_from) + ": second commit took effect at frame " + std::to_string(frame) +
                    ", the frame after its own (" + hex(st) + ")");
    const unsigned old = running;
    running = first;
    env.check(wait_slot(b, old, PRS_SLOT_IDLE, 20000), "superseded slot back to IDLE " + slot_states(b));
    if (armed && !all && follow_checked) {
      carried = int(second);
      carried_from = offset;
    } else if (armed) {
      follow_checked = true;
      b.push_good(second, setup_of(second), simple_scene(200 + offset), "frame after an accepted second commit");
      b.wait_frames(600000);
      const uint32_t after = b.reg(PRS_COMMIT_STATUS);
      env.check((after & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (after >> 16) == uint16_t(frame + 1),
                "trial " + std::to_string(offset) + ": second commit takes effect at frame " + std::to_string(frame + 1) +
                    " (" + hex(after) + ")");
      running = second;
      env.check(wait_slot(b, first, PRS_SLOT_IDLE, 20000), "superseded slot back to IDLE " + slot_states(b));
    }
  };
  // search the switch point. With the port idle the frame-start beat is accepted within two ingress cycles of
  // queueing and prs_seq takes the start about seven core cycles later, so CI searches up to 16 cycles.
  int lo = 2, hi = all ? 160 : 16;
  trial(lo);
  trial(hi);
  env.check(outcome[lo] && !outcome[hi], "commit well before the frame start is pending, well after it is accepted");
  while (outcome[lo] && !outcome[hi] && hi - lo > 1) {
    const int mid = (lo + hi) / 2;
    trial(mid);
    (outcome[mid] ? lo : hi) = mid;
  }

  // a second commit left armed by the last trial takes effect at the next frame
  if (carried >= 0) {
    const unsigned slot = unsigned(carried);
    const uint16_t frame = b.push_good(slot, setup_of(slot), simple_scene(300), "frame after the last trial");
    b.wait_frames(600000);
    const uint32_t after = b.reg(PRS_COMMIT_STATUS);
    env.check((after & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (after >> 16) == frame &&
                  ((after & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT) == slot,
              "trial " + std::to_string(carried_from) + ": second commit takes effect at frame " + std::to_string(frame) +
                  " (" + hex(after) + ")");
    env.check(wait_slot(b, running, PRS_SLOT_IDLE, 20000), "superseded slot back to IDLE " + slot_states(b));
    running = slot;
  }
  std::printf("  commit switch point: %d core cycles after the frame was queued at the source\n", hi);
  bool monotonic = true;
  bool seen_accept = false;
  for (const auto &o : outcome) {
    if (!o.second) seen_accept = true;
    if (o.second && seen_accept) monotonic = false;
  }
  env.check(monotonic, "outcome switches once from pending to accepted as the request moves past the frame start");
  env.src.on_accept = nullptr;
  b.check_src_ready("commit");
}

Layout commit_layout() {
  Layout l;
  l.half_size = 0x100000;
  return l;
}

CaseRegistration commit_registration("commit", commit_case, commit_layout(), 8000000);

}  // namespace

}  // namespace prs_tb
