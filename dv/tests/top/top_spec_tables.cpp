#include <array>
#include <cstdio>
#include <deque>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct TableSite {
  unsigned slot;
  unsigned ram;
  unsigned inst;
  bool two_bits;
};

std::string site_text(const TableSite &site) {
  return std::string(site.two_bits ? "double-bit " : "single-bit ") + (site.ram == PRS_RAM_IQ ? "IQ" : "CAL") +
         " instance " + std::to_string(site.inst) + " in slot " + std::to_string(site.slot);
}

void clear_log(Bench &b) {
  Env &env = b.env;
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.apb.write(PRS_ECC_CORR_COUNT, 0);
  env.apb.write(PRS_ECC_UNCORR_COUNT, 0);
  env.apb.write(PRS_IRQ_STATUS, 0xF);
  env.run_core(4);
}

// ECC_LAST names the RAM, instance and kind, and a table address in the slot whose index the instance
// holds (receiver 4 j + p of IQ instance p, channel 8 j + k of CAL instance k)
void check_last(Bench &b, const TableSite &site, const prs::Profile &profile, const std::string &who) {
  const uint32_t last = b.reg(PRS_ECC_LAST);
  const unsigned ram = last & PRS_ECC_RAM_MASK;
  const unsigned inst = (last & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
  const unsigned address = last >> PRS_ECC_ADDR_SHIFT;
  const unsigned index = address & 0x1FF;
  const bool iq = site.ram == PRS_RAM_IQ;
  const unsigned entries = iq ? 16 : profile.C;
  const bool index_ok = index < entries && index % (iq ? 4 : 8) == site.inst;
  b.env.check(ram == site.ram && inst == site.inst && bool(last & PRS_ECC_DOUBLE) == site.two_bits,
              who + ": ECC_LAST names the injected instance and kind (" + hex(last) + ")");
  b.env.check(((address >> 9) & 3) == site.slot && (address >> 11) == 0 && index_ok,
              who + ": ECC_LAST table address in slot " + std::to_string(site.slot) + ", index held by instance " +
                  std::to_string(site.inst) + " (" + hex(address) + ")");
}

// a consistent pair: the second count read between two equal reads of the first
void read_pair(Bench &b, uint32_t first_addr, uint32_t second_addr, uint32_t &first, uint32_t &second) {
  for (unsigned k = 0; k < 50; ++k) {
    first = b.reg(first_addr);
    second = b.reg(second_addr);
    if (b.reg(first_addr) == first) return;
  }
}

// Each site is injected into the table load of its slot. A single-bit error must leave the slot's frame
// exact, counted and logged as minor. A double-bit error aborts exactly the first frame on the slot with
// ECC_TABLE and that frame's number, and the next frame on the slot must be exact.
void run_sites(Bench &b, const std::vector<TableSite> &sites) {
  Env &env = b.env;
  b.full = true;
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;
  static std::deque<SlotSetup> setups;
  std::array<const SlotSetup *, 4> setup{};
  for (unsigned s = 0; s < 4; ++s) {
    setups.push_back(prepare_slot(profile, b.host.layout.steer(s)));
    setup[s] = &setups.back();
  }
  b.bring_up_empty();
  std::array<bool, 4> written{};
  uint64_t seed = 3100;
  const uint64_t limit = 300000;

  for (const TableSite &site : sites) {
    const std::string who = site_text(site);
    const SlotSetup &slot_setup = *setup[site.slot];
    b.wait_frames(limit);
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), site.slot) == PRS_SLOT_IDLE; }, 20000),
              who + ": slot IDLE");
    if (!written[site.slot]) {
      b.host.place_steer(slot_setup);
      env.check(b.host.write_image(site.slot, slot_setup.image) == 0, who + ": image written");
      written[site.slot] = true;
    }
    clear_log(b);
    const uint32_t aborted = b.reg(PRS_FRAMES_ABORTED), done = b.reg(PRS_FRAMES_DONE);

    // the load of the slot takes the injection
    env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | (site.two_bits ? PRS_ECC_DOUBLE : 0) | PRS_ECC_INJECT_INST(site.inst) | site.ram);
    b.host.commit(site.slot, slot_setup.seal);
    const uint32_t status = b.host.wait_commit();
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot armed (" + hex(status) + ")");
    const bool taken = (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0;
    env.check(taken, who + ": injection taken by the table load");
    if (!taken) {
      env.apb.write(PRS_ECC_INJECT, 0);
      continue;
    }

    if (!site.two_bits) {
      b.push_good(site.slot, slot_setup, simple_scene(seed++, 3), who + ", frame reading the corrected word");
      b.wait_frames(limit);
      uint32_t corr = 0, minor = 0;
      read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
      env.check(corr >= 1 && minor == corr, who + ": corrected reads counted (" + std::to_string(corr) +
                                                ") and each logged as minor ECC_CORR (" + std::to_string(minor) + ")");
      const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR);
      env.check((first & PRS_ERR_REASON_MASK) == PRS_RSN_ECC_CORR, who + ": ERR_FIRST_MINOR ECC_CORR (" + hex(first) + ")");
      env.check(b.reg(PRS_ECC_UNCORR_COUNT) == 0 && b.reg(PRS_ERR_MAJOR_COUNT) == 0, who + ": no uncorrectable read");
      check_last(b, site, slot_setup.profile, who);
      env.check(env.top->err_minor && !env.top->err_major, who + ": err_minor high, err_major low");
      b.check_reg(PRS_FRAMES_ABORTED, aborted, who + ": no frame aborted");
      b.check_reg(PRS_FRAMES_DONE, done + 1, who + ": the frame done");
      std::printf("  %s: %u corrected reads\n", who.c_str(), corr);
      continue;
    }

    // the victim is the first frame on the slot, the frame after it reads the rewritten word
    FrameSamples victim_samples = make_frame(slot_setup.profile, simple_scene(seed++, 3));
    push_frame(env.src, victim_samples);
    const uint16_t victim = b.next_frame++;
    b.expect_closed(victim, site.slot, prs::kAborted, PRS_RSN_ECC_TABLE, who + ", victim");
    b.push_good(site.slot, slot_setup, simple_scene(seed++, 3), who + ", frame after the victim");
    b.wait_frames(limit);
    uint32_t uncorr = 0, major = 0;
    read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
    const uint32_t want = PRS_RSN_ECC_TABLE | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT);
    const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR), last = b.reg(PRS_ERR_LAST_MAJOR);
    env.check(first == want && last == want,
              who + ": ERR_FIRST_MAJOR and ERR_LAST_MAJOR ECC_TABLE of frame " + std::to_string(victim) + " (" + hex(first) +
                  ", " + hex(last) + ")");
    b.check_reg(PRS_ECC_CORR_COUNT, 0, who + ": no corrected read");
    check_last(b, site, slot_setup.profile, who);
    env.check(env.top->err_major, who + ": err_major high");
    b.check_reg(PRS_FRAMES_ABORTED, aborted + 1, who + ": exactly the victim aborted");
    b.check_reg(PRS_FRAMES_DONE, done + 1, who + ": the frame after it done");
    std::printf("  %s: %u uncorrectable reads\n", who.c_str(), uncorr);
  }
  b.wait_frames(limit);
  b.check_src_ready("table slots");
}

// one injection of each kind in CI, in slots 1 and 2; with --opt all=1 every slot takes both kinds
std::vector<TableSite> sites_for(unsigned ram, std::initializer_list<TableSite> ci) {
  if (!case_option("all", 0)) return ci;
  std::vector<TableSite> all;
  const unsigned count = ram == PRS_RAM_IQ ? 4 : 8;
  for (bool two_bits : {true, false})
    for (unsigned slot = 1; slot <= 3; ++slot) all.push_back(TableSite{slot, ram, (slot + 4 * two_bits) % count, two_bits});
  return all;
}

void spec_table_iq_slots_case(Bench &b) {
  run_sites(b, sites_for(PRS_RAM_IQ, {{1, PRS_RAM_IQ, 1, true}, {2, PRS_RAM_IQ, 2, false}}));
}

void spec_table_cal_slots_case(Bench &b) {
  run_sites(b, sites_for(PRS_RAM_CAL, {{1, PRS_RAM_CAL, 6, false}, {2, PRS_RAM_CAL, 1, true}}));
}

CaseRegistration spec_table_iq_slots_registration("spec_table_iq_slots", spec_table_iq_slots_case, Layout(), 400000);
CaseRegistration spec_table_cal_slots_registration("spec_table_cal_slots", spec_table_cal_slots_case, Layout(), 400000);

}  // namespace

}  // namespace prs_tb
