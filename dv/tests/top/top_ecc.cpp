#include <algorithm>
#include <cstdio>
#include <deque>

#include "top_safety.h"

namespace prs_tb {

namespace {

const char *ram_name(unsigned ram) {
  static const char *names[] = {"SHADOW",    "RWIN",      "DWIN",     "CAL",       "IQ",        "reserved 5",
                                "RFFT_DLY",  "RFFT_REO",  "CUBE_BUF", "DFFT_CT",   "DFFT_DLY",  "DFFT_TR",
                                "CFAR_LINE", "CFAR_DET",  "ANGLE_VEC", "ANGLE_ACC", "POST_BUF",  "AXI_WBUF",
                                "reserved 18", "reserved 19", "DFFT_WBUF", "ANGLE_STR", "ANGLE_DSC", "CFAR_FOLD",
                                "CFAR_BAND"};
  return ram < 25 ? names[ram] : "?";
}

uint32_t inject_word(const RamSite &site, bool two_bits) {
  return PRS_ECC_ARM | (two_bits ? PRS_ECC_DOUBLE : 0) | PRS_ECC_INJECT_INST(site.inst) | site.ram;
}

// run while good frames keep flowing; the ring is read every call
struct Runner {
  Bench &b;
  PortWatch &watch;
  const std::vector<Scene> &scenes;
  size_t next_scene = 0;
  bool feeding = true;
  // one frame at a time, for runs whose sites are all taken by the first frame
  bool paced = false;
  std::string label;

  void feed() {
    if (!feeding || b.expected.size() >= (paced ? 1u : 2u) || b.env.src.queue.size() > 64) return;
    b.push_good(watch.slot, *watch.setup, scenes[next_scene++ % scenes.size()], label);
  }
  void advance(uint64_t cycles) {
    const uint64_t end = b.env.core_cycle + cycles;
    while (b.env.core_cycle < end) {
      b.env.run_core(std::min<uint64_t>(256, end - b.env.core_cycle));
      feed();
    }
    b.service();
  }
  bool wait_for(const std::function<bool()> &done, uint64_t limit) {
    const uint64_t start = b.env.core_cycle;
    while (!done()) {
      if (b.env.core_cycle - start > limit) return false;
      advance(128);
    }
    return true;
  }
};

// a consistent pair: the second count read between two equal reads of the first
void read_pair(Bench &b, uint32_t first_addr, uint32_t second_addr, uint32_t &first, uint32_t &second) {
  for (unsigned k = 0; k < 50; ++k) {
    first = b.reg(first_addr);
    second = b.reg(second_addr);
    if (b.reg(first_addr) == first) return;
  }
}

void clear_log(Bench &b) {
  b.env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  b.env.apb.write(PRS_ECC_CORR_COUNT, 0);
  b.env.apb.write(PRS_ECC_UNCORR_COUNT, 0);
  b.env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR);
  b.env.run_core(4);
}

void check_last(Bench &b, const RamSite &site, bool two_bits, const std::string &who, int slot = -1) {
  const uint32_t last = b.reg(PRS_ECC_LAST);
  const unsigned ram = last & PRS_ECC_RAM_MASK;
  const unsigned inst = (last & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
  const bool uncorr = (last & PRS_ECC_DOUBLE) != 0;
  b.env.check(ram == site.ram && inst == site.inst && uncorr == two_bits,
              who + ": ECC_LAST names " + ram_name(site.ram) + " instance " + std::to_string(site.inst) +
                  (two_bits ? ", uncorrectable" : ", corrected") + " (" + hex(last) + ")");
  if (slot >= 0) {
    const unsigned address = last >> PRS_ECC_ADDR_SHIFT;
    b.env.check(((address >> 9) & 3) == unsigned(slot) && (address >> 11) == 0,
                who + ": ECC_LAST table address in slot " + std::to_string(slot) + " (" + hex(address) + ")");
  }
}

}  // namespace

std::string site_name(const RamSite &site) {
  return std::string(ram_name(site.ram)) + " instance " + std::to_string(site.inst);
}

PortWatch::PortWatch(Bench &b, const SlotSetup &s) : bench(b), setup(&s) {
  Env &env = b.env;
  env.src.on_accept = [this](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) {
      frame_starts++;
      beats_in_frame = 0;
    }
    beats_in_frame++;
  };
  env.axi.on_read_addr = [this](uint64_t addr, unsigned, uint32_t user) {
    FramePorts &f = frames[uint16_t(user & 0xFFFF)];
    const uint64_t now = bench.env.core_cycle;
    int half = -1;
    if (in_range_cube(addr, half) && !f.first_doppler_read) f.first_doppler_read = now;
    if (in_rd_cube(addr, half) && !f.first_gather) f.first_gather = now;
    if (in_steer(addr) && !f.first_steer_read) f.first_steer_read = now;
    if (addr == setup->profile.steer_base && ++f.steer_streams == 2) f.second_steer_stream = now;
  };
  env.axi.on_write_addr = [this](uint64_t addr, unsigned, uint32_t user) {
    FramePorts &f = frames[uint16_t(user & 0xFFFF)];
    if (in_ring(addr) && !f.first_ring_write) f.first_ring_write = bench.env.core_cycle;
  };
}

PortWatch::~PortWatch() {
  bench.env.src.on_accept = nullptr;
  bench.env.axi.on_read_addr = nullptr;
  bench.env.axi.on_write_addr = nullptr;
}

bool PortWatch::in_range_cube(uint64_t addr, int &half) const {
  const Layout &l = bench.host.layout;
  for (int h = 0; h < 2; ++h)
    if (addr >= l.half[h] && addr < l.half[h] + setup->profile.rd_base) {
      half = h;
      return true;
    }
  return false;
}

bool PortWatch::in_rd_cube(uint64_t addr, int &half) const {
  const Layout &l = bench.host.layout;
  for (int h = 0; h < 2; ++h)
    if (addr >= l.half[h] + setup->profile.rd_base && addr < l.half[h] + setup->profile.footprint) {
      half = h;
      return true;
    }
  return false;
}

bool PortWatch::in_steer(uint64_t addr) const {
  const Layout &l = bench.host.layout;
  return addr >= l.steer_base && addr < l.steer_base + 4 * 0x100000ull;
}

bool PortWatch::in_ring(uint64_t addr) const {
  const Layout &l = bench.host.layout;
  return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
}

void check_crowded(Bench &bench, const SlotSetup &setup, const std::vector<Scene> &scenes, unsigned count) {
  for (const Scene &scene : scenes) {
    const prs::FrameOutput model = prs::run_frame(setup.profile, setup.steer, frame_chirps(make_frame(setup.profile, scene)), 0, 0);
    const size_t kept = model.cfar.detections.size();
    bench.env.check(kept >= count && model.cfar.over_max == 0,
                    "scene " + std::to_string(scene.seed) + ": model keeps " + std::to_string(kept) + " detections, at least " +
                        std::to_string(count) + ", and drops " + std::to_string(model.cfar.over_max) + " by max_dets");
  }
}

namespace {

void single_chain(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites, const std::vector<Scene> &scenes,
                  uint64_t site_limit, bool paced) {
  Env &env = b.env;
  Runner run{b, watch, scenes};
  run.paced = paced;
  run.label = "frame under single-bit injections";
  clear_log(b);
  unsigned total = 0;
  int last_batch_frame = -1;
  for (const RamSite &site : sites) {
    const std::string who = "single-bit " + site_name(site);
    if (site.phase == Phase::Steer) {
      // one site per full batch, armed as the batch starts
      int frame = -1;
      run.wait_for([&] {
        for (const auto &f : watch.frames)
          if (f.second.second_steer_stream && int(f.first) > last_batch_frame) frame = f.first;
        return frame >= 0;
      }, site_limit);
      last_batch_frame = frame;
    }
    const uint32_t corr_before = b.reg(PRS_ECC_CORR_COUNT);
    const uint32_t uncorr_before = b.reg(PRS_ECC_UNCORR_COUNT);
    env.apb.write(PRS_ECC_INJECT, inject_word(site, false));
    const bool taken = run.wait_for([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, site_limit);
    env.check(taken, who + ": injection taken by a write within " + std::to_string(site_limit) + " cycles");
    if (!taken) {
      env.apb.write(PRS_ECC_INJECT, 0);
      continue;
    }
    // the frame that wrote the last word also reads it
    if (&site == &sites.back()) run.feeding = false;
    const bool counted = run.wait_for([&] { return b.reg(PRS_ECC_CORR_COUNT) > corr_before; }, site_limit);
    env.check(counted, who + ": corrected read counted in ECC_CORR_COUNT");
    if (!counted) continue;
    // a word read several times (line buffers, lane vectors) is given time to leave the window
    run.advance(600);
    uint32_t settled = b.reg(PRS_ECC_CORR_COUNT);
    for (unsigned k = 0; k < 20 && settled > corr_before + 1; ++k) {
      run.advance(4000);
      const uint32_t now = b.reg(PRS_ECC_CORR_COUNT);
      if (now == settled) break;
      settled = now;
    }
    uint32_t corr = 0, minor = 0;
    read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
    check_last(b, site, false, who);
    env.check(b.reg(PRS_ECC_UNCORR_COUNT) == uncorr_before && b.reg(PRS_ERR_MAJOR_COUNT) == 0,
              who + ": no uncorrectable read and no major error");
    env.check(minor == corr, who + ": ERR_MINOR_COUNT equals ECC_CORR_COUNT (" + std::to_string(minor) + ", " +
                                 std::to_string(corr) + ")");
    const uint32_t last_minor = b.reg(PRS_ERR_LAST_MINOR);
    env.check((last_minor & PRS_ERR_REASON_MASK) == PRS_RSN_ECC_CORR, who + ": ERR_LAST_MINOR ECC_CORR (" + hex(last_minor) + ")");
    env.check(env.top->err_minor && !env.top->err_major, who + ": err_minor high, err_major low");
    std::printf("  %s: %u corrected reads\n", who.c_str(), corr - corr_before);
    total += corr - corr_before;
  }
  run.feeding = false;
  b.wait_frames(1500000);
  const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR);
  env.check((first & PRS_ERR_REASON_MASK) == PRS_RSN_ECC_CORR, "ERR_FIRST_MINOR ECC_CORR (" + hex(first) + ")");
  env.check((b.reg(PRS_IRQ_STATUS) & PRS_IRQ_ERROR) && env.top->irq_error, "IRQ_STATUS.ERROR and irq_error set");
  env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, "ECC_INJECT not armed after the single-bit run");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "no frame aborted by a corrected error");
  std::printf("  %zu sites, %u corrected reads\n", sites.size(), total);
}

}  // namespace

void inject_single_chain(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites, const std::vector<Scene> &scenes,
                         uint64_t site_limit) {
  single_chain(b, watch, sites, scenes, site_limit, false);
}

void inject_double_each(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites, const std::vector<Scene> &scenes,
                        uint64_t site_limit) {
  Env &env = b.env;
  Runner run{b, watch, scenes};
  run.feeding = false;
  unsigned scene = 0;
  auto pending = [&](uint16_t frame) {
    for (const Expect &e : b.expected)
      if (e.frame == frame) return true;
    return false;
  };
  auto closed = [&] { return b.reg(PRS_FRAMES_DONE) + b.reg(PRS_FRAMES_ABORTED) + b.reg(PRS_FRAMES_DROPPED); };
  for (const RamSite &site : sites) {
    const std::string who = "double-bit " + site_name(site);
    const bool overlap = site.phase == Phase::Capture || site.phase == Phase::Doppler;
    // Every range FFT delay line holds samples of every chirp, so the victim of a delay-line word is
    // aborted on the first try at every size. Its outcome is read from the counters, so that a word
    // reported without a frame fails with its log.
    const bool maybe_empty = site.ram == PRS_RAM_RFFT_DLY;
    const unsigned attempts = 1;
    bool aborted = false;
    for (unsigned attempt = 1; attempt <= attempts && !aborted; ++attempt) {
      b.wait_frames(1500000);
      clear_log(b);
      env.check(!env.top->err_major && !env.top->err_minor && !env.top->irq_error, who + ": error pair low after the clear");
      const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
      const uint32_t closed_before = closed();

      // the victim, then the frame that must come out exact
      const unsigned reason = site.table ? PRS_RSN_ECC_TABLE : PRS_RSN_ECC_DATA;
      uint16_t victim;
      if (maybe_empty) {
        victim = b.push_good(watch.slot, *watch.setup, scenes[scene++ % scenes.size()], who + ", victim");
      } else {
        FrameSamples victim_samples = make_frame(watch.setup->profile, scenes[scene++ % scenes.size()]);
        push_frame(env.src, victim_samples);
        victim = b.next_frame++;
        b.expect_closed(victim, watch.slot, prs::kAborted, reason, who + ", victim");
      }
      if (overlap) b.push_good(watch.slot, *watch.setup, scenes[scene++ % scenes.size()], who + ", frame after");

      const uint64_t per_frame = uint64_t(watch.setup->profile.Nc) * watch.setup->profile.R * watch.setup->profile.D * 2;
      auto reached = [&] {
        const FramePorts &f = watch.frames[victim];
        switch (site.phase) {
          case Phase::Capture:
            return watch.frame_starts == uint64_t(victim) + 1 && watch.beats_in_frame >= per_frame / 3;
          case Phase::Doppler:
            return f.first_doppler_read && env.core_cycle >= f.first_doppler_read + 3000;
          case Phase::Gather:
            return f.first_gather != 0;
          case Phase::Steer:
            return f.second_steer_stream != 0;
        }
        return false;
      };
      const bool phase = run.wait_for(reached, site_limit);
      env.check(phase, who + ": victim frame " + std::to_string(victim) + " reached the unit");
      env.apb.write(PRS_ECC_INJECT, inject_word(site, true));
      const bool taken = run.wait_for([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, site_limit);
      env.check(taken, who + ": injection taken by a write");
      if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
      if (maybe_empty) {
        // the outcome is read from the counters before the victim's record is polled
        const uint64_t start = env.core_cycle;
        while (closed() == closed_before && env.core_cycle - start < 1500000) env.run_core(256);
        if (b.reg(PRS_FRAMES_ABORTED) > aborted_before) {
          for (Expect &e : b.expected)
            if (e.frame == victim) {
              e.status = prs::kAborted;
              e.reason = reason;
            }
        } else {
          uint32_t uncorr = 0, major = 0;
          read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
          const uint32_t last = b.reg(PRS_ERR_LAST_MAJOR);
          check_last(b, site, true, who);
          env.check(uncorr == 1 && major == 1 && (last & PRS_ERR_REASON_MASK) == reason,
                    who + ": victim frame " + std::to_string(victim) + " not aborted, its word held no sample; " +
                        std::to_string(uncorr) + " uncorrectable read logged as major " + reason_name(reason) + " (" +
                        hex(last) + ")");
          b.wait_frames(1500000);
          std::printf("  %s: try %u landed on a word without a sample\n", who.c_str(), attempt);
          continue;
        }
      }
      const bool done = run.wait_for([&] { return !pending(victim); }, 1500000);
      env.check(done, who + ": victim frame " + std::to_string(victim) + " recorded");
      if (!overlap) {
        b.push_good(watch.slot, *watch.setup, scenes[scene++ % scenes.size()], who + ", frame after");
        b.wait_frames(1500000);
      }

      uint32_t uncorr = 0, major = 0;
      read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
      env.check(uncorr >= 1 && major == uncorr,
                who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) + " at least 1 and equal to ERR_MAJOR_COUNT " +
                    std::to_string(major));
      check_last(b, site, true, who);
      const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR), last = b.reg(PRS_ERR_LAST_MAJOR);
      const uint32_t want = reason | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT);
      env.check(first == want, who + ": ERR_FIRST_MAJOR " + reason_name(reason) + " of frame " + std::to_string(victim) + " (" +
                                   hex(first) + ")");
      env.check(last == want, who + ": ERR_LAST_MAJOR the same (" + hex(last) + ")");
      env.check(env.top->err_major && env.top->irq_error, who + ": err_major and irq_error high");
      env.check(b.reg(PRS_FRAMES_ABORTED) == aborted_before + 1, who + ": exactly one frame aborted");
      std::printf("  %s: %u uncorrectable reads\n", who.c_str(), uncorr);
      aborted = true;
    }
    env.check(aborted, who + ": victim frame aborted");
  }
  b.wait_frames(1500000);
}

void inject_tables(Bench &b, const std::vector<RamSite> &sites, const prs::Profile &profile, const std::vector<Scene> &scenes,
                   const std::vector<RamSite> *double_sites, unsigned first_slot) {
  Env &env = b.env;
  static std::deque<SlotSetup> setups;
  const SlotSetup *slot_setup[2];
  for (unsigned s = 0; s < 2; ++s) {
    setups.push_back(prepare_slot(profile, b.host.layout.steer(s)));
    slot_setup[s] = &setups.back();
  }
  unsigned current = 1 - first_slot, scene = 0;
  const uint64_t limit = 300000;
  for (bool two_bits : {false, true})
    for (const RamSite &site : two_bits && double_sites ? *double_sites : sites) {
      const std::string who = std::string(two_bits ? "double-bit " : "single-bit ") + site_name(site);
      const unsigned next = 1 - current;
      b.wait_frames(limit);
      env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), next) == PRS_SLOT_IDLE; }, 100000),
                who + ": slot " + std::to_string(next) + " IDLE");
      clear_log(b);

      // the load of the slot takes the injection
      env.apb.write(PRS_ECC_INJECT, inject_word(site, two_bits));
      const uint32_t status = b.host.load_slot(next, *slot_setup[next]);
      env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot " + std::to_string(next) + " armed (" + hex(status) + ")");
      const bool taken = (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0;
      env.check(taken, who + ": injection taken by the table load");
      if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
      current = next;

      if (!two_bits) {
        // the second frame reads the same corrected word again and runs with --opt all=1 only
        b.push_good(next, *slot_setup[next], scenes[scene++ % scenes.size()], who + ", first frame");
        if (case_option("all", 0)) b.push_good(next, *slot_setup[next], scenes[scene++ % scenes.size()], who + ", second frame");
        b.wait_frames(limit);
        uint32_t corr = 0, minor = 0;
        read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
        env.check(corr >= 1 && minor == corr, who + ": corrected reads counted (" + std::to_string(corr) +
                                                  ") and each logged as minor (" + std::to_string(minor) +
                                                  ", ERR_FIRST_MINOR " + hex(b.reg(PRS_ERR_FIRST_MINOR)) + ")");
        env.check(b.reg(PRS_ECC_UNCORR_COUNT) == 0 && b.reg(PRS_ERR_MAJOR_COUNT) == 0, who + ": no uncorrectable read");
        check_last(b, site, false, who, int(next));
        env.check(env.top->err_minor && !env.top->err_major, who + ": err_minor high, err_major low");
        std::printf("  %s: %u corrected reads\n", who.c_str(), corr);
        continue;
      }

      // victim alone, then the frame that reads the repaired word
      FrameSamples victim_samples = make_frame(slot_setup[next]->profile, scenes[scene++ % scenes.size()]);
      push_frame(env.src, victim_samples);
      const uint16_t victim = b.next_frame++;
      b.expect_closed(victim, next, prs::kAborted, PRS_RSN_ECC_TABLE, who + ", victim");
      b.wait_frames(limit);
      uint32_t uncorr = 0, major = 0;
      read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
      env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                    " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
      check_last(b, site, true, who, int(next));
      const uint32_t want = PRS_RSN_ECC_TABLE | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT);
      const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR);
      env.check(first == want, who + ": ERR_FIRST_MAJOR ECC_TABLE of frame " + std::to_string(victim) + " (" + hex(first) + ")");
      env.check(env.top->err_major, who + ": err_major high");
      b.push_good(next, *slot_setup[next], scenes[scene++ % scenes.size()], who + ", frame after the repair");
      b.wait_frames(limit);
      env.check(b.reg(PRS_ECC_UNCORR_COUNT) == uncorr && b.reg(PRS_ECC_CORR_COUNT) == 0,
                who + ": the repaired word reads clean in the next frame");
    }
}

// Lane RAMs: a batch writes every lane, so lanes are armed one after another as each takes its
// injection, from the start of a frame's first batch (vectors, gathered for the second batch) or
// its second batch (accumulators), and counted together.
void inject_single_lanes(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites, const std::vector<Scene> &scenes,
                         unsigned frames, bool paced) {
  Env &env = b.env;
  Runner run{b, watch, scenes};
  run.paced = paced;
  run.label = "frame under single-bit lane injections";
  clear_log(b);
  size_t next = 0;
  int last_frame = -1;
  for (unsigned attempt = 0; attempt < frames && next < sites.size(); ++attempt) {
    int frame = -1;
    run.wait_for([&] {
      for (const auto &f : watch.frames) {
        const uint64_t start = sites[next].phase == Phase::Steer ? f.second.second_steer_stream : f.second.first_steer_read;
        if (start && int(f.first) > last_frame) frame = f.first;
      }
      return frame >= 0;
    }, 300000);
    last_frame = frame;
    while (next < sites.size()) {
      env.apb.write(PRS_ECC_INJECT, inject_word(sites[next], false));
      const uint64_t armed = env.core_cycle;
      bool taken = false;
      while (!taken && env.core_cycle - armed < 8000) taken = (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0;
      if (!taken) {
        env.apb.write(PRS_ECC_INJECT, 0);
        break;
      }
      next++;
    }
  }
  env.check(next == sites.size(), "lane injections taken: " + std::to_string(next) + " of " + std::to_string(sites.size()) +
                                      " within " + std::to_string(frames) + " frames");
  run.feeding = false;
  b.wait_frames(1500000);
  uint32_t corr = 0, minor = 0;
  read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
  // a beam result is read back only as a peak neighbour, so an accumulator word may never be read
  const bool every_word_read = sites.empty() || sites[0].ram != PRS_RAM_ANGLE_ACC;
  env.check((every_word_read ? corr >= next : corr >= 1) && minor == corr,
            "lane injections: " + std::to_string(corr) + " corrected reads for " + std::to_string(next) +
                " words, each logged as minor (" + std::to_string(minor) + ")");
  const uint32_t last = b.reg(PRS_ECC_LAST);
  env.check(!sites.empty() && (last & PRS_ECC_RAM_MASK) == sites[0].ram && !(last & PRS_ECC_DOUBLE),
            "lane injections: ECC_LAST names " + std::string(ram_name(sites.empty() ? 0 : sites[0].ram)) + " (" + hex(last) + ")");
  b.check_reg(PRS_ECC_UNCORR_COUNT, 0, "lane injections: ECC_UNCORR_COUNT");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "lane injections: no frame aborted");
}

namespace {

std::vector<Scene> target_scenes(unsigned count, uint64_t seed) {
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < count; ++k) {
    scenes.push_back(simple_scene(seed + k, 3));
  }
  return scenes;
}

prs::Profile ecc_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  return p;
}

struct Group {
  std::vector<RamSite> sites;
  void add(unsigned ram, unsigned first, unsigned count, Phase phase, bool table = false) {
    for (unsigned k = first; k < first + count; ++k) sites.push_back(RamSite{ram, k, phase, table});
  }
};

// A double-bit victim of a Doppler size above 32 points on slot 0. A second frame of that size would take most
// of the run, so the frame after is the 32-point frame of slot 1, committed once the victim's frame start is taken.
void double_before_short_frame(Bench &b, PortWatch &watch, const RamSite &site, const std::vector<Scene> &scenes,
                               bool wait_idle = true) {
  Env &env = b.env;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(ecc_profile(), b.host.layout.steer(1)));
  const SlotSetup &after = setups.back();
  Runner run{b, watch, scenes};
  run.feeding = false;
  const std::string who = "double-bit " + site_name(site);
  if (wait_idle) b.wait_frames(1500000);
  clear_log(b);
  env.check(!env.top->err_major && !env.top->err_minor && !env.top->irq_error, who + ": error pair low after the clear");
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
  const uint64_t starts_before = watch.frame_starts;

  // victim on slot 0, then slot 1 armed for the frame after
  push_frame(env.src, make_frame(watch.setup->profile, scenes[0]));
  const uint16_t victim = b.next_frame++;
  b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who + ", victim");
  env.check(env.run_until([&] { return watch.frame_starts == starts_before + 1; }, 1500000), who + ": victim frame start taken");
  const uint32_t status = b.host.load_slot(1, after);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot 1 armed (" + hex(status) + ")");
  env.check(watch.frame_starts == starts_before + 1, who + ": slot 1 armed before the next frame start");
  // Behind a frame still in flight both cube halves stay owned until the victim is recorded, and a frame
  // started earlier would be dropped with NO_HALF.
  uint16_t next = 0;
  if (wait_idle) next = b.push_good(1, after, scenes[1], who + ", frame after on slot 1");

  const bool phase = run.wait_for([&] {
    const FramePorts &f = watch.frames[victim];
    return f.first_doppler_read && env.core_cycle >= f.first_doppler_read + 3000;
  }, 1200000);
  env.check(phase, who + ": victim frame " + std::to_string(victim) + " reached the unit");
  env.apb.write(PRS_ECC_INJECT, inject_word(site, true));
  const bool taken = run.wait_for([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, 1200000);
  env.check(taken, who + ": injection taken by a write");
  if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
  const bool done = run.wait_for([&] {
    return std::none_of(b.expected.begin(), b.expected.end(), [&](const Expect &e) { return e.frame == victim; });
  }, 1500000);
  env.check(done, who + ": victim frame " + std::to_string(victim) + " recorded");
  if (!wait_idle) next = b.push_good(1, after, scenes[1], who + ", frame after on slot 1");

  uint32_t uncorr = 0, major = 0;
  read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
  env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
  check_last(b, site, true, who);
  const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR), last = b.reg(PRS_ERR_LAST_MAJOR);
  const uint32_t want = PRS_RSN_ECC_DATA | (uint32_t(victim) << PRS_ERR_FRAME_SHIFT);
  env.check(first == want, who + ": ERR_FIRST_MAJOR ECC_DATA of frame " + std::to_string(victim) + " (" + hex(first) + ")");
  env.check(last == want, who + ": ERR_LAST_MAJOR the same (" + hex(last) + ")");
  env.check(env.top->err_major && env.top->irq_error, who + ": err_major and irq_error high");
  env.check(b.reg(PRS_FRAMES_ABORTED) == aborted_before + 1, who + ": exactly one frame aborted");
  std::printf("  %s: %u uncorrectable reads\n", who.c_str(), uncorr);

  env.check(b.wait_frames(1500000), who + ": frame " + std::to_string(next) + " after the victim recorded");
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": FRAMES_ABORTED after the frame after");
}

void run_data_group(Bench &b, const prs::Profile &profile, const Group &singles, const Group &doubles,
                    const std::vector<Scene> &scenes, uint64_t site_limit, bool paced = false, bool short_after = false) {
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(profile, b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  PortWatch watch(b, setup);
  if (!singles.sites.empty()) single_chain(b, watch, singles.sites, scenes, site_limit, paced);
  // slot 1 stays armed after the short frame, so it follows a single victim only
  if (short_after && doubles.sites.size() == 1)
    double_before_short_frame(b, watch, doubles.sites[0], scenes);
  else
    inject_double_each(b, watch, doubles.sites, scenes, site_limit);
  b.check_src_ready("injection run");
}

// range FFT delay lines and reorder buffer, cube writer buffer and the three write buffers of the port
Group front_sites() {
  Group g;
  g.add(PRS_RAM_RFFT_DLY, 0, 20, Phase::Capture);
  g.add(PRS_RAM_RFFT_REO, 0, 1, Phase::Capture);
  g.add(PRS_RAM_CUBE_BUF, 0, 1, Phase::Capture);
  g.add(PRS_RAM_AXI_WBUF, 0, 1, Phase::Capture);
  g.add(PRS_RAM_AXI_WBUF, 1, 1, Phase::Doppler);
  g.add(PRS_RAM_AXI_WBUF, 2, 1, Phase::Gather);
  return g;
}

Group part(const Group &all, size_t first, size_t last) {
  Group g;
  g.sites.assign(all.sites.begin() + first, all.sites.begin() + std::min(last, all.sites.size()));
  return g;
}

// the sites at the given positions of a part, or the whole part with --opt all=1
Group sampled(const Group &all, size_t first, size_t last, std::initializer_list<size_t> positions) {
  Group g;
  g.sites = sample_sites(part(all, first, last).sites, positions);
  return g;
}

// single-bit into every instance, double-bit into the first ten delay lines; a sample of each without
// --opt all=1
void ecc_front_case(Bench &b) {
  const Group all = front_sites();
  Group singles, doubles;
  singles.sites = sample_sites(all.sites, {0, 19, 20, 21, 22, 23, 24});
  doubles.sites = sample_sites(part(all, 0, 10).sites, {0});
  run_data_group(b, ecc_profile(), singles, doubles, target_scenes(6, 300), 120000);
}

// every line holds samples at 1,024 points, so each double-bit must abort its frame; outside CI for its length
void ecc_rfft_1024_case(Bench &b) {
  prs::Profile p = base_profile(10, 0, 1, 17, 5);
  p.alpha = 6 * 256;
  Group g;
  g.add(PRS_RAM_RFFT_DLY, case_option("first", 0), case_option("count", 5), Phase::Capture);
  run_data_group(b, p, Group(), g, target_scenes(3, 305), 600000);
}

void ecc_front_delay_case(Bench &b) {
  run_data_group(b, ecc_profile(), Group(), sampled(front_sites(), 10, 20, {9}), target_scenes(6, 310), 120000);
}

void ecc_front_buffers_case(Bench &b) {
  run_data_group(b, ecc_profile(), Group(), sampled(front_sites(), 20, 99, {0, 4}), target_scenes(6, 315), 120000);
}

Group doppler_sites() {
  Group g;
  g.add(PRS_RAM_DFFT_CT, 0, 16, Phase::Doppler);
  g.add(PRS_RAM_DFFT_TR, 0, 8, Phase::Doppler);
  g.add(kRamDfftWbuf, 0, 1, Phase::Doppler);
  return g;
}

// corner turn, transpose and write-back buffer of the Doppler unit: single-bit into every instance,
// double-bit into the first side of the corner turn
void ecc_doppler_case(Bench &b) {
  const Group all = doppler_sites();
  run_data_group(b, ecc_profile(), sampled(all, 0, 99, {0, 15, 16, 23, 24}), sampled(all, 0, 8, {0}), target_scenes(6, 320),
                 120000, !case_option("all", 0));
}

void ecc_doppler_ct_case(Bench &b) {
  run_data_group(b, ecc_profile(), Group(), sampled(doppler_sites(), 8, 16, {7}), target_scenes(6, 330), 120000);
}

void ecc_doppler_buffers_case(Bench &b) {
  run_data_group(b, ecc_profile(), Group(), sampled(doppler_sites(), 16, 99, {0, 8}), target_scenes(6, 335), 120000);
}

// Doppler FFT delay lines: stage 3 with 64 points for both kinds, then all stages with 512 points, the
// latter with --opt all=1 only because ecc_dfft_delay_long runs 512-point frames in CI
void ecc_dfft_delay_case(Bench &b) {
  Group short_lines;
  for (unsigned p = 0; p < 2; ++p) short_lines.add(PRS_RAM_DFFT_DLY, 8 * p + 6, 2, Phase::Doppler);
  prs::Profile p64 = base_profile(7, 0, 1, 33, 6);
  p64.alpha = 6 * 256;
  const bool sample = !case_option("all", 0);
  run_data_group(b, p64, sampled(short_lines, 0, 99, {0, 3}), sampled(short_lines, 0, 99, {0}), target_scenes(4, 340), 200000,
                 sample, sample);

  if (!case_option("all", 0)) return;
  Group all_lines;
  all_lines.add(PRS_RAM_DFFT_DLY, 0, 16, Phase::Doppler);
  prs::Profile p512 = base_profile(7, 0, 1, 257, 9);
  p512.alpha = 6 * 256;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(p512, b.host.layout.steer(1)));
  const SlotSetup &setup = setups.back();
  b.wait_frames(1500000);
  const uint32_t status = b.host.load_slot(1, setup);
  b.env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "512-point slot armed (" + hex(status) + ")");
  PortWatch watch(b, setup);
  watch.slot = 1;
  const std::vector<Scene> one = target_scenes(1, 350);
  Runner run{b, watch, one};
  run.feeding = false;
  b.push_good(1, setup, one[0], "512-point frame under single-bit injections");
  clear_log(b);
  const uint16_t frame = b.next_frame - 1;
  b.env.check(run.wait_for([&] { return watch.frames[frame].first_doppler_read != 0; }, 800000),
              "512-point frame reached the Doppler unit");
  for (const RamSite &site : all_lines.sites) {
    const std::string who = "single-bit " + site_name(site) + ", 512 points";
    const uint32_t before = b.reg(PRS_ECC_CORR_COUNT);
    b.env.apb.write(PRS_ECC_INJECT, inject_word(site, false));
    const bool taken = run.wait_for([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, 20000);
    const bool counted = taken && run.wait_for([&] { return b.reg(PRS_ECC_CORR_COUNT) > before; }, 20000);
    b.env.check(taken && counted, who + ": taken and counted as corrected");
    if (!taken) b.env.apb.write(PRS_ECC_INJECT, 0);
    if (counted) check_last(b, site, false, who);
  }
  b.wait_frames(1500000);
  uint32_t corr = 0, minor = 0;
  read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
  b.env.check(corr >= 16 && minor == corr, "512 points: " + std::to_string(corr) +
                                               " corrected reads, each logged as minor (" + std::to_string(minor) + ")");
  b.check_reg(PRS_ECC_UNCORR_COUNT, 0, "512 points: ECC_UNCORR_COUNT");
}

prs::Profile cfar_profile() {
  prs::Profile p = ecc_profile();
  p.rg_guard = 4;
  p.rg_train_log2 = 3;
  return p;
}

Group cfar_sites() {
  Group g;
  g.add(PRS_RAM_CFAR_LINE, 0, 26, Phase::Doppler);
  g.add(PRS_RAM_CFAR_DET, 0, 1, Phase::Doppler);
  g.add(PRS_RAM_POST_BUF, 0, 1, Phase::Gather);
  return g;
}

// double-bit into one delay line of stage s with the smallest Doppler size that uses it, and with --opt all=1
// a frame after of the same size
void dfft_stage_double(Bench &b, unsigned stage, unsigned instance) {
  const unsigned dop_log2 = 9 - stage;
  prs::Profile p = base_profile(7, 0, 1, (1u << (dop_log2 - 1)) + 1, dop_log2);
  p.alpha = 6 * 256;
  Group g;
  g.add(PRS_RAM_DFFT_DLY, instance, 1, Phase::Doppler);
  const std::vector<Scene> scenes = target_scenes(2, 345 + stage);
  if (case_option("all", 0) || stage != 0) {
    run_data_group(b, p, Group(), g, scenes, 1200000, false, !case_option("all", 0));
    return;
  }

  // A good 512-point frame runs straight ahead of the victim, its Doppler FFTs beside the victim's capture, so
  // that a frame of that size is closed.
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(p, b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  PortWatch watch(b, setup);
  b.push_good(0, setup, scenes[1], "512-point frame ahead of the victim");
  b.env.check(b.env.run_until([&] { return watch.frame_starts == 1; }, 100000), "512-point frame start taken");
  double_before_short_frame(b, watch, g.sites[0], scenes, false);
  b.check_src_ready("injection run");
}

// stage 1 with --opt all=1 only; safety_dfft_dly takes a stage 1 line in CI
void ecc_dfft_delay_mid_case(Bench &b) {
  dfft_stage_double(b, 2, 4);
  if (case_option("all", 0)) dfft_stage_double(b, 1, 11);
}

void ecc_dfft_delay_long_case(Bench &b) { dfft_stage_double(b, 0, 9); }

// the other lines of stage 2 at 128 points, all three and each with a 128-point frame after with --opt all=1
void ecc_dfft_delay_stage2_case(Bench &b) {
  prs::Profile p = base_profile(7, 0, 1, 65, 7);
  p.alpha = 6 * 256;
  Group g;
  g.add(PRS_RAM_DFFT_DLY, 5, 1, Phase::Doppler);
  g.add(PRS_RAM_DFFT_DLY, 12, 2, Phase::Doppler);
  run_data_group(b, p, Group(), sampled(g, 0, 99, {1}), target_scenes(3, 348), 1200000, false, !case_option("all", 0));
}

// CFAR line banks with the widest range window, detection FIFO and the record buffer: single-bit
// into every instance, double-bit into the first ten banks
void ecc_cfar_case(Bench &b) {
  const Group all = cfar_sites();
  run_data_group(b, cfar_profile(), sampled(all, 0, 99, {0, 13, 25, 26, 27}), sampled(all, 0, 10, {0}), target_scenes(6, 360),
                 120000);
}

void ecc_cfar_lines_case(Bench &b) {
  run_data_group(b, cfar_profile(), Group(), sampled(cfar_sites(), 10, 26, {15}), target_scenes(6, 370), 120000);
}

void ecc_cfar_buffers_case(Bench &b) {
  run_data_group(b, cfar_profile(), Group(), sampled(cfar_sites(), 26, 99, {0}), target_scenes(6, 375), 120000);
}

// 64 targets on exact bins in 19 range bins, with rectangular windows and the narrowest CFAR window.
// However many detections the first batch takes, 32 or more are left, and they are all queued while the
// first batch computes, so the second batch fills 32 lanes.
Scene crowded_scene(uint64_t seed) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned k = 0; k < 64; ++k) {
    Target t;
    t.range_bin = 8.0 + 3.0 * (k / 10);
    t.doppler_bin = -15.0 + 3.0 * (k % 10);
    t.sine_angle = -0.5 + 0.02 * k + 0.01 * (seed % 5);
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

prs::Profile angle_profile() {
  prs::Profile p = base_profile(7, 0, 1, 32, 5);
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  p.rg_guard = 0;
  p.rg_train_log2 = 1;
  p.dp_guard = 0;
  p.dp_train_log2 = 1;
  p.alpha = 8 * 256;
  p.n_az = 16;
  p.n_el = 16;
  // room above the 64 targets, because a spurious detection would truncate the frame and log a minor error
  p.max_dets = 128;
  return p;
}

void run_angle_group(Bench &b, const Group &lanes, const Group &singles, const Group &doubles, const prs::Profile &profile,
                     double sine = -1.0) {
  b.full = true;
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < 4; ++k) {
    scenes.push_back(crowded_scene(380 + k));
    if (sine > -1.0)
      for (Target &t : scenes.back().targets) t.sine_angle = sine + 0.01 * k;
  }
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(profile, b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  check_crowded(b, setup, scenes, 64);
  if (!b.bring_up(0, setup)) return;
  // one gather read at a time, so the lane vectors of a batch are written far enough apart to arm each
  if (lanes.sites[0].ram == PRS_RAM_ANGLE_VEC)
    b.env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);
  PortWatch watch(b, setup);
  // Vector lanes keep their frames back to back, because a first frame running alone on seed 1 left some lanes
  // untaken. The three accumulator lanes of CI are all taken by the first frame.
  const bool accumulators = lanes.sites[0].ram == PRS_RAM_ANGLE_ACC;
  const bool sample = !case_option("all", 0);
  inject_single_lanes(b, watch, lanes.sites, scenes, accumulators ? 16 : 8, accumulators && sample);
  if (!singles.sites.empty()) single_chain(b, watch, singles.sites, scenes, 200000, sample);
  inject_double_each(b, watch, doubles.sites, scenes, 200000);
  b.check_src_ready("angle injections");
}

// lane vectors, steering buffer and descriptors
void ecc_angle_case(Bench &b) {
  Group lanes, singles, doubles;
  lanes.add(PRS_RAM_ANGLE_VEC, 0, 32, Phase::Gather);
  singles.add(kRamAngleStr, 0, 1, Phase::Steer);
  singles.add(kRamAngleDsc, 0, 1, Phase::Gather);
  doubles.add(PRS_RAM_ANGLE_VEC, 0, 1, Phase::Gather);
  doubles.add(PRS_RAM_ANGLE_VEC, 31, 1, Phase::Gather);
  doubles.add(kRamAngleStr, 0, 1, Phase::Steer);
  doubles.add(kRamAngleDsc, 0, 1, Phase::Gather);
  run_angle_group(b, lanes, singles, sampled(doubles, 0, 99, {2}), angle_profile());
}

// Beam accumulators. A beam result is read back only as a neighbour of the peak, so three beams in
// a row with every target on the middle one make the first beam of a lane a neighbour. Steering
// reads answer late, so a batch lasts long enough for the next one to fill every lane.
void ecc_angle_acc_case(Bench &b) {
  Group lanes, doubles;
  lanes.add(PRS_RAM_ANGLE_ACC, 0, 32, Phase::Steer);
  lanes = sampled(lanes, 0, 99, {0, 15, 31});
  doubles.add(PRS_RAM_ANGLE_ACC, 0, 1, Phase::Steer);
  doubles.add(PRS_RAM_ANGLE_ACC, 31, 1, Phase::Steer);
  doubles = sampled(doubles, 0, 99, {0});
  prs::Profile p = angle_profile();
  p.n_az = 3;
  p.n_el = 1;
  const Layout &l = b.host.layout;
  b.env.axi.read_due = [&b, l](uint64_t addr, unsigned, uint32_t, uint64_t due) -> uint64_t {
    return addr >= l.steer_base && addr < l.steer_base + 4 * 0x100000ull ? due + 3000 : 0;
  };
  run_angle_group(b, lanes, Group(), doubles, p, 0.0);
  b.env.axi.read_due = nullptr;
}

void run_table_group(Bench &b, const Group &g, const Group *doubles = nullptr) {
  b.full = true;
  const prs::Profile p = ecc_profile();
  const std::vector<Scene> scenes = target_scenes(6, 400);
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  // without --opt all=1 the first load of slot 0 takes the first injection, and no frame runs ahead of it
  if (case_option("all", 0)) {
    if (!b.bring_up(0, setup)) return;
    b.push_good(0, setup, scenes[0], "frame before the table injections");
    b.wait_frames(300000);
    inject_tables(b, g.sites, p, scenes, doubles ? &doubles->sites : nullptr);
  } else {
    b.bring_up_empty();
    inject_tables(b, g.sites, p, scenes, doubles ? &doubles->sites : nullptr, 0);
  }
  b.check_src_ready("tables");
}

void ecc_table_iq_case(Bench &b) {
  Group g;
  g.add(PRS_RAM_IQ, 0, 4, Phase::Capture, true);
  run_table_group(b, sampled(g, 0, 99, {3}));
}

// single-bit into the range window and double-bit into the Doppler window, both kinds into both with --opt all=1
void ecc_table_windows_case(Bench &b) {
  Group g;
  g.add(PRS_RAM_RWIN, 0, 1, Phase::Capture, true);
  g.add(PRS_RAM_DWIN, 0, 1, Phase::Doppler, true);
  if (case_option("all", 0)) {
    run_table_group(b, g);
    return;
  }
  const Group singles = part(g, 0, 1), doubles = part(g, 1, 2);
  run_table_group(b, singles, &doubles);
}

void ecc_table_cal_case(Bench &b) {
  Group g;
  g.add(PRS_RAM_CAL, 0, 8, Phase::Gather, true);
  run_table_group(b, sampled(g, 0, 99, {7}));
}

// a corrected shadow word still seals; an uncorrectable one fails the commit
void ecc_shadow_case(Bench &b) {
  b.full = true;
  const prs::Profile p = ecc_profile();
  const std::vector<Scene> scenes = target_scenes(4, 420);
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  // without --opt all=1 no slot runs ahead of the first commit
  if (case_option("all", 0)) {
    if (!b.bring_up(0, setup)) return;
    b.push_good(0, setup, scenes[0], "frame before the shadow injections");
    b.wait_frames(300000);
  } else {
    b.bring_up_empty();
  }
  Env &env = b.env;
  // slots 0 and 1 with --opt all=1 only
  const std::pair<unsigned, bool> order[] = {{2, false}, {3, true}, {3, false}, {2, true},
                                             {0, false}, {1, true}, {1, false}, {0, true}};
  const size_t steps = case_option("all", 0) ? 8 : 4;
  for (size_t k = 0; k < steps; ++k) {
    const auto &step = order[k];
    const unsigned slot = step.first;
    const bool two_bits = step.second;
    const SlotSetup s = prepare_slot(p, b.host.layout.steer(slot));
    const RamSite site{PRS_RAM_SHADOW, slot, Phase::Capture, false};
    const std::string who = std::string(two_bits ? "double-bit " : "single-bit ") + site_name(site);
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 200000),
              who + ": slot IDLE before the image is written");
    clear_log(b);
    b.host.place_steer(s);
    env.apb.write(PRS_ECC_INJECT, inject_word(site, two_bits));
    env.check(b.host.write_image(slot, s.image) == 0, who + ": image written");
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": injection taken by the first image write");
    b.host.commit(slot, s.seal);
    const uint32_t status = b.host.wait_commit();
    if (two_bits) {
      env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                    ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_ECC,
                who + ": commit rejected with COMMIT_ECC (" + hex(status) + ")");
      env.check(b.reg(PRS_ECC_UNCORR_COUNT) >= 1 && env.top->err_major, who + ": counted uncorrectable, err_major high");
      const uint32_t minor = b.reg(PRS_ERR_LAST_MINOR);
      env.check((minor & PRS_ERR_REASON_MASK) == PRS_RSN_COMMIT_ECC, who + ": ERR_LAST_MINOR COMMIT_ECC (" + hex(minor) + ")");
      check_last(b, site, true, who);
      continue;
    }
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": commit armed with a corrected word (" + hex(status) + ")");
    env.check(b.reg(PRS_ECC_CORR_COUNT) >= 1 && b.reg(PRS_ECC_UNCORR_COUNT) == 0, who + ": counted as corrected");
    check_last(b, site, false, who);
    static std::deque<SlotSetup> kept;
    kept.push_back(s);
    b.push_good(slot, kept.back(), scenes[slot], who + ", frame on the slot");
    b.wait_frames(300000);
  }
  b.check_src_ready("shadow");
}

// identifiers and instances outside the RAM table never take an injection
void ecc_absent_case(Bench &b) {
  b.full = true;
  Env &env = b.env;
  const prs::Profile p = ecc_profile();
  const std::vector<Scene> scenes = target_scenes(4, 440);
  static std::deque<SlotSetup> setups;
  for (unsigned s = 0; s < 2; ++s) setups.push_back(prepare_slot(p, b.host.layout.steer(s)));
  // without --opt all=1 the first site's load of slot 1 is the first, and no frame runs ahead of it
  if (case_option("all", 0)) {
    if (!b.bring_up(0, setups[0])) return;
    b.push_good(0, setups[0], scenes[3], "frame before the injections");
    b.wait_frames(300000);
  } else {
    b.bring_up_empty();
  }
  const RamSite absent[] = {{5, 0, Phase::Capture, false},  {18, 0, Phase::Capture, false},
                            {19, 0, Phase::Capture, false}, {23, 0, Phase::Capture, false},
                            {31, 0, Phase::Capture, false}, {PRS_RAM_RFFT_DLY, 20, Phase::Capture, false},
                            {PRS_RAM_DFFT_CT, 16, Phase::Doppler, false}, {PRS_RAM_CFAR_LINE, 26, Phase::Doppler, false},
                            {PRS_RAM_ANGLE_VEC, 32, Phase::Gather, false}, {PRS_RAM_AXI_WBUF, 3, Phase::Capture, false},
                            {PRS_RAM_SHADOW, 4, Phase::Capture, false}, {PRS_RAM_IQ, 4, Phase::Capture, true},
                            {PRS_RAM_RWIN, 1, Phase::Capture, true},    {PRS_RAM_CAL, 8, Phase::Gather, true}};
  unsigned slot = 0, scene = 0;
  // a sample of identifiers, data and table RAMs without --opt all=1
  const std::vector<RamSite> sites = sample_sites(std::vector<RamSite>(std::begin(absent), std::end(absent)), {0, 5, 11});
  for (const RamSite &site : sites) {
    const std::string who = "injection armed for " + site_name(site);
    // a commit of the other slot gives table rams and the shadow ram a write
    slot = 1 - slot;
    env.check(env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 200000),
              who + ": slot " + std::to_string(slot) + " IDLE");
    clear_log(b);
    env.apb.write(PRS_ECC_INJECT, inject_word(site, true));
    const uint32_t status = b.host.load_slot(slot, setups[slot]);
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": slot armed (" + hex(status) + ")");
    b.push_good(slot, setups[slot], scenes[scene++ % scenes.size()], who);
    b.wait_frames(300000);
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, who + ": still armed after a table load and a frame");
    env.check(b.reg(PRS_ECC_CORR_COUNT) == 0 && b.reg(PRS_ECC_UNCORR_COUNT) == 0 && b.reg(PRS_ERR_MAJOR_COUNT) == 0,
              who + ": no ECC event");
  }
  env.apb.write(PRS_ECC_INJECT, 0);
}

// DDM, two transmitters in bands 0 and 2 of four, so the folded line has 8 cells
prs::Profile ddm_ecc_profile() {
  prs::Profile p = base_profile(7, 0, 2, 32, 5);
  p.mimo = 1;
  p.bands_log2 = 2;
  p.dp_guard = 1;
  p.dp_train_log2 = 1;
  p.band_shift[0] = 0;
  p.band_shift[1] = 16;
  p.alpha = 6 * 256;
  return p;
}

// partial sums of the band fold, written and read back for every cell
void ecc_cfar_fold_case(Bench &b) {
  Group g;
  g.add(PRS_RAM_CFAR_FOLD, 0, 1, Phase::Doppler);
  run_data_group(b, ddm_ecc_profile(), g, g, target_scenes(4, 450), 120000, true);
}

// Two targets in every range bin from 2 to 125, at folded cells u and u + 4, with u = parity in even
// bins and parity + 2 in odd ones. Every one is a detection, so the band search reads both words of
// one bin of every instance whose cell residue u mod 4 has that parity.
Scene band_scene(uint64_t seed, unsigned parity) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned r = 2; r < 126; ++r)
    for (unsigned k = 0; k < 2; ++k) {
      Target t;
      t.range_bin = r;
      t.doppler_bin = double((r % 2) * 2 + parity + 4 * k + 8 * ((r / 2) % 2));
      t.sine_angle = 0.0;
      t.amplitude = 0.002;
      s.targets.push_back(t);
    }
  return s;
}

prs::Profile band_profile() {
  prs::Profile p = ddm_ecc_profile();
  p.cfar_comb = 1;
  p.alpha = 3 * 256;
  p.max_dets = 1024;
  return p;
}

Layout band_layout() {
  Layout l;
  l.ring_size = 1024;
  return l;
}

// The unfolded band lines are read only by the band search of a detection, so an injection counts
// only when the word it lands on belongs to a detection's bin. Each instance is armed again until one
// does, at most eight times.
void ecc_cfar_band_case(Bench &b) {
  b.full = true;
  Env &env = b.env;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(band_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  PortWatch watch(b, setup);
  clear_log(b);
  const unsigned attempts = case_option("attempts", 8);
  unsigned total = 0;
  for (unsigned parity = 0; parity < 2; ++parity) {
    const std::vector<Scene> scenes = {band_scene(460 + 2 * parity, parity), band_scene(461 + 2 * parity, parity)};
    Runner run{b, watch, scenes};
    run.paced = !case_option("all", 0);
    run.label = "DDM frame under band-line injections";
    for (unsigned inst = parity; inst < 16; inst += 2) {
      // the first and last instance of each parity without --opt all=1
      if (!case_option("all", 0) && inst != parity && inst + 2 < 16) continue;
      const RamSite site{PRS_RAM_CFAR_BAND, inst, Phase::Doppler, false};
      const std::string who = "single-bit " + site_name(site);
      unsigned tries = 0;
      bool hit = false;
      uint32_t before = 0;
      while (!hit && tries < attempts) {
        tries++;
        before = b.reg(PRS_ECC_CORR_COUNT);
        env.apb.write(PRS_ECC_INJECT, inject_word(site, false));
        if (!run.wait_for([&] { return (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0; }, 80000)) {
          env.apb.write(PRS_ECC_INJECT, 0);
          break;
        }
        hit = run.wait_for([&] { return b.reg(PRS_ECC_CORR_COUNT) > before; }, 3000);
      }
      env.check(hit, who + ": a corrected read counted within " + std::to_string(attempts) + " injections (" +
                         std::to_string(tries) + " armed)");
      if (!hit) continue;
      run.advance(600);
      uint32_t corr = 0, minor = 0;
      read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
      check_last(b, site, false, who);
      env.check(minor == corr && b.reg(PRS_ECC_UNCORR_COUNT) == 0 && b.reg(PRS_ERR_MAJOR_COUNT) == 0,
                who + ": ERR_MINOR_COUNT equals ECC_CORR_COUNT (" + std::to_string(minor) + ", " + std::to_string(corr) +
                    "), no uncorrectable read");
      env.check(env.top->err_minor && !env.top->err_major, who + ": err_minor high, err_major low");
      std::printf("  %s: %u corrected reads after %u injections\n", who.c_str(), corr - before, tries);
      total += corr - before;
    }
    run.feeding = false;
    b.wait_frames(1500000);
  }
  b.check_reg(PRS_FRAMES_ABORTED, 0, "band lines: no frame aborted by a corrected error");
  std::printf("  band-line instances: %u corrected reads\n", total);
  b.check_src_ready("band lines");
}

// 17 loops zero-padded to 32 Doppler points halve the capture time of a frame. A rectangular window
// keeps a target's Doppler lobe within the guard cells, and with no integration shift the noise cells
// stay above 0, so only the targets and their range sidelobes are detections.
prs::Profile band_double_profile() {
  prs::Profile p = base_profile(7, 0, 2, 17, 5);
  p.mimo = 1;
  p.bands_log2 = 2;
  p.dp_guard = 1;
  p.dp_train_log2 = 1;
  p.band_shift[0] = 0;
  p.band_shift[1] = 16;
  p.int_shift = 0;
  p.alpha = 8 * 256;
  for (unsigned l = 0; l < 17; ++l) p.doppler_window[l] = 32767;
  return p;
}

// a target at range bin 0 and folded cell u, and two further out
Scene band_double_scene(uint64_t seed, unsigned cell) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  const double places[3][2] = {{0.0, double(cell)}, {37.0, 3.0}, {90.0, 12.0}};
  for (const auto &place : places) {
    Target t;
    t.range_bin = place[0];
    t.doppler_bin = place[1];
    t.sine_angle = 0.0;
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

// An injection armed while no DDM frame is in the CFAR unit is taken by the victim's first write to
// the instance. Cells arrive in range-bin order, then in Doppler order, so instance k 16 / K + j takes
// it at range bin 0 and Doppler bin k W + j, in word 0. A detection at range bin 0 and folded cell j
// reads that word in its band search. The injection is armed once the frame ahead is recorded and
// before the victim's first Doppler read, which comes at least C N_d cycles before its first cell.
// The next victim is pushed 6,500 cycles into the Doppler FFTs of the frame ahead, so that its
// capture ends after that frame is recorded. A victim that is already in the Doppler FFT by then is
// kept as a good frame, and another victim follows the frames ahead.
void ecc_cfar_band_double_case(Bench &b) {
  b.full = true;
  Env &env = b.env;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(band_double_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  PortWatch watch(b, setup);
  const unsigned bands = 1u << p.bands_log2;
  const unsigned line = 1u << (p.dop_log2 - p.bands_log2);
  const std::vector<unsigned> instances = {0, 7, 10, 13};
  const uint64_t early_push = 6500;

  auto recorded = [&](uint16_t frame) {
    return std::none_of(b.expected.begin(), b.expected.end(), [&](const Expect &e) { return e.frame == frame; });
  };
  auto wait_recorded = [&](uint16_t frame, const std::string &who) {
    const uint64_t start = env.core_cycle;
    while (!recorded(frame) && env.core_cycle - start < 600000) {
      env.run_core(250);
      b.service();
    }
    env.check(recorded(frame), who + ": frame " + std::to_string(frame) + " recorded");
  };

  bool early = false;
  uint16_t victim = 0;
  uint16_t ahead = 0;
  for (size_t n = 0; n < instances.size(); ++n) {
    const unsigned inst = instances[n];
    const RamSite site{PRS_RAM_CFAR_BAND, inst, Phase::Doppler, false};
    const std::string who = "double-bit " + site_name(site);
    const unsigned band = inst / (16 / bands);
    const unsigned cell = inst % (16 / bands);
    const unsigned range_bin = 0;
    const unsigned word = 32 * (range_bin % 16) + cell * bands / 16;
    const Scene victim_scene = band_double_scene(470 + 2 * n, cell);

    // placement check on the model
    const prs::FrameOutput model = prs::run_frame(p, setup.steer, frame_chirps(make_frame(p, victim_scene)), 0, 0);
    bool placed = false;
    for (const prs::Detection &d : model.cfar.detections) placed = placed || (d.r == range_bin && d.u == cell);
    env.check(placed, who + ": model has a detection at range bin " + std::to_string(range_bin) + ", folded cell " +
                          std::to_string(cell) + ", whose band search reads word " + std::to_string(word) +
                          " (Doppler bin " + std::to_string(band * line + cell) + ")");

    // arm behind the frame ahead
    uint32_t aborted_before = 0;
    uint64_t armed_at = 0;
    bool armed = false;
    if (early) {
      wait_recorded(ahead, who);
      clear_log(b);
      aborted_before = b.reg(PRS_FRAMES_ABORTED);
      if (watch.frames[victim].first_doppler_read == 0) {
        env.apb.write(PRS_ECC_INJECT, inject_word(site, true));
        armed_at = env.core_cycle;
        armed = true;
        env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, who + ": armed behind frame " + std::to_string(ahead));
        for (Expect &e : b.expected)
          if (e.frame == victim) {
            e.status = prs::kAborted;
            e.reason = PRS_RSN_ECC_DATA;
            e.label = who + ", victim";
          }
      } else {
        std::printf("  %s: frame %u reached the Doppler FFT before frame %u was recorded and stays a good frame\n",
                    who.c_str(), victim, ahead);
      }
    }
    if (!armed) {
      b.wait_frames(600000);
      clear_log(b);
      aborted_before = b.reg(PRS_FRAMES_ABORTED);
      env.apb.write(PRS_ECC_INJECT, inject_word(site, true));
      armed_at = env.core_cycle;
      env.run_core(200);
      env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, who + ": still armed between frames");
      push_frame(env.src, make_frame(p, victim_scene));
      victim = b.next_frame++;
      b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who + ", victim");
    }

    const uint16_t current = victim;

    // frame after, then the next victim behind it
    const uint16_t after = b.push_good(0, setup, band_double_scene(471 + 2 * n, (cell + 1) % 4), who + ", frame after");
    early = n + 1 < instances.size();
    if (early) {
      env.check(env.run_until([&] { return watch.frames[after].first_doppler_read != 0; }, 200000),
                who + ": Doppler reads of frame " + std::to_string(after));
      env.run_core(early_push);
      const unsigned next_cell = instances[n + 1] % (16 / bands);
      victim = b.push_good(0, setup, band_double_scene(470 + 2 * (n + 1), next_cell), who + ", next victim pushed early");
      ahead = after;
    }
    wait_recorded(after, who);

    // error log of the victim
    const uint64_t first_read = watch.frames[current].first_doppler_read;
    env.check(first_read > armed_at, who + ": armed " + std::to_string(int64_t(first_read - armed_at)) +
                                         " cycles ahead of the first Doppler read of frame " + std::to_string(current));
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": injection taken by the victim");
    uint32_t uncorr = 0, major = 0;
    read_pair(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
    check_last(b, site, true, who);
    const unsigned address = b.reg(PRS_ECC_LAST) >> PRS_ECC_ADDR_SHIFT;
    env.check(address == word,
              who + ": ECC_LAST address " + std::to_string(address) + ", word " + std::to_string(word));
    const uint32_t want = PRS_RSN_ECC_DATA | (uint32_t(current) << PRS_ERR_FRAME_SHIFT);
    env.check(b.reg(PRS_ERR_FIRST_MAJOR) == want && b.reg(PRS_ERR_LAST_MAJOR) == want,
              who + ": ERR_FIRST_MAJOR and ERR_LAST_MAJOR ECC_DATA of frame " + std::to_string(current));
    env.check(env.top->err_major && env.top->irq_error, who + ": err_major and irq_error high");
    env.check(b.reg(PRS_FRAMES_ABORTED) == aborted_before + 1, who + ": exactly one frame aborted");
  }
  b.wait_frames(600000);
  b.check_src_ready("band lines, double-bit");
}

// The 32 MAC lanes read their vectors in lockstep, one channel of every lane in a cycle, so a single-bit
// error at the same position of every lane gives 32 corrected reads in each cycle that reads it, all
// reported by prs_angle. Lanes are armed one after another while the second batch gathers, one gather
// read at a time, so each takes a word that its detection writes. Lane 0 alone gives the count of
// one lane, and n lanes must give exactly n times that. Then table words of prs_rfft, prs_dfft,
// prs_angle and prs_dfe with persistent errors are read in the same frames: three frames back to back,
// the middle one with every lane armed, so that the Doppler FFTs of the third run while the second
// forms its beams. The total must equal the counts measured apart. Neither test can show from the ports
// which reads of different units fell in one cycle, so the cross-unit part rests on their overlap in time.
void ecc_same_cycle_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  const prs::Profile p = angle_profile();
  static std::deque<SlotSetup> setups;
  for (unsigned s = 0; s < 2; ++s) setups.push_back(prepare_slot(p, b.host.layout.steer(s)));
  const SlotSetup &plain = setups[setups.size() - 2];
  const SlotSetup &tables = setups.back();
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < 6; ++k) scenes.push_back(crowded_scene(391 + k));
  check_crowded(b, plain, scenes, 64);
  if (!b.bring_up(0, plain)) return;
  env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);
  PortWatch watch(b, plain);
  unsigned seed = 391;

  auto arm_lanes = [&](uint16_t frame, unsigned lanes, const std::string &who) -> unsigned {
    env.check(env.run_until([&] { return watch.frames[frame].first_steer_read != 0; }, 600000),
              who + ": frame " + std::to_string(frame) + " forms its first batch");
    unsigned taken = 0;
    for (unsigned m = 0; m < lanes; ++m) {
      env.apb.write(PRS_ECC_INJECT, inject_word(RamSite{PRS_RAM_ANGLE_VEC, m, Phase::Gather, false}, false));
      const uint64_t armed = env.core_cycle;
      bool done = false;
      while (!done && env.core_cycle - armed < 8000) done = (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0;
      if (!done) {
        env.apb.write(PRS_ECC_INJECT, 0);
        break;
      }
      taken++;
    }
    std::printf("  %s: %u of %u lanes taken by the gathers of frame %u\n", who.c_str(), taken, lanes, frame);
    return taken;
  };
  // ERR_FIRST_MINOR and ERR_LAST_MINOR of corrected reads of one frame alone
  auto logged_frame = [&](uint16_t frame, const std::string &who) {
    const uint32_t want = PRS_RSN_ECC_CORR | (uint32_t(frame) << PRS_ERR_FRAME_SHIFT);
    const uint32_t first = b.reg(PRS_ERR_FIRST_MINOR), last = b.reg(PRS_ERR_LAST_MINOR);
    env.check(first == want && last == want, who + ": ERR_FIRST_MINOR " + hex(first) + " and ERR_LAST_MINOR " +
                                                 hex(last) + " name ECC_CORR of frame " + std::to_string(frame));
  };
  auto counted = [&](const std::string &who) {
    uint32_t corr = 0, minor = 0;
    read_pair(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
    env.check(minor == corr, who + ": ERR_MINOR_COUNT " + std::to_string(minor) + " equals ECC_CORR_COUNT " +
                                 std::to_string(corr));
    b.check_reg(PRS_ECC_UNCORR_COUNT, 0, who + ": ECC_UNCORR_COUNT");
    return corr;
  };

  // Slot 1 takes persistent errors in four table RAMs, one after another during its table load. It is loaded
  // while the 32-lane frame on slot 0 runs, which never reads the tables of slot 1.
  auto load_tables = [&] {
    const RamSite table_sites[] = {{PRS_RAM_RWIN, 0, Phase::Capture, true},
                                   {PRS_RAM_DWIN, 0, Phase::Doppler, true},
                                   {PRS_RAM_CAL, 0, Phase::Gather, true},
                                   {PRS_RAM_IQ, 0, Phase::Capture, true}};
    b.host.place_steer(tables);
    env.check(b.host.write_image(1, tables.image) == 0, "slot 1 image written");
    size_t next = 0;
    env.apb.write(PRS_ECC_INJECT, inject_word(table_sites[0], false));
    b.host.commit(1, tables.seal);
    for (unsigned k = 0; k < 20000 && next < 4; ++k) {
      if (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) continue;
      if (++next < 4) env.apb.write(PRS_ECC_INJECT, inject_word(table_sites[next], false));
    }
    const uint32_t status = b.host.wait_commit();
    env.check(next == 4, "four table injections taken by the load of slot 1 (" + std::to_string(next) + ")");
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed (" + hex(status) + ")");
  };

  // one lane, then every lane
  unsigned lane_count[2] = {0, 0}, lanes_taken[2] = {0, 0};
  uint32_t lane_last[2] = {0, 0};
  for (unsigned pass = 0; pass < 2; ++pass) {
    const unsigned lanes = pass ? 32 : 1;
    const std::string who = std::to_string(lanes) + (pass ? " lanes" : " lane");
    clear_log(b);
    const uint16_t frame = b.push_good(0, plain, crowded_scene(seed++), who + " armed");
    lanes_taken[pass] = arm_lanes(frame, lanes, who);
    if (pass) load_tables();
    b.wait_frames(800000);
    lane_count[pass] = counted(who);
    logged_frame(frame, who);
    lane_last[pass] = b.reg(PRS_ECC_LAST);
    std::printf("  %s: %u corrected reads, ECC_LAST %s\n", who.c_str(), lane_count[pass], hex(lane_last[pass]).c_str());
  }
  env.check(lanes_taken[0] == 1 && lanes_taken[1] == 32,
            "one lane, then 32 lanes, taken by the second batch (" + std::to_string(lanes_taken[1]) + ")");
  env.check(lane_count[0] >= 1 && lane_count[1] == lanes_taken[1] * lane_count[0],
            std::to_string(lanes_taken[1]) + " lanes give " + std::to_string(lane_count[1]) + " corrected reads, " +
                std::to_string(lanes_taken[1]) + " times the " + std::to_string(lane_count[0]) + " of one lane");
  // With lane 0 alone every report names it. With many lanes, each report names the lowest lane failing in
  // its cycle and ECC_LAST keeps the last report, but which lanes fail in the last cycle depends on the word
  // each lane took and on the order of the beamformer reads, neither of which the ports show. That report
  // can therefore name any lane taken.
  const unsigned alone = (lane_last[0] & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
  env.check((lane_last[0] & PRS_ECC_RAM_MASK) == PRS_RAM_ANGLE_VEC && !(lane_last[0] & PRS_ECC_DOUBLE) && alone == 0,
            "1 lane: ECC_LAST names a corrected ANGLE_VEC read of instance 0 (" + hex(lane_last[0]) + ")");
  const unsigned named = (lane_last[1] & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT;
  env.check((lane_last[1] & PRS_ECC_RAM_MASK) == PRS_RAM_ANGLE_VEC && !(lane_last[1] & PRS_ECC_DOUBLE) &&
                named < lanes_taken[1],
            "32 lanes: ECC_LAST names a corrected ANGLE_VEC read of one of the " + std::to_string(lanes_taken[1]) +
                " lanes taken (" + hex(lane_last[1]) + ")");

  clear_log(b);
  b.push_good(1, tables, crowded_scene(seed++), "frame on slot 1, tables alone");
  b.wait_frames(800000);
  const uint32_t table_count = counted("tables alone");
  env.check(table_count >= 4, "tables alone: " + std::to_string(table_count) + " corrected reads in one frame");

  // three frames back to back, lanes armed in the second
  clear_log(b);
  b.push_good(1, tables, crowded_scene(seed++), "first of three, tables");
  const uint16_t middle = b.push_good(1, tables, crowded_scene(seed++), "second of three, tables and 32 lanes");
  b.push_good(1, tables, crowded_scene(seed++), "third of three, tables");
  const unsigned middle_lanes = arm_lanes(middle, 32, "second of three");
  env.check(middle_lanes == 32, "second of three: 32 lanes taken (" + std::to_string(middle_lanes) + ")");
  b.wait_frames(1500000);
  const uint32_t together = counted("three frames");
  env.check(together == 3 * table_count + middle_lanes * lane_count[0],
            "three frames with tables and lanes: " + std::to_string(together) + " corrected reads, against 3 x " +
                std::to_string(table_count) + " for the tables and " + std::to_string(middle_lanes) + " x " +
                std::to_string(lane_count[0]) + " for the lanes");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "no frame aborted by a corrected error");
  b.check_src_ready("same-cycle events");
}

CaseRegistration absent_registration("ecc_absent", named_case("ecc_absent", ecc_absent_case), Layout(), 3000000);
CaseRegistration front_registration("ecc_front", named_case("ecc_front", ecc_front_case), Layout(), 4000000);
CaseRegistration front_delay_registration("ecc_front_delay", named_case("ecc_front_delay", ecc_front_delay_case),
                                          Layout(), 4000000);
CaseRegistration rfft_1024_registration("ecc_rfft_1024", named_case("ecc_rfft_1024", ecc_rfft_1024_case), Layout(),
                                        20000000);
CaseRegistration buffers_registration("ecc_front_buffers", named_case("ecc_front_buffers", ecc_front_buffers_case),
                                      Layout(), 4000000);
CaseRegistration doppler_registration("ecc_doppler", named_case("ecc_doppler", ecc_doppler_case), Layout(), 4000000);
CaseRegistration doppler_ct_registration("ecc_doppler_ct", named_case("ecc_doppler_ct", ecc_doppler_ct_case),
                                         Layout(), 4000000);
CaseRegistration doppler_buffers_registration("ecc_doppler_buffers", named_case("ecc_doppler_buffers", ecc_doppler_buffers_case),
                                              Layout(), 4000000);
CaseRegistration delay_registration("ecc_dfft_delay", named_case("ecc_dfft_delay", ecc_dfft_delay_case),
                                    Layout(), 4000000);
CaseRegistration delay_mid_registration("ecc_dfft_delay_mid", named_case("ecc_dfft_delay_mid", ecc_dfft_delay_mid_case),
                                        Layout(), 4000000);
CaseRegistration delay_long_registration("ecc_dfft_delay_long", named_case("ecc_dfft_delay_long", ecc_dfft_delay_long_case),
                                         Layout(), 4000000);
CaseRegistration delay_stage2_registration("ecc_dfft_delay_stage2", named_case("ecc_dfft_delay_stage2", ecc_dfft_delay_stage2_case),
                                           Layout(), 4000000);
CaseRegistration cfar_registration("ecc_cfar", named_case("ecc_cfar", ecc_cfar_case), Layout(), 4000000);
CaseRegistration cfar_lines_registration("ecc_cfar_lines", named_case("ecc_cfar_lines", ecc_cfar_lines_case),
                                         Layout(), 4000000);
CaseRegistration cfar_buffers_registration("ecc_cfar_buffers", named_case("ecc_cfar_buffers", ecc_cfar_buffers_case),
                                           Layout(), 4000000);
CaseRegistration angle_registration("ecc_angle", named_case("ecc_angle", ecc_angle_case), Layout(), 4000000);
CaseRegistration angle_acc_registration("ecc_angle_acc", named_case("ecc_angle_acc", ecc_angle_acc_case),
                                        Layout(), 4000000);
CaseRegistration iq_registration("ecc_table_iq", named_case("ecc_table_iq", ecc_table_iq_case), Layout(), 4000000);
CaseRegistration windows_registration("ecc_table_windows", named_case("ecc_table_windows", ecc_table_windows_case),
                                      Layout(), 4000000);
CaseRegistration cal_registration("ecc_table_cal", named_case("ecc_table_cal", ecc_table_cal_case), Layout(), 4000000);
CaseRegistration shadow_registration("ecc_shadow", named_case("ecc_shadow", ecc_shadow_case), Layout(), 4000000);
CaseRegistration fold_registration("ecc_cfar_fold", named_case("ecc_cfar_fold", ecc_cfar_fold_case), Layout(), 4000000);
CaseRegistration band_registration("ecc_cfar_band", named_case("ecc_cfar_band", ecc_cfar_band_case),
                                   band_layout(), 4000000);
CaseRegistration band_double_registration("ecc_cfar_band_double", named_case("ecc_cfar_band_double", ecc_cfar_band_double_case),
                                          band_layout(), 4000000);
CaseRegistration same_cycle_registration("ecc_same_cycle", named_case("ecc_same_cycle", ecc_same_cycle_case),
                                         Layout(), 4000000);

}  // namespace

}  // namespace prs_tb
