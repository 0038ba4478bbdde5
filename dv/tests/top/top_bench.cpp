#include "top_bench.h"

#include <algorithm>
#include <cstdio>

namespace prs_tb {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::vector<CaseInfo> &case_table() {
  static std::vector<CaseInfo> table;
  return table;
}

std::map<std::string, std::string> &case_options() {
  static std::map<std::string, std::string> options;
  return options;
}

unsigned case_option(const std::string &key, unsigned fallback) {
  auto it = case_options().find(key);
  return it == case_options().end() ? fallback : unsigned(std::stoul(it->second));
}

CaseRegistration::CaseRegistration(const char *name, CaseFunction run, Layout layout, uint64_t watchdog) {
  case_table().push_back(CaseInfo{name, run, layout, watchdog});
}

prs::Profile small_profile(unsigned range_log2, unsigned dec) { return base_profile(range_log2, dec, 1, 17, 5); }

Bench::Bench(Env &e, const Layout &layout) : env(e), host(e, layout) {
  env.axi.on_write = [this](uint64_t addr, unsigned beats, uint32_t user) {
    const Layout &l = host.layout;
    if (addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32) return;
    FrameWrites &w = writes[uint16_t(user & 0xFFFF)];
    const unsigned slot = (user >> 16) & 3;
    int half = -1;
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] && addr < l.half[h] + l.half_size) half = h;
    if (half < 0)
      w.outside++;
    else if (w.half < 0)
      w.half = half;
    else if (w.half != half)
      w.mixed_half = true;
    if (!w.any) {
      w.any = true;
      w.slot = slot;
    } else if (w.slot != slot) {
      w.mixed_slot = true;
    }
    w.bursts.emplace_back(addr, beats);
    uint32_t beat[8];
    for (unsigned b = 0; b < beats; ++b) {
      env.mem.read_beat(addr + 32ull * b, beat);
      w.data.write_beat(addr + 32ull * b, beat, 0xFFFFFFFFu);
      if (beats < 16) w.capture.write_beat(addr + 32ull * b, beat, 0xFFFFFFFFu);
    }
    w.last_cycle = env.core_cycle;
  };
}

bool Bench::bring_up(unsigned slot, const SlotSetup &setup) {
  env.reset_all();
  next_frame = 0;
  forget();
  env.check(host.configure() == 0, "layout registers written without PSLVERR");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  uint32_t status = host.load_slot(slot, setup);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED,
            "slot " + std::to_string(slot) + " armed, COMMIT_STATUS " + hex(status));
  env.check(host.enable(true) == 0, "CTRL.ENABLE set");
  return (status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED;
}

void Bench::bring_up_empty() {
  env.reset_all();
  next_frame = 0;
  forget();
  env.check(host.configure() == 0, "layout registers written without PSLVERR");
  env.apb.write(PRS_IRQ_ENABLE, 0xF);
  env.check(host.enable(true) == 0, "CTRL.ENABLE set");
}

uint16_t Bench::push_good(unsigned slot, const SlotSetup &setup, const Scene &scene, const std::string &label) {
  Expect e;
  e.frame = next_frame++;
  e.slot = slot;
  e.setup = &setup;
  e.samples = std::make_shared<FrameSamples>(make_frame(setup.profile, scene));
  e.label = label;
  push_frame(env.src, *e.samples);
  expected.push_back(e);
  return e.frame;
}

void Bench::expect_closed(uint16_t frame, unsigned slot, unsigned status, unsigned reason, const std::string &label) {
  Expect e;
  e.frame = frame;
  e.slot = slot;
  e.status = status;
  e.reason = reason;
  e.label = label;
  expected.push_back(e);
}

void Bench::forget() {
  writes.clear();
  expected.clear();
  host.ring_restarted();
}

bool Bench::wait_frames(uint64_t limit, unsigned poll) {
  const uint64_t start = env.core_cycle;
  while (!expected.empty()) {
    if (env.core_cycle - start > limit) {
      for (const Expect &e : expected)
        env.check(false, e.label + ": frame " + std::to_string(e.frame) + " has no record after " +
                             std::to_string(limit) + " cycles");
      expected.clear();
      return false;
    }
    env.run_core(poll);
    service();
  }
  return true;
}

void Bench::service() {
  for (const RingFrame &f : host.poll_ring()) {
    records_seen++;
    const uint16_t number = uint16_t(f.record[0] >> 16);
    auto it = std::find_if(expected.begin(), expected.end(), [&](const Expect &e) { return e.frame == number; });
    if (it == expected.end()) {
      char text[160];
      std::snprintf(text, sizeof text, "unexpected frame record for frame %u: %08x %08x %08x %08x", number, f.record[0],
                    f.record[1], f.record[2], f.record[3]);
      env.check(false, text);
      continue;
    }
    for (auto skipped = expected.begin(); skipped != it; ++skipped)
      env.check(false, skipped->label + ": frame " + std::to_string(skipped->frame) + " recorded out of order or lost");
    Expect e = *it;
    expected.erase(expected.begin(), it + 1);
    check_frame(e, f);
    writes.erase(number);
  }
}

void Bench::check_src_ready(const std::string &what) {
  env.check(env.src.ready_drops == 0,
            what + ": s_axis_tready never fell (" + std::to_string(env.src.ready_drops) + " low cycles)");
}

void Bench::check_reg(uint32_t addr, uint32_t value, const std::string &name) {
  uint32_t seen = 0;
  bool error = env.apb.read(addr, seen);
  env.check(!error && seen == value, name + " reads " + hex(value) + " (seen " + hex(seen) + (error ? ", PSLVERR" : "") + ")");
}

void Bench::check_frame(const Expect &e, const RingFrame &f) {
  frames_checked++;
  const std::string who = e.label + " (frame " + std::to_string(e.frame) + ")";
  if (e.status != prs::kGood) {
    prs::Record want = prs::frame_record(prs::closed_frame(e.frame, e.slot, e.status, e.reason));
    bool same = want == f.record;
    if (!same) {
      std::printf("  %s record expected:", who.c_str());
      for (uint32_t w : want) std::printf(" %08x", w);
      std::printf("\n  %s record seen:    ", who.c_str());
      for (uint32_t w : f.record) std::printf(" %08x", w);
      std::printf("\n");
    }
    env.check(same, who + ": record status " + std::to_string(e.status) + " reason " + reason_name(e.reason));
    return;
  }
  check_good(e, f);
}

void Bench::check_good(const Expect &e, const RingFrame &f) {
  const std::string who = e.label + " (frame " + std::to_string(e.frame) + ")";
  const prs::Profile &p = e.setup->profile;

  // model
  prs::RangeCube cube;
  prs::DfeStats stats;
  prs::FrameOutput out;
  if (full) {
    out = prs::run_frame(p, e.setup->steer, frame_chirps(*e.samples), e.frame, e.slot);
    cube = out.range;
    stats = out.stats;
  } else {
    cube = model_capture(e, stats);
  }

  // frame record
  const uint32_t w0 = f.record[0], w1 = f.record[1];
  const unsigned status = (w0 >> 8) & 3;
  env.check((w0 & 0xFF) == 0xF1 && (w0 >> 16) == e.frame, who + ": frame record type and number");
  env.check(status == prs::kGood || status == prs::kTruncated,
            who + ": frame status good or truncated (seen " + std::to_string(status) + ", reason " +
                reason_name((w1 >> 8) & 0x1F) + ")");
  env.check((w1 & 3) == e.slot, who + ": frame record slot " + std::to_string(e.slot) + " (seen " + std::to_string(w1 & 3) + ")");
  env.check(((w1 >> 8) & 0x1F) == 0, who + ": frame record reason NONE");
  const uint32_t full_scale = uint32_t(std::min<uint64_t>(stats.full_scale, 0xFFFFFF));
  const uint32_t blanked = uint32_t(std::min<uint64_t>(stats.blanked, 0xFFFFFF));
  env.check(f.record[4] == full_scale, who + ": full-scale count " + std::to_string(full_scale) + " (seen " + std::to_string(f.record[4]) + ")");
  env.check(f.record[5] == blanked, who + ": blanked count " + std::to_string(blanked) + " (seen " + std::to_string(f.record[5]) + ")");
  const unsigned max_exp = prs::largest_exponent(cube);
  env.check(f.record[6] == max_exp, who + ": largest exponent " + std::to_string(max_exp) + " (seen " + std::to_string(f.record[6]) + ")");
  env.check(f.record[3] == 0 && f.record[7] == 0, who + ": no unrecorded frames, word 7 zero");

  check_cube(e, who, cube);
  if (!full) return;

  // range-Doppler cube and records
  auto it = writes.find(e.frame);
  if (it == writes.end() || it->second.half < 0) return;
  const FrameWrites &w = it->second;
  const uint64_t base = host.layout.half[w.half];
  unsigned bad_rd = 0;
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d)
      for (unsigned v = 0; v < p.C; ++v) {
        const uint32_t want = prs::unpack_sample(out.rd.at(r, d, v));
        const uint32_t seen = w.data.read32(base + prs::rd_cube_offset(p, r, d, v));
        if (want != seen && ++bad_rd <= 4)
          std::printf("  %s: range-Doppler cube r %u d %u v %u expected %08x seen %08x\n", who.c_str(), r, d, v, want, seen);
      }
  env.check(bad_rd == 0, who + ": range-Doppler cube exact, " + std::to_string(bad_rd) + " samples differ");
  const prs::Record want = prs::frame_record(out.summary);
  env.check(want == f.record, who + ": frame record equals the model's (" + std::to_string(out.detection_records.size()) +
                                  " detections)");
  bool same = f.detections.size() == out.detection_records.size();
  for (size_t k = 0; same && k < f.detections.size(); ++k) same = f.detections[k] == out.detection_records[k];
  if (!same) {
    for (size_t k = 0; k < std::max(f.detections.size(), out.detection_records.size()) && k < 4; ++k) {
      std::printf("  detection %zu expected:", k);
      if (k < out.detection_records.size())
        for (uint32_t x : out.detection_records[k]) std::printf(" %08x", x);
      std::printf("\n  detection %zu seen:    ", k);
      if (k < f.detections.size())
        for (uint32_t x : f.detections[k]) std::printf(" %08x", x);
      std::printf("\n");
    }
  }
  env.check(same, who + ": detection records equal the model's");
}

prs::RangeCube Bench::model_capture(const Expect &e, prs::DfeStats &stats) {
  const prs::Profile &p = e.setup->profile;
  const std::vector<prs::Channels> chirps = frame_chirps(*e.samples);
  prs::RangeCube cube;
  cube.resize(p.R, p.Nc);
  prs::DfeState state;
  prs::dfe_frame_start(state);
  for (unsigned c = 0; c < p.Nc; ++c) {
    prs::Channels decimated, spectrum;
    prs::dfe_chirp(p, state, chirps[c], decimated, stats);
    cube.exponent[c] = uint8_t(prs::rfft_chirp(p, decimated, spectrum));
    for (unsigned rx = 0; rx < 16; ++rx)
      for (unsigned r = 0; r < p.R; ++r) cube.at(r, c, rx) = spectrum[rx][r];
  }
  return cube;
}

void Bench::check_cube(const Expect &e, const std::string &who, const prs::RangeCube &cube) {
  const prs::Profile &p = e.setup->profile;
  // writes of the frame tag
  auto it = writes.find(e.frame);
  if (it == writes.end()) {
    env.check(false, who + ": no memory writes tagged with the frame");
    return;
  }
  const FrameWrites &w = it->second;
  env.check(w.half >= 0 && !w.mixed_half && w.outside == 0, who + ": every write in one cube half");
  env.check(!w.mixed_slot && w.slot == e.slot, who + ": AxUSER slot " + std::to_string(e.slot) + " on every write");
  if (w.half < 0) return;
  const uint64_t base = host.layout.half[w.half];

  // range cube and exponents
  unsigned bad = 0;
  for (unsigned c = 0; c < p.Nc; ++c)
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned rx = 0; rx < 16; ++rx) {
        const uint32_t want = prs::unpack_sample(cube.at(r, c, rx));
        const uint32_t seen = w.capture.read32(base + prs::range_cube_offset(p, r, c, rx));
        if (want != seen && ++bad <= 4)
          std::printf("  %s: range cube r %u c %u rx %u expected %08x seen %08x\n", who.c_str(), r, c, rx, want, seen);
      }
  env.check(bad == 0, who + ": range cube exact as written by the capture bursts, half " + std::to_string(w.half) + ", " + std::to_string(bad) + " of " +
                          std::to_string(p.R * p.Nc * 16) + " samples differ");
  unsigned bad_exp = 0;
  for (unsigned c = 0; c < p.Nc; ++c) {
    const unsigned seen = w.capture.read8(base + prs::exponent_offset(p, c));
    if (seen != cube.exponent[c] && ++bad_exp <= 4)
      std::printf("  %s: exponent of chirp %u expected %u seen %u\n", who.c_str(), c, cube.exponent[c], seen);
  }
  env.check(bad_exp == 0, who + ": chirp exponent table exact, " + std::to_string(bad_exp) + " of " + std::to_string(p.Nc) + " differ");

  // every tile written exactly once
  std::map<uint64_t, unsigned> tiles;
  for (const auto &b : w.bursts)
    if (b.first >= base && b.first < base + p.exponent_base) {
      tiles[b.first] += 1;
      if (b.second != 8 || (b.first - base) % 256) tiles[b.first] += 1000;
    }
  unsigned wrong = 0;
  for (const auto &t : tiles) wrong += t.second != 1;
  env.check(tiles.size() == size_t(p.R / 4) * p.Nc && wrong == 0,
            who + ": range cube region written only as " + std::to_string(p.R / 4 * p.Nc) + " 8-beat tiles, each once (" +
                std::to_string(tiles.size()) + " tiles, " + std::to_string(wrong) + " repeated or other bursts)");

}

bool Bench::capture_complete(uint16_t frame) const {
  auto e = std::find_if(expected.begin(), expected.end(), [&](const Expect &x) { return x.frame == frame; });
  auto w = writes.find(frame);
  if (e == expected.end() || w == writes.end() || w->second.half < 0 || !e->setup) return false;
  const prs::Profile &p = e->setup->profile;
  const uint64_t base = host.layout.half[w->second.half];
  size_t tiles = 0;
  for (const auto &b : w->second.bursts)
    if (b.second == 8 && b.first >= base && b.first < base + p.exponent_base) tiles++;
  return tiles >= size_t(p.R / 4) * p.Nc;
}

void Bench::check_capture_only(uint16_t frame) {
  auto it = std::find_if(expected.begin(), expected.end(), [&](const Expect &x) { return x.frame == frame; });
  if (it == expected.end()) return;
  Expect e = *it;
  expected.erase(it);
  frames_checked++;
  prs::DfeStats stats;
  const prs::RangeCube cube = model_capture(e, stats);
  check_cube(e, e.label + " (frame " + std::to_string(e.frame) + ", before its record)", cube);
}

}  // namespace prs_tb
