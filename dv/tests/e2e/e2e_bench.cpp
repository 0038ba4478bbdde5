#include "e2e_bench.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace e2e {

using prs_tb::frame_chirps;
using prs_tb::make_frame;
using prs_tb::reason_name;

namespace {

const double pi = std::acos(-1.0);
constexpr double kSteerAmplitude = 4096.0;

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// steering matrix

// beams sit one null-to-null half width of the virtual array apart, so a target between two beams is never in a null
double beam_sine(const prs::Profile &p, unsigned beam) {
  const unsigned beams = p.n_az * p.n_el;
  const unsigned channels = 16 * p.n_tx;
  return (beam - 0.5 * (beams - 1)) * 2.0 / channels;
}

unsigned nearest_beam(const prs::Profile &p, double sine) {
  const unsigned beams = p.n_az * p.n_el;
  unsigned best = 0;
  for (unsigned b = 1; b < beams; ++b)
    if (std::fabs(beam_sine(p, b) - sine) < std::fabs(beam_sine(p, best) - sine)) best = b;
  return best;
}

std::vector<uint32_t> sine_grid_matrix(const prs::Profile &p) {
  const unsigned channels = 16 * p.n_tx;
  const unsigned beams = p.n_az * p.n_el;
  std::vector<uint32_t> steer(size_t(beams) * channels);
  for (unsigned b = 0; b < beams; ++b)
    for (unsigned v = 0; v < channels; ++v) {
      const double phase = -pi * beam_sine(p, b) * v;
      prs::Sample a;
      a.i = int16_t(std::lround(kSteerAmplitude * std::cos(phase)));
      a.q = int16_t(std::lround(kSteerAmplitude * std::sin(phase)));
      steer[size_t(b) * channels + v] = prs::unpack_sample(a);
    }
  return steer;
}

SlotSetup make_slot(const prs::Profile &profile, uint64_t steer_base) {
  SlotSetup s;
  prs::Profile p = profile;
  p.steer_base = steer_base;
  s.steer = sine_grid_matrix(p);
  p.steer_crc = prs::crc32_words(s.steer);
  s.image = prs_tb::encode_image(p);
  s.profile = prs::decode_profile(s.image);
  s.seal = prs::crc32_words(s.image);
  return s;
}

prs::Profile main_profile(unsigned range_log2, unsigned loops) {
  prs::Profile p = prs_tb::base_profile(range_log2, 0, 1, loops, 5);
  p.cfar_mode = 0;
  p.cfar_comb = 0;
  p.policy = 0;
  p.max_dets = 256;
  p.n_az = 4;
  p.n_el = 2;
  p.beam_shift = 2;
  return p;
}

uint64_t frame_time_bound(const prs::Profile &p, unsigned detections, bool capture_running) {
  // with capture running, the next frame has this profile; dfft_capture_limit at reset
  const double limit = 6.0;
  const double ids = limit - 0.56 * std::max(0.0, limit - 3.5) / p.D;
  const double bw = capture_running ? ids * 16.0 / 200.0 : 0.5;
  const double samples = double(p.R) * p.C * p.N_d;
  const double drain = 4.0 * p.R + 6200;
  const double dop = std::max(samples / 4 + 200.0 * p.R / 4, double(p.C) * p.N_d + samples / 8 / bw);
  const double cfar = double(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4u, p.C / 4);
  // gather time of a batch with all 16 read IDs, counting a 4 KB crossing in every TDM cell
  const double bursts = p.mimo ? p.n_tx : std::ceil(p.n_tx / 8.0) + 1;
  const double gather = std::max(64.0 * p.n_tx, 32.0 * bursts * 175 / 16);
  const double beam = std::ceil(detections / 32.0 + 1.0) * (std::max(double(p.beams) * p.V, gather) + 300);
  return uint64_t(std::ceil(drain + dop + cfar + beam));
}

SlotSetup make_grid_slot(const prs::Profile &profile, uint64_t steer_base, const prs_tb::ArrayGeometry &geometry,
                         const prs_tb::BeamGrid &grid) {
  SlotSetup s;
  prs::Profile p = profile;
  p.steer_base = steer_base;
  s.steer = prs_tb::steering_matrix(p, geometry, grid);
  p.steer_crc = prs::crc32_words(s.steer);
  s.image = prs_tb::encode_image(p);
  s.profile = prs::decode_profile(s.image);
  s.seal = prs::crc32_words(s.image);
  return s;
}

void busy_memory(Env &env) {
  env.axi.cfg.min_latency = 4;
  env.axi.cfg.max_latency = 60;
  env.axi.cfg.ready_stall = 0.2;
  env.axi.cfg.valid_stall = 0.2;
  env.axi.cfg.reorder = true;
  env.axi.cfg.interleave = true;
}

// bench

Bench::Bench(Env &e, const Layout &layout) : env(e), host(e, layout), ring(layout.ring_size) {
  env.axi.on_write = [this](uint64_t addr, unsigned beats, uint32_t user) {
    const Layout &l = host.layout;
    const uint64_t ring_end = l.ring_base + uint64_t(l.ring_size) * 32;
    if (addr >= l.ring_base && addr < ring_end) {
      for (unsigned b = 0; b < beats; ++b) {
        const uint64_t index = (addr - l.ring_base) / 32 + b;
        if (index < ring_written_.size()) {
          ring_written_[index] = env.core_cycle;
          ring_user_[index] = user;
        }
      }
      return;
    }
    TagWrites &w = writes[uint16_t(user & 0xFFFF)];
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
    }
  };
  env.src.on_accept = [this](const prs_tb::Beat &) {
    accepted_beats_++;
    if (accept_job_ >= jobs.size()) return;
    FrameJob &j = jobs[accept_job_];
    const uint64_t start = accept_job_end_;
    if (accepted_beats_ == start + 1) j.first_beat_cycle = env.core_cycle;
    if (accepted_beats_ == start + j.beats) {
      j.last_beat_cycle = env.core_cycle;
      accept_job_end_ += j.beats;
      accept_job_++;
    }
  };
  env.core_hooks.push_back([this]() { hook(); });
}

bool Bench::bring_up(unsigned slot, const SlotSetup &setup, uint32_t ring_size, uint64_t commit_limit) {
  host.layout.ring_size = ring_size;
  ring = prs::Ring(ring_size);
  ring_response_.assign(ring_size, 0);
  ring_written_.assign(ring_size, 0);
  ring_user_.assign(ring_size, 0);
  head_seen = 0;
  env.reset_all();
  env.check(host.configure() == 0, "layout registers written without PSLVERR");
  env.check(env.apb.write(PRS_IRQ_ENABLE, 0xF) == 0, "IRQ_ENABLE written");
  host.place_steer(setup);
  env.check(host.write_image(slot, setup.image) == 0, "slot " + std::to_string(slot) + " image written without PSLVERR");
  env.check(!host.commit(slot, setup.seal), "commit of slot " + std::to_string(slot) + " written");
  const uint32_t status = host.wait_commit(commit_limit);
  const bool armed = (status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED;
  env.check(armed, "slot " + std::to_string(slot) + " armed, COMMIT_STATUS " + hex(status));
  env.check(host.enable(true) == 0, "CTRL.ENABLE set");
  return armed;
}

uint16_t Bench::add_frame(unsigned slot, const SlotSetup &setup, const Scene &scene, const std::string &label,
                          uint64_t gap) {
  return add_samples(slot, setup, std::make_shared<FrameSamples>(make_frame(setup.profile, scene)), label, gap);
}

uint16_t Bench::add_samples(unsigned slot, const SlotSetup &setup, std::shared_ptr<FrameSamples> samples,
                            const std::string &label, uint64_t gap) {
  FrameJob j;
  j.frame = next_frame++;
  j.slot = slot;
  j.setup = &setup;
  j.samples = samples;
  j.label = label;
  j.gap = gap;
  j.beats = uint64_t(samples->chirps) * samples->instants * 2;
  jobs.push_back(std::move(j));
  return jobs.back().frame;
}

FrameJob &Bench::job(uint16_t frame) {
  for (FrameJob &j : jobs)
    if (j.frame == frame) return j;
  return jobs.front();
}

void Bench::expect_closed(uint16_t frame, unsigned status, unsigned reason) {
  FrameJob &j = job(frame);
  j.status = status;
  j.reason = reason;
}

const prs::FrameOutput &Bench::model(FrameJob &j) {
  if (!j.model_ready) {
    j.out = prs::run_frame(j.setup->profile, j.setup->steer, frame_chirps(*j.samples), j.frame, j.slot);
    j.model_ready = true;
  }
  return j.out;
}

void Bench::feed() {
  if (fed >= jobs.size()) return;
  if (!env.src.queue.empty() || accepted_beats_ < feed_end_) {
    idle_since_ = 0;
    return;
  }
  if (idle_since_ == 0) idle_since_ = env.core_cycle;
  if (env.core_cycle - idle_since_ < jobs[fed].gap) return;
  prs_tb::push_frame(env.src, *jobs[fed].samples);
  feed_end_ += jobs[fed].beats;
  fed++;
  idle_since_ = 0;
}

void Bench::hook() {
  feed();
  Vprs_top *t = env.top;
  const Layout &l = host.layout;
  if (t->m_axi_bvalid && t->m_axi_bready) {
    auto it = aw_by_id_.find(t->m_axi_bid);
    if (it != aw_by_id_.end()) {
      const AwEntry &a = it->second;
      if (a.addr >= l.ring_base && a.addr < l.ring_base + uint64_t(l.ring_size) * 32)
        for (unsigned b = 0; b < a.beats; ++b) {
          const uint64_t index = (a.addr - l.ring_base) / 32 + b;
          if (index < ring_response_.size()) ring_response_[index] = env.core_cycle + 1;
        }
      aw_by_id_.erase(it);
    }
  }
  if (t->m_axi_awvalid && t->m_axi_awready)
    aw_by_id_[t->m_axi_awid] = AwEntry{t->m_axi_awaddr, unsigned(t->m_axi_awlen) + 1, t->m_axi_awuser};
  for (auto &h : hooks) h();
}

void Bench::poll() {
  env.run_core(poll_interval);
  const uint32_t head = env.apb.read(PRS_RING_HEAD);
  const uint64_t now = env.core_cycle;
  if (head == head_seen) return;
  const uint32_t index = head & PRS_RING_INDEX_MASK;
  if (index >= host.layout.ring_size || (head & ~(PRS_RING_INDEX_MASK | PRS_RING_WRAP))) {
    env.check(false, "RING_HEAD " + hex(head) + " is a ring position");
    head_seen = head;
    return;
  }
  read_published(head_seen, head);
  while (ring.head_register() != head && modelled < jobs.size() && modelled < fed) model_frame(jobs[modelled++], now);
  env.check(ring.head_register() == head,
            "RING_HEAD " + hex(head) + " equals the model's head " + hex(ring.head_register()));
  head_seen = head;
  if (host_reads) drain();
}

void Bench::read_published(uint32_t from, uint32_t to) {
  const uint32_t size = host.layout.ring_size;
  auto position = [&](uint32_t reg) { return (reg & PRS_RING_INDEX_MASK) + ((reg & PRS_RING_WRAP) ? size : 0); };
  uint32_t at = position(from);
  const uint32_t end = position(to);
  auto record_at = [&](uint32_t pos) {
    prs::Record r;
    const uint64_t addr = host.layout.ring_base + uint64_t(pos % size) * 32;
    for (unsigned w = 0; w < 8; ++w) r[w] = env.mem.read32(addr + 4 * w);
    return r;
  };
  while (at != end) {
    prs_tb::RingFrame f;
    f.index = at % size;
    f.record = record_at(at);
    at = (at + 1) % (2 * size);
    if ((f.record[0] & 0xFF) != 0xF1) {
      env.check(false, "ring record " + std::to_string(f.index) + " after the head is a frame record (word 0 " +
                           hex(f.record[0]) + ")");
      continue;
    }
    const unsigned count = (f.record[1] >> 16) & 0x7FF;
    for (unsigned k = 0; k < count && at != end; ++k) {
      f.detections.push_back(record_at(at));
      at = (at + 1) % (2 * size);
    }
    seen[uint16_t(f.record[0] >> 16)] = f;
  }
}

void Bench::drain() {
  const uint32_t head = env.apb.read(PRS_RING_HEAD);
  if (head != head_seen) return;   // checked at the next poll first
  env.apb.write(PRS_RING_TAIL, head);
  ring.set_tail_register(head);
}

void Bench::model_frame(FrameJob &j, uint64_t poll_cycle) {
  prs::FrameSummary summary;
  std::vector<prs::Record> detections;
  if (j.status == prs::kGood) {
    const prs::FrameOutput &out = model(j);
    summary = out.summary;
    detections = out.detection_records;
  } else {
    summary = prs::closed_frame(j.frame, j.slot, j.status, j.reason);
  }
  const prs::Ring::Outcome outcome = ring.write_frame(summary, detections);
  j.recorded = outcome.recorded;
  j.ring_done = true;
  compare_frame(j, outcome, poll_cycle);
  if (j.status == prs::kGood) check_tag_writes(j);
  writes.erase(j.frame);
}

void Bench::compare_frame(FrameJob &j, const prs::Ring::Outcome &outcome, uint64_t poll_cycle) {
  const std::string who = j.label + " (frame " + std::to_string(j.frame) + ")";
  if (!outcome.recorded) {
    std::printf("  %s: no room for its frame record in the model ring, counted as unrecorded\n", who.c_str());
    return;
  }
  published_frames++;
  j.publish_cycle = poll_cycle;
  const Layout &l = host.layout;
  unsigned bad = 0, unanswered = 0, mistagged = 0, shown = 0;
  uint64_t last_detection_write = 0;
  for (const auto &w : outcome.writes) {
    const uint32_t index = w.first;
    prs::Record seen;
    for (unsigned k = 0; k < 8; ++k) seen[k] = env.mem.read32(l.ring_base + uint64_t(index) * 32 + 4 * k);
    if (seen != w.second) {
      bad++;
      if (shown++ < 6) {
        std::printf("  %s ring record %u expected:", who.c_str(), index);
        for (uint32_t x : w.second) std::printf(" %08x", x);
        std::printf("\n  %s ring record %u seen:    ", who.c_str(), index);
        for (uint32_t x : seen) std::printf(" %08x", x);
        std::printf("\n");
      }
    }
    const bool answered = ring_written_[index] >= j.first_beat_cycle && ring_response_[index] >= ring_written_[index] &&
                          ring_response_[index] <= poll_cycle;
    if (!answered) unanswered++;
    if ((ring_user_[index] & 0xFFFF) != j.frame) mistagged++;
    j.last_response_cycle = std::max(j.last_response_cycle, ring_response_[index]);
    if (index != outcome.frame_index) {
      last_detection_write = std::max(last_detection_write, ring_written_[index]);
      j.last_detection_response_cycle = std::max(j.last_detection_response_cycle, ring_response_[index]);
    }
  }
  const prs::Record &frame_record = outcome.writes.back().second;
  const unsigned status = (frame_record[0] >> 8) & 3;
  const unsigned reason = (frame_record[1] >> 8) & 0x1F;
  char text[200];
  std::snprintf(text, sizeof text, "%s: frame record and %zu detection records equal the model's (status %u, reason %s)",
                who.c_str(), outcome.writes.size() - 1, status, reason_name(reason));
  env.check(bad == 0, std::string(text) + (bad ? ", " + std::to_string(bad) + " records differ" : ""));
  if (check_publish)
    env.check(unanswered == 0, who + ": every record written and answered before RING_HEAD showed it (" +
                                   std::to_string(unanswered) + " not)");
  env.check(mistagged == 0, who + ": ring writes carry the frame number in AxUSER (" + std::to_string(mistagged) + " not)");
  env.check(ring_written_[outcome.frame_index] >= last_detection_write,
            who + ": frame record written after its detection records");
}

void Bench::check_tag_writes(FrameJob &j) {
  const std::string who = j.label + " (frame " + std::to_string(j.frame) + ")";
  auto it = writes.find(j.frame);
  if (it == writes.end()) {
    env.check(false, who + ": cube writes tagged with the frame");
    return;
  }
  const TagWrites &w = it->second;
  j.half = w.half;
  env.check(w.half >= 0 && !w.mixed_half && w.outside == 0,
            who + ": every cube write in one half (half " + std::to_string(w.half) + ", " + std::to_string(w.outside) +
                " outside)");
  env.check(!w.mixed_slot && w.slot == j.slot, who + ": AxUSER slot " + std::to_string(j.slot) + " on every cube write");
  if (!check_cubes || w.half < 0) return;

  const prs::Profile &p = j.setup->profile;
  const prs::FrameOutput &out = model(j);
  const uint64_t base = host.layout.half[w.half];
  struct Region {
    const char *name;
    uint64_t start, bytes;
  } regions[] = {{"range cube", 0, uint64_t(p.R) * p.Nc * 64},
                 {"exponent table", p.exponent_base, p.Nc},
                 {"range-Doppler cube", p.rd_base, uint64_t(p.R) * p.N_d * p.C * 4}};
  for (const Region &r : regions) {
    unsigned bad = 0;
    for (uint64_t off = r.start; off < r.start + r.bytes; ++off) {
      const uint8_t want = off < out.half.size() ? out.half[off] : 0;
      const uint8_t seen = w.data.read8(base + off);
      if (want != seen && ++bad <= 4)
        std::printf("  %s: %s byte %s expected %02x seen %02x\n", who.c_str(), r.name, hex(off).c_str(), want, seen);
    }
    env.check(bad == 0, who + ": " + r.name + " equals the model's (" + std::to_string(bad) + " bytes differ)");
  }
}

uint32_t Bench::frames_closed() {
  return env.apb.read(PRS_FRAMES_DONE) + env.apb.read(PRS_FRAMES_ABORTED) + env.apb.read(PRS_FRAMES_DROPPED);
}

bool Bench::design_idle() {
  if (fed < jobs.size() || !env.src.queue.empty() || accepted_beats_ < feed_end_) return false;
  const uint32_t status = env.apb.read(PRS_STATUS);
  if (status & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)) return false;
  return env.apb.read(PRS_FRAME_COUNT) == jobs.size() && frames_closed() == jobs.size();
}

bool Bench::run_to_idle(uint64_t limit) {
  const uint64_t start = env.core_cycle;
  unsigned round = 0;
  while (true) {
    poll();
    if ((++round & 15) == 0 && design_idle()) break;
    if (env.core_cycle - start > limit) {
      const uint32_t status = env.apb.read(PRS_STATUS);
      std::printf("  idle not reached: STATUS %s FRAME_COUNT %u DONE %u ABORTED %u DROPPED %u, %zu of %zu frames fed\n",
                  hex(status).c_str(), env.apb.read(PRS_FRAME_COUNT), env.apb.read(PRS_FRAMES_DONE),
                  env.apb.read(PRS_FRAMES_ABORTED), env.apb.read(PRS_FRAMES_DROPPED), fed, jobs.size());
      env.check(false, "every frame closed within " + std::to_string(limit) + " core cycles");
      break;
    }
  }
  poll();
  const uint64_t now = env.core_cycle;
  while (modelled < jobs.size() && modelled < fed) model_frame(jobs[modelled++], now);
  const uint32_t head = env.apb.read(PRS_RING_HEAD);
  env.check(head == ring.head_register(),
            "RING_HEAD " + hex(head) + " equals the model's head " + hex(ring.head_register()) + " once idle");
  for (const FrameJob &j : jobs)
    if (!j.ring_done) env.check(false, j.label + " (frame " + std::to_string(j.frame) + "): accounted in the ring");
  return modelled == jobs.size();
}

bool Bench::run_until_recorded(uint16_t frame, uint64_t limit) {
  const uint64_t start = env.core_cycle;
  while (env.core_cycle - start <= limit) {
    poll();
    for (const FrameJob &j : jobs)
      if (j.frame == frame && j.ring_done) return true;
  }
  env.check(false, "frame " + std::to_string(frame) + " recorded within " + std::to_string(limit) + " core cycles");
  return false;
}

void Bench::check_reg(uint32_t addr, uint32_t value, const std::string &name) {
  check_reg_mask(addr, 0xFFFFFFFFu, value, name);
}

void Bench::check_reg_mask(uint32_t addr, uint32_t mask, uint32_t value, const std::string &name) {
  uint32_t seen = 0;
  const bool error = env.apb.read(addr, seen);
  env.check(!error && (seen & mask) == value,
            name + " reads " + hex(value) + " (seen " + hex(seen & mask) + (error ? ", PSLVERR" : "") + ")");
}

// registry

std::vector<CaseInfo> &case_table() {
  static std::vector<CaseInfo> table;
  return table;
}

CaseRegistration::CaseRegistration(const char *name, std::function<void(Env &)> run, uint64_t watchdog) {
  case_table().push_back(CaseInfo{name, run, watchdog});
}

}  // namespace e2e
