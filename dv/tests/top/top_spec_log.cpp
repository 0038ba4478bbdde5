#include <algorithm>
#include <cstdio>
#include <memory>

#include "top_bench.h"

namespace prs_tb {

namespace {

// an APB access whose access phase is in cycle `access`; false when the bus is already past it
bool wait_access(Env &env, uint64_t access) {
  while (env.core_cycle + 1 < access) env.step_core();
  return env.core_cycle + 1 == access;
}

uint16_t frame_of(uint32_t value) { return uint16_t(value >> 16); }
unsigned reason_of(uint32_t value) { return value & PRS_ERR_REASON_MASK; }

std::string entry(uint32_t value) {
  return std::string(reason_name(reason_of(value))) + " frame " + std::to_string(frame_of(value));
}

// a frame start and 8 sample instants, dropped with NO_SLOT while no slot runs
void send_stub(Bench &b, const SlotSetup &setup, uint64_t seed, const std::string &label) {
  std::vector<Beat> beats = frame_beats(make_frame(setup.profile, simple_scene(seed, 2)));
  beats.resize(16);
  push_beats(b.env.src, beats);
  b.expect_closed(b.next_frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT, label);
}

void clear_all(Bench &b) {
  Env &env = b.env;
  env.run_core(16);
  b.service();
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.apb.write(PRS_IRQ_STATUS, 0xF);
  env.run_core(8);
  env.check(!env.top->err_minor && !env.top->err_major, "error outputs low before the trial");
}

// slot 0 armed for a frame far ahead, so it stays ARMED, every frame is dropped with NO_SLOT and
// COMMIT naming slot 0 or slot 1 is rejected at the request
void bring_up_far(Bench &b, const SlotSetup &setup) {
  Env &env = b.env;
  env.reset_all();
  b.next_frame = 0;
  b.forget();
  env.axi.cfg.valid_stall = 0.0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  const uint32_t status = b.host.load_slot(0, setup, true, 1000);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed for frame 1000 (" + hex(status) + ")");
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set");
}

// Each trial drops one frame and meets its start with a rejected COMMIT (slot 0 BUSY, slot 1 PENDING)
// or a refused shadow write. The rejection at the request is logged with STATUS bits 31:16 of the cycle
// after the request cycle, which a STATUS read in the next access phase shows, so that read gives the
// exact expected number. APB_BUSY_SLOT takes the number of its own access phase, which lies between a
// read three cycles before and one two cycles after.
void frames_at_request(Bench &b, const SlotSetup &setup) {
  Env &env = b.env;
  enum Kind { kBusy, kPending, kShadow };
  const char *names[] = {"COMMIT_BUSY", "COMMIT_PENDING", "APB_BUSY_SLOT"};
  const unsigned reasons[] = {PRS_RSN_COMMIT_BUSY, PRS_RSN_COMMIT_PENDING, PRS_RSN_APB_BUSY_SLOT};
  uint64_t seed = 2100;
  for (Kind kind : {kBusy, kPending, kShadow}) {
    unsigned before_start = 0, after_start = 0, exact = 0, bracketed = 0, hidden = 0;
    for (unsigned delay = 4; delay <= 24; ++delay) {
      clear_all(b);
      const uint16_t dropped = b.next_frame;
      send_stub(b, setup, seed++, std::string(names[kind]) + " trial, dropped frame");
      const uint64_t access = env.core_cycle + delay;
      uint32_t before = 0, after = 0;
      if (!wait_access(env, access - 3)) env.check(false, "STATUS read placed");
      env.apb.read(PRS_STATUS, before);
      const bool placed = env.core_cycle + 1 == access;
      bool error = false;
      if (kind == kShadow)
        error = env.apb.write(PRS_SHADOW(0, 7), setup.image[7]);
      else
        error = env.apb.write(PRS_COMMIT, kind == kBusy ? 0 : 1);
      env.apb.read(PRS_STATUS, after);
      env.check(placed, std::string(names[kind]) + ": access phase placed at +" + std::to_string(delay));
      if (kind == kShadow) env.check(error, "shadow write to the ARMED slot gets PSLVERR");
      env.run_core(40);
      b.service();

      const uint32_t count = b.reg(PRS_ERR_MINOR_COUNT);
      const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR), last = b.reg(PRS_ERR_LAST_MINOR);
      const uint32_t logged = reason_of(first) == reasons[kind] ? first : last;
      const uint32_t drop = reason_of(first) == reasons[kind] ? last : first;
      const std::string who = std::string(names[kind]) + " at +" + std::to_string(delay) + " from the frame push";

      // APB_BUSY_SLOT logged in the cycle of the drop's report comes after prs_seq in the order that picks
      // both ERR_FIRST_MINOR and ERR_LAST_MINOR, so its frame number cannot be read
      if (kind == kShadow && count == 2 && first == last && reason_of(first) == PRS_RSN_NO_SLOT) {
        hidden++;
        env.check(frame_of(first) == dropped, who + ": logged in the cycle of NO_SLOT, which both registers show (" +
                                                  entry(first) + ")");
        continue;
      }
      env.check(count == 2 && reason_of(logged) == reasons[kind] && reason_of(drop) == PRS_RSN_NO_SLOT,
                who + ": two minor errors, the trial's and NO_SLOT (count " + std::to_string(count) + ", first " +
                    entry(first) + ", last " + entry(last) + ")");
      env.check(frame_of(drop) == dropped, who + ": NO_SLOT logged with frame " + std::to_string(dropped) + " (" +
                                               entry(drop) + ")");
      const uint16_t seen = frame_of(logged);
      if (kind == kShadow) {
        const bool same = frame_of(before) == frame_of(after);
        exact += same;
        bracketed += !same;
        const bool ok = same ? seen == frame_of(after) : (seen == frame_of(before) || seen == frame_of(after));
        env.check(ok, who + ": logged frame " + std::to_string(seen) + ", STATUS next frame " +
                          std::to_string(frame_of(before)) + " three cycles before the access phase and " +
                          std::to_string(frame_of(after)) + " two cycles after");
      } else {
        exact++;
        env.check(seen == frame_of(after), who + ": logged frame " + std::to_string(seen) +
                                               " equals STATUS bits 31:16 of the cycle after the rejection (" +
                                               std::to_string(frame_of(after)) + ")");
      }
      before_start += seen == dropped;
      after_start += seen == uint16_t(dropped + 1);
      env.check(seen == dropped || seen == uint16_t(dropped + 1),
                who + ": logged frame is the dropped frame or the one after it (" + std::to_string(seen) + ")");
    }
    std::printf("  %s: %u trials logged the dropped frame, %u the next one; %u exact, %u bracketed, %u hidden\n",
                names[kind], before_start, after_start, exact, bracketed, hidden);
    env.check(before_start > 0 && after_start > 0,
              std::string(names[kind]) + ": the sweep placed the access phase on both sides of the frame start");
  }
}

// Rejections after the image check take the next frame number after the rejection, so a frame started
// during the check is counted. The steering-matrix reads carry N + 32,768 for the N of the cycle the image
// checks pass, and a double-bit shadow word read by the check is logged with frame 0.
void frames_after_check(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  env.reset_all();
  b.next_frame = 0;
  b.forget();
  env.axi.cfg.valid_stall = 0.0;
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  env.check(b.host.enable(true) == 0, "CTRL.ENABLE set with no slot");
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(1));
  b.host.place_steer(setup);
  env.check(b.host.write_image(1, setup.image) == 0, "slot 1 image written");
  uint64_t seed = 2300;
  send_stub(b, setup, seed++, "frame ahead of the checks");
  env.run_core(200);

  // COMMIT_CRC with a frame started during the image scan
  clear_all(b);
  uint16_t next = b.next_frame;
  env.check(frame_of(b.reg(PRS_STATUS)) == next, "STATUS next frame " + std::to_string(next) + " before the bad seal");
  b.host.commit(1, setup.seal ^ 1u);
  send_stub(b, setup, seed++, "frame started during the CRC check");
  uint32_t status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_CRC,
            "bad seal rejected with COMMIT_CRC (" + hex(status) + ")");
  env.run_core(40);
  b.service();
  uint32_t last = b.reg(PRS_ERR_LAST_MINOR), first = b.reg(PRS_ERR_FIRST_MINOR);
  env.check(last == (PRS_RSN_COMMIT_CRC | (uint32_t(next + 1) << PRS_ERR_FRAME_SHIFT)),
            "COMMIT_CRC logged with frame " + std::to_string(next + 1) + ", the next frame after the rejection (" +
                entry(last) + ")");
  env.check(first == (PRS_RSN_NO_SLOT | (uint32_t(next) << PRS_ERR_FRAME_SHIFT)),
            "the frame dropped during the check logged first (" + entry(first) + ")");

  // COMMIT_CRC with a frame start swept around the cycle COMMIT_STATUS shows the rejection. The rejection
  // comes before that cycle, so a STATUS read in it that still shows N fixes the logged number at N.
  auto rise = std::make_shared<uint64_t>(0);
  env.core_hooks.push_back([&env, rise] {
    if (env.top->irq_profile && !*rise) *rise = env.core_cycle;
  });
  auto bad_commit = [&]() -> uint64_t {
    clear_all(b);
    env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_PROFILE);
    env.run_core(4);
    *rise = 0;
    env.apb.write(PRS_COMMIT_CRC, setup.seal ^ 1u);
    const uint64_t access = env.core_cycle + 1;
    env.apb.write(PRS_COMMIT, 1);
    return access;
  };
  uint64_t access = bad_commit();
  env.run_until([&] { return *rise != 0; }, 20000);
  const int64_t shown = int64_t(*rise) - 2 - int64_t(access);
  env.check(*rise != 0, "rejection alone raises irq_profile, COMMIT_STATUS shows it " + std::to_string(shown) +
                            " cycles after the COMMIT access phase");
  env.run_core(40);
  b.service();
  unsigned logged_before = 0, logged_after = 0, fixed = 0;
  for (int offset = -22; offset <= -4 && *rise; offset += 2) {
    next = b.next_frame;
    access = bad_commit();
    const uint64_t push = uint64_t(int64_t(access) + shown + offset);
    while (env.core_cycle < push) env.step_core();
    send_stub(b, setup, seed++, "frame started near the CRC rejection");
    const uint64_t read_access = uint64_t(int64_t(access) + shown);
    uint32_t status_value = 0;
    const bool placed = wait_access(env, read_access);
    env.apb.read(PRS_STATUS, status_value);
    env.run_until([&] { return *rise != 0; }, 20000);
    env.run_core(40);
    b.service();
    const std::string who = "frame pushed " + std::to_string(-offset) + " cycles before COMMIT_STATUS shows the rejection";
    const bool after_shown = placed && *rise && read_access >= *rise - 2;
    const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR), last = b.reg(PRS_ERR_LAST_MINOR);
    const uint32_t logged = reason_of(first) == PRS_RSN_COMMIT_CRC ? first : last;
    const uint16_t seen = frame_of(logged);
    env.check(reason_of(logged) == PRS_RSN_COMMIT_CRC && (seen == next || seen == uint16_t(next + 1)),
              who + ": COMMIT_CRC logged with frame " + std::to_string(next) + " or " + std::to_string(next + 1) + " (" +
                  entry(logged) + ")");
    if (after_shown && frame_of(status_value) == next) {
      fixed++;
      env.check(seen == next, who + ": STATUS still shows " + std::to_string(next) +
                                  " when COMMIT_STATUS shows the rejection, so the logged frame is " + std::to_string(next) +
                                  " (" + entry(logged) + ")");
    }
    logged_before += seen == next;
    logged_after += seen == uint16_t(next + 1);
  }
  env.core_hooks.clear();
  std::printf("  COMMIT_CRC near a frame start: %u trials logged the dropped frame, %u the next one, %u fixed by STATUS\n",
              logged_before, logged_after, fixed);

  // COMMIT_STEER from an error response, with a frame started during the image scan
  clear_all(b);
  next = b.next_frame;
  const uint16_t tag = uint16_t(next + 1 + 32768);
  const uint32_t axi_before = b.reg(PRS_AXI_ERRORS), aborted_before = b.reg(PRS_FRAMES_ABORTED);
  env.axi.errors.push_back(ErrorRange{layout.steer(1), 32, true, false, 2});
  unsigned steer_reads = 0, wrong_tags = 0;
  uint32_t first_user = 0;
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (addr < layout.steer(1) || addr >= layout.steer(2)) return;
    if (!steer_reads++) first_user = user;
    wrong_tags += (user & 0xFFFF) != tag || ((user >> 16) & 3) != 1;
  };
  b.host.commit(1, setup.seal);
  send_stub(b, setup, seed++, "frame started during the image scan");
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_STEER,
            "error response to the matrix read rejects with COMMIT_STEER (" + hex(status) + ")");
  env.run_core(40);
  b.service();
  env.axi.on_read_addr = nullptr;
  env.axi.errors.clear();
  env.check(steer_reads > 0 && wrong_tags == 0,
            "every matrix read carries slot 1 and frame " + std::to_string(tag) + " in ARUSER (" +
                std::to_string(steer_reads) + " reads, " + std::to_string(wrong_tags) + " others, first " +
                hex(first_user) + ")");
  last = b.reg(PRS_ERR_LAST_MAJOR);
  env.check(last == (PRS_RSN_AXI_RESP | (uint32_t(tag) << PRS_ERR_FRAME_SHIFT)),
            "AXI_RESP logged with frame " + std::to_string(tag) + " (" + entry(last) + ")");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 1, "one AXI_RESP for the one failing burst");
  b.check_reg(PRS_AXI_ERRORS, axi_before + 1, "AXI_ERRORS counts the failing burst");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before, "no frame aborted by the commit-check read");
  last = b.reg(PRS_ERR_LAST_MINOR);
  env.check(last == (PRS_RSN_COMMIT_STEER | (uint32_t(next + 1) << PRS_ERR_FRAME_SHIFT)),
            "COMMIT_STEER logged with frame " + std::to_string(next + 1) + " (" + entry(last) + ")");

  // a double-bit shadow word read by the image scan
  clear_all(b);
  next = b.next_frame;
  const unsigned word = 600;
  env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_DOUBLE | PRS_ECC_INJECT_INST(1) | PRS_RAM_SHADOW);
  env.check(!env.apb.write(PRS_SHADOW(1, word), setup.image[word]), "shadow word rewritten with its own value");
  env.run_core(4);
  env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, "injection stored by the shadow write");
  b.host.commit(1, setup.seal);
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_ECC,
            "double-bit shadow word rejects with COMMIT_ECC (" + hex(status) + ")");
  env.run_core(40);
  last = b.reg(PRS_ERR_LAST_MAJOR);
  env.check(last == PRS_RSN_ECC_DATA, "ECC_DATA of the shadow read logged with frame 0 (" + entry(last) + ")");
  last = b.reg(PRS_ERR_LAST_MINOR);
  env.check(last == (PRS_RSN_COMMIT_ECC | (uint32_t(next) << PRS_ERR_FRAME_SHIFT)),
            "COMMIT_ECC logged with the next frame " + std::to_string(next) + " (" + entry(last) + ")");

  // the rewritten word seals again
  env.check(!env.apb.write(PRS_SHADOW(1, word), setup.image[word]), "shadow word written clean");
  b.host.commit(1, setup.seal);
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed after the rewrite (" + hex(status) + ")");
  b.wait_frames(4000, 200);
}

void spec_log_frames_case(Bench &b) {
  const SlotSetup setup = prepare_slot(small_profile(), b.host.layout.steer(0));
  bring_up_far(b, setup);
  frames_at_request(b, setup);
  b.wait_frames(4000, 200);
  frames_after_check(b);
  b.check_src_ready("log frames");
}

// The requests of two to four COMMIT writes, two cycles apart, are rejected in their request cycles
// (access phase + 1). Each report is presented three to nine cycles after its event and counted three
// cycles later, so ERR_MINOR_COUNT shows it from 6 to 12 cycles after the request cycle. One read per
// trial samples the count at a chosen access phase. A frame dropped in the burst adds a report whose event
// is not visible at the ports, so it only widens the upper bound by one.
void spec_seq_bound_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(), b.host.layout.steer(0));
  bring_up_far(b, setup);
  auto rise = std::make_shared<uint64_t>(0);
  env.core_hooks.push_back([&env, rise] {
    if (env.top->err_minor && !*rise) *rise = env.core_cycle;
  });
  uint64_t seed = 2500;
  for (bool with_drop : {false, true})
    for (unsigned writes : {2u, 4u})
      for (unsigned offset = 2 * writes; offset <= 2 * writes + 14; ++offset) {
        clear_all(b);
        *rise = 0;
        const std::string who = std::to_string(writes) + " COMMIT writes" + (with_drop ? " and a drop" : "") +
                                ", count read at +" + std::to_string(offset);
        if (with_drop) send_stub(b, setup, seed++, who);
        // the frame start lands 8 to 14 cycles after the push, inside the burst
        const uint64_t access = env.core_cycle + (with_drop ? 6 : 2);
        std::vector<uint64_t> events;
        if (!wait_access(env, access)) env.check(false, who + ": first COMMIT placed");
        for (unsigned k = 0; k < writes; ++k) {
          events.push_back(env.core_cycle + 2);
          env.apb.write(PRS_COMMIT, k & 1);
        }
        uint32_t count = 0;
        const uint64_t read_access = access + offset;
        env.check(wait_access(env, read_access), who + ": read placed");
        env.apb.read(PRS_ERR_MINOR_COUNT, count);
        env.run_core(40);
        b.service();
        unsigned least = 0, most = with_drop ? 1 : 0;
        for (uint64_t e : events) {
          least += read_access >= e + 12;
          most += read_access >= e + 6;
        }
        env.check(count >= least && count <= most, who + ": ERR_MINOR_COUNT " + std::to_string(count) +
                                                        " within " + std::to_string(least) + " to " + std::to_string(most));
        // the drop's own event can come first, so its trials check only the upper bound
        const uint64_t earliest = with_drop ? 0 : events[0] + 6;
        env.check(*rise >= earliest && *rise <= events[0] + 12,
                  who + ": err_minor rose " + std::to_string(int64_t(*rise) - int64_t(events[0])) +
                      " cycles after the first request cycle, within " +
                      (with_drop ? "12" : "6 to 12"));
        b.check_reg(PRS_ERR_MINOR_COUNT, writes + (with_drop ? 1 : 0), who + ": every rejection counted");
        const uint32_t last = b.reg(PRS_ERR_LAST_MINOR);
        if (!with_drop)
          env.check(reason_of(last) == ((writes & 1) ? PRS_RSN_COMMIT_BUSY : PRS_RSN_COMMIT_PENDING),
                    who + ": ERR_LAST_MINOR the last request's reason (" + entry(last) + ")");
      }
  env.core_hooks.clear();
  b.wait_frames(4000, 200);
  b.check_src_ready("seq bound");
}

CaseRegistration spec_log_frames_registration("spec_log_frames", spec_log_frames_case, Layout(), 200000);
CaseRegistration spec_seq_bound_registration("spec_seq_bound", spec_seq_bound_case, Layout(), 200000);

}  // namespace

}  // namespace prs_tb
