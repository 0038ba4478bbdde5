#include <cstdio>
#include <memory>

#include "top_bench.h"

namespace prs_tb {

namespace {

// first cycle in which each output is seen high after arm()
struct Rises {
  uint64_t err_minor = 0, err_major = 0, irq_error = 0, irq_profile = 0;
  void arm() { *this = Rises(); }
};

std::shared_ptr<Rises> watch_rises(Env &env) {
  auto rises = std::make_shared<Rises>();
  env.core_hooks.push_back([&env, rises] {
    Vprs_top *t = env.top;
    if (t->err_minor && !rises->err_minor) rises->err_minor = env.core_cycle;
    if (t->err_major && !rises->err_major) rises->err_major = env.core_cycle;
    if (t->irq_error && !rises->irq_error) rises->irq_error = env.core_cycle;
    if (t->irq_profile && !rises->irq_profile) rises->irq_profile = env.core_cycle;
  });
  return rises;
}

// an APB access whose access phase is in cycle `access`, or as soon after as the bus allows; `access`
// returns the cycle taken
void wait_setup(Env &env, uint64_t &access) {
  while (env.core_cycle + 1 < access) env.step_core();
  access = env.core_cycle + 1;
}

bool write_at(Env &env, uint64_t &access, uint32_t addr, uint32_t data) {
  wait_setup(env, access);
  return env.apb.write(addr, data);
}

bool read_at(Env &env, uint64_t &access, uint32_t addr, uint32_t &data) {
  wait_setup(env, access);
  return env.apb.read(addr, data);
}

// interrupt bits and error outputs back to 0, then a quiet gap so no late report is in the pipe
void quiet(Env &env) {
  env.run_core(8);
  env.apb.write(PRS_IRQ_STATUS, 0xF);
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.run_core(8);
  env.check(!env.top->irq_error && !env.top->irq_profile && !env.top->err_minor && !env.top->err_major,
            "interrupt and error outputs low before the next trigger");
}

std::string at(const char *what, uint64_t cycle) { return std::string(what) + " " + std::to_string(cycle); }

// ECC_CORR_COUNT or ECC_UNCORR_COUNT written around the report of a shadow read by a commit check
void ecc_count_sweep(Bench &b, Rises &rises, bool two_bits) {
  Env &env = b.env;
  const uint32_t count_reg = two_bits ? PRS_ECC_UNCORR_COUNT : PRS_ECC_CORR_COUNT;
  const char *name = two_bits ? "ECC_UNCORR_COUNT" : "ECC_CORR_COUNT";
  const unsigned slot = 1, word = 600;
  int64_t latency = -1;
  unsigned hits_kept = 0, hits_removed = 0;
  for (int pass = 0; pass < 5; ++pass) {
    const bool calibrate = pass == 0;
    const int offset = pass - 2;
    env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | (two_bits ? PRS_ECC_DOUBLE : 0) | PRS_ECC_INJECT_INST(slot) | PRS_RAM_SHADOW);
    env.check(!env.apb.write(PRS_SHADOW(slot, word), 0x0BADC0DEu), "shadow write to the IDLE slot");
    env.run_core(4);
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, std::string(name) + ": injection stored by the shadow write");
    env.apb.write(count_reg, 0);
    quiet(env);
    b.check_reg(count_reg, 0, std::string(name) + " cleared before the commit check");

    rises.arm();
    env.apb.write(PRS_COMMIT_CRC, 0x12345678u);
    const uint64_t commit_access = env.core_cycle + 1;
    env.apb.write(PRS_COMMIT, slot);
    uint64_t clear_access = 0;
    if (!calibrate) {
      clear_access = uint64_t(int64_t(commit_access) + latency - 1 + offset);
      env.check(!write_at(env, clear_access, count_reg, 0xFFFFFFFFu), std::string(name) + " write without PSLVERR");
    }
    const uint32_t status = b.host.wait_commit();
    const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
    const unsigned want = two_bits ? PRS_RSN_COMMIT_ECC : PRS_RSN_COMMIT_CRC;
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED && reason == want,
              std::string(name) + ": commit of the bad seal rejected with " + reason_name(want) + " (COMMIT_STATUS " +
                  hex(status) + ")");
    const uint64_t step = two_bits ? rises.err_major : rises.err_minor;
    env.check(step != 0, std::string(name) + ": the shadow read is logged (" + (two_bits ? "err_major" : "err_minor") + ")");
    if (!step) return;
    if (calibrate) {
      latency = int64_t(step) - int64_t(commit_access);
      b.check_reg(count_reg, 1, std::string(name) + " counts the read alone, " + std::to_string(latency) +
                                    " cycles after the COMMIT access phase");
      continue;
    }
    // the count steps at the edge of cycle `step`, the clear at the end of its access phase
    const bool kept = step >= clear_access + 1;
    hits_kept += step == clear_access + 1;
    hits_removed += step == clear_access;
    b.check_reg(count_reg, kept ? 1 : 0,
                std::string(name) + " written in access phase " + std::to_string(clear_access) + ", report counted at " +
                    std::to_string(step) + " (presented at " + std::to_string(step - 3) + "), " +
                    (kept ? "kept" : "removed"));
  }
  env.check(hits_kept > 0 && hits_removed > 0,
            std::string(name) + ": the sweep placed the report two and three cycles before the access phase");
}

void meet_regs_case(Bench &b) {
  Env &env = b.env;
  env.reset_all();
  std::shared_ptr<Rises> rises = watch_rises(env);
  env.check(b.host.configure() == 0, "layout registers written");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);

  // read-only registers ignore writes, write-only registers read 0
  const uint32_t read_only[] = {PRS_ID,           PRS_VERSION,         PRS_STATUS,          PRS_RING_HEAD,
                                PRS_COMMIT_STATUS, PRS_SLOT_STATE,     PRS_FRAME_COUNT,     PRS_ERR_MINOR_COUNT,
                                PRS_ERR_MAJOR_COUNT, PRS_ERR_LAST_MINOR, PRS_ERR_LAST_MAJOR, PRS_ECC_LAST,
                                PRS_FRAMES_DONE,  PRS_FRAMES_ABORTED,  PRS_FRAMES_DROPPED,  PRS_DET_DROPPED,
                                PRS_AXI_ERRORS,   PRS_ERR_FIRST_MINOR, PRS_ERR_FIRST_MAJOR};
  for (uint32_t addr : read_only) {
    const uint32_t before = b.reg(addr);
    env.check(!env.apb.write(addr, ~before), "write to read-only " + hex(addr) + " without PSLVERR");
    b.check_reg(addr, before, "read-only " + hex(addr) + " unchanged by a write");
  }
  for (uint32_t addr : {PRS_COMMIT, PRS_ERR_CLEAR}) {
    uint32_t data = 0xDEAD;
    const bool error = env.apb.read(addr, data);
    env.check(!error && data == 0, "read of write-only " + hex(addr) + " returns 0 without PSLVERR (" + hex(data) + ")");
  }
  env.check(!env.top->err_minor && !env.top->err_major && !env.top->irq_error, "no error logged by these accesses");

  // ECC count writes around a report, while no slot is armed; every word of the checked slot is written
  // first, because the shadow RAM starts unknown
  const SlotSetup setup = prepare_slot(small_profile(), b.host.layout.steer(0));
  env.check(b.host.write_image(1, setup.image) == 0, "slot 1 image written");
  ecc_count_sweep(b, *rises, false);
  ecc_count_sweep(b, *rises, true);

  // slot 0 armed, so shadow writes to it and commits naming it are refused
  const uint32_t armed = b.host.load_slot(0, setup);
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 0 armed (" + hex(armed) + ")");

  // refused shadow write alone: when the ERROR bit and the error outputs move
  quiet(env);
  rises->arm();
  uint64_t trigger = env.core_cycle + 1;
  env.check(env.apb.write(PRS_SHADOW(0, 5), 1), "shadow write to the armed slot gets PSLVERR");
  env.run_core(20);
  const uint64_t log_latency = rises->err_minor - trigger;
  const int64_t irq_after_log = int64_t(rises->irq_error) - int64_t(rises->err_minor);
  env.check(rises->err_minor && rises->irq_error, "refused shadow write logs APB_BUSY_SLOT: err_minor at +" +
                                                      std::to_string(log_latency) + ", irq_error " +
                                                      std::to_string(irq_after_log) + " cycles after err_minor");
  env.check((b.reg(PRS_ERR_LAST_MINOR) & PRS_ERR_REASON_MASK) == PRS_RSN_APB_BUSY_SLOT, "ERR_LAST_MINOR APB_BUSY_SLOT");

  // IRQ_STATUS.ERROR cleared around the cycle the refused write sets it
  unsigned hits = 0;
  for (unsigned gap = 0; gap <= 6; ++gap) {
    quiet(env);
    rises->arm();
    trigger = env.core_cycle + 1;
    env.apb.write(PRS_SHADOW(0, 5), 1);
    uint64_t access = trigger + 2 + gap;
    write_at(env, access, PRS_IRQ_STATUS, PRS_IRQ_ERROR);
    env.run_core(20);
    if (!rises->err_minor) {
      env.check(false, "refused shadow write logged");
      continue;
    }
    // the bit is set at the edge before irq_error rises; the clear acts at the end of its access phase
    const uint64_t set_edge = rises->err_minor + irq_after_log - 1;
    const bool stays = set_edge >= access + 1;
    hits += set_edge == access + 1;
    const uint32_t status = b.reg(PRS_IRQ_STATUS);
    env.check(bool(status & PRS_IRQ_ERROR) == stays && bool(env.top->irq_error) == stays,
              "IRQ_STATUS.ERROR cleared in access phase " + std::to_string(access) + ", set by the log at edge " +
                  std::to_string(set_edge) + ": " + (stays ? "stays set" : "cleared") + " (IRQ_STATUS " + hex(status) +
                  ", irq_error " + std::to_string(env.top->irq_error) + ")");
  }
  env.check(hits > 0, "IRQ_STATUS.ERROR: a clear met the event in one cycle");

  // IRQ_STATUS.PROFILE cleared around a commit rejected at the request
  quiet(env);
  rises->arm();
  trigger = env.core_cycle + 1;
  env.apb.write(PRS_COMMIT, 0);
  env.run_core(20);
  const uint32_t busy = b.reg(PRS_COMMIT_STATUS);
  env.check((busy & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                ((busy & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_BUSY,
            "COMMIT naming the armed slot rejected with COMMIT_BUSY (" + hex(busy) + ")");
  const uint64_t profile_latency = rises->irq_profile ? rises->irq_profile - 1 - trigger : 0;
  env.check(rises->irq_profile != 0, "rejection raises irq_profile, bit set at the edge " +
                                         std::to_string(profile_latency) + " cycles after the COMMIT access phase");
  hits = 0;
  for (unsigned gap = 0; gap <= 4; ++gap) {
    quiet(env);
    rises->arm();
    trigger = env.core_cycle + 1;
    env.apb.write(PRS_COMMIT, 0);
    uint64_t access = trigger + 2 + gap;
    write_at(env, access, PRS_IRQ_STATUS, PRS_IRQ_PROFILE);
    env.run_core(20);
    const uint64_t set_edge = trigger + profile_latency;
    const bool stays = set_edge >= access + 1;
    hits += set_edge == access + 1;
    const uint32_t status = b.reg(PRS_IRQ_STATUS);
    env.check(bool(status & PRS_IRQ_PROFILE) == stays && bool(env.top->irq_profile) == stays,
              "IRQ_STATUS.PROFILE cleared in access phase " + std::to_string(access) + ", set at edge " +
                  std::to_string(set_edge) + ": " + (stays ? "stays set" : "cleared") + " (IRQ_STATUS " + hex(status) + ")");
  }
  if (!hits)
    std::printf("note: the PROFILE bit of a request rejected at the COMMIT write is set %llu cycles after its access "
                "phase, before the earliest following access phase, so no clear meets it\n",
                (unsigned long long)profile_latency);

  // counter read, read-only write and write-only read in the cycle the minor count steps
  enum Kind { kRead, kWriteCount, kReadClear };
  const char *kind_names[] = {"ERR_MINOR_COUNT read", "ERR_MINOR_COUNT write", "ERR_CLEAR read"};
  for (Kind kind : {kRead, kWriteCount, kReadClear}) {
    hits = 0;
    for (unsigned gap = 0; gap <= log_latency; ++gap) {
      quiet(env);
      rises->arm();
      trigger = env.core_cycle + 1;
      env.apb.write(PRS_SHADOW(0, 5), 1);
      uint64_t access = trigger + 2 + gap;
      uint32_t data = 0xDEAD;
      bool error = false;
      if (kind == kWriteCount)
        error = write_at(env, access, PRS_ERR_MINOR_COUNT, 0x5A5A5A5Au);
      else
        error = read_at(env, access, kind == kRead ? PRS_ERR_MINOR_COUNT : PRS_ERR_CLEAR, data);
      env.run_core(12);
      const uint64_t step = rises->err_minor;
      if (!step) {
        env.check(false, std::string(kind_names[kind]) + ": refused shadow write logged");
        continue;
      }
      hits += step == access + 1;
      const std::string where = std::string(kind_names[kind]) + " in access phase " + std::to_string(access) +
                                ", count steps at edge " + std::to_string(step);
      if (kind == kRead) {
        const uint32_t want = step <= access ? 1 : 0;
        env.check(!error && data == want, where + ": reads " + std::to_string(want) + " (seen " + hex(data) + ")");
      } else if (kind == kWriteCount) {
        env.check(!error, where + ": no PSLVERR");
        b.check_reg(PRS_ERR_MINOR_COUNT, 1, where + ": count unchanged by the write and stepped once");
      } else {
        env.check(!error && data == 0, where + ": reads 0 without PSLVERR (" + hex(data) + ")");
        b.check_reg(PRS_ERR_MINOR_COUNT, 1, where + ": the read cleared nothing");
        env.check(env.top->err_minor, where + ": err_minor still high");
      }
    }
    env.check(hits > 0, std::string(kind_names[kind]) + ": an access phase met the count step");
  }
}

CaseRegistration meet_regs_registration("meet_regs", meet_regs_case, Layout(), 200000);

}  // namespace

}  // namespace prs_tb
