#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "e2e_bench.h"

namespace {

using e2e::Bench;
using prs_tb::Env;
using prs_tb::FrameSamples;
using prs_tb::reason_name;
using prs_tb::Scene;
using prs_tb::SlotSetup;
using prs_tb::Target;

const double pi = std::acos(-1.0);

// core cycles after a frame is queued at the source, over which near-start COMMIT writes are spread
const unsigned kStartWindow = 32;

int16_t hamming(unsigned n, unsigned length) {
  return int16_t(std::lround(32767.0 * (0.54 - 0.46 * std::cos(2.0 * pi * (n + 0.5) / length))));
}

struct Entry {
  std::string name;
  SlotSetup setup;
  double weight = 1.0;
};

// capture shape: the beats of a frame fit every profile of the same shape
struct Shape {
  unsigned R = 0, D = 0, Nc = 0;
  bool operator==(const Shape &o) const { return R == o.R && D == o.D && Nc == o.Nc; }
};

Shape shape_of(const prs::Profile &p) { return Shape{p.R, p.D, p.Nc}; }

// the profiles of the run; each has its own steering matrix at its own address
std::deque<Entry> make_profiles(const prs_tb::Layout &layout) {
  std::deque<Entry> list;
  auto add = [&](const std::string &name, prs::Profile p, bool sine_grid, double weight) {
    const uint64_t steer = layout.steer(unsigned(list.size()));
    list.push_back(Entry{name, sine_grid ? e2e::make_slot(p, steer) : prs_tb::prepare_slot(p, steer), weight});
  };

  prs::Profile a = prs_tb::base_profile(7, 0, 1, 17, 5);
  add("128 points CA", a, true, 1.0);

  prs::Profile a2 = prs_tb::base_profile(7, 0, 1, 17, 5);
  for (unsigned n = 0; n < 128; ++n) a2.range_window[n] = hamming(n, 128);
  for (unsigned l = 0; l < 17; ++l) a2.doppler_window[l] = hamming(l, 17);
  a2.cfar_mode = 1;
  a2.cfar_comb = 1;
  a2.rg_guard = 1;
  a2.rg_train_log2 = 3;
  a2.dp_guard = 2;
  a2.dp_train_log2 = 3;
  a2.alpha = 10 * 256;
  a2.dop_shift = 4;
  a2.n_az = 8;
  a2.n_el = 2;
  a2.beam_shift = 3;
  add("128 points GO", a2, false, 1.0);

  prs::Profile b = prs_tb::base_profile(7, 1, 1, 17, 5);
  b.cfar_mode = 2;
  b.cfar_comb = 2;
  b.dp_train_log2 = 1;
  b.n_az = 4;
  b.n_el = 2;
  b.dc_shift = 5;
  add("128 points decimation 2 SO", b, true, 1.0);

  prs::Profile c = prs_tb::base_profile(7, 0, 2, 17, 5);
  c.cfar_mode = 3;
  c.cfar_comb = 3;
  c.os_k_range = 3;
  c.os_k_dop = 4;
  c.n_az = 16;
  c.beam_shift = 3;
  add("128 points 2 transmitters OS", c, true, 1.0);

  prs::Profile d = prs_tb::base_profile(10, 0, 1, 17, 5);
  d.rg_guard = 3;
  add("1024 points CA", d, true, 0.35);

  prs::Profile e = prs_tb::base_profile(7, 0, 1, 33, 6);
  e.cfar_comb = 2;
  e.dp_guard = 3;
  e.dp_train_log2 = 4;
  e.n_az = 8;
  add("128 points 64 Doppler", e, false, 0.8);

  prs::Profile m = prs_tb::base_profile(7, 0, 2, 17, 5);
  m.mimo = 1;
  m.bands_log2 = 2;
  m.band_shift[0] = 0;
  m.band_shift[1] = 16;
  m.dp_train_log2 = 1;
  add("128 points DDM", m, false, 0.8);
  return list;
}

// one commit request that was accepted, from the request to activation or rejection
struct Commit {
  unsigned slot = 0;
  int profile = -1;             // entry index; -1 for an image that must fail its check
  bool at_frame = false;
  uint16_t target = 0;
  unsigned want = 0;            // the model's verdict at the check
  uint64_t requested = 0;
  size_t first_job = 0;         // first job added after the request
  bool armed_seen = false;
  enum State { kOpen, kActive, kRejected } state = kOpen;
  uint16_t first_frame = 0;
  unsigned base_slot = 0;
  int base_profile = 0;
};

struct JobPlan {
  int commit = -1;              // commit that may decide the profile
  bool may_take = false;
  bool must_take = false;
  unsigned base_slot = 0;
  int base_profile = 0;
  int taken = -1;               // entry index once known
  bool ecc = false;
  bool ecc_armed = false;
  bool framing = false;
  unsigned range = 0;           // R of the frame's shape
  uint64_t release = 0;         // frame timing rule: the half is free from this cycle
  uint64_t bound = 0;
};

class Run {
 public:
  Run(Env &env, uint64_t seed, unsigned frames, double margin, const std::vector<std::string> &skip);
  void run();
  double abort_rate = 0.04;
  bool rotate = false;          // switch to the least used profile, so that a short run meets every one

 private:
  Env &env;
  Bench bench;
  std::mt19937_64 rng;
  unsigned frames;
  std::deque<Entry> profiles;
  Entry bad_range;
  std::vector<JobPlan> plans;
  std::vector<Commit> commits;
  int open = -1;
  unsigned running_slot = 0;
  uint16_t running_since = 0;
  uint32_t reported = 0;
  int running_profile = 0;
  std::array<prs::Image, 4> shadow;
  std::array<bool, 4> shadow_known{};
  size_t last_fed = 0;
  bool started = false;
  bool ready_low = false;
  bool ready_seen = false;
  bool ready_in_reset = false;
  uint64_t next_action = 0;
  uint64_t hold_cycles = 0;
  uint64_t hold_since = 0;
  size_t accounted = 0;
  double margin = 0.0;

  unsigned accepted = 0, switches = 0, rejections = 0, aborts = 0, ecc_aborts = 0, dropped = 0, ambiguous = 0;
  unsigned requests_near_start = 0, requests_in_capture = 0, rejections_replaced = 0;
  std::array<unsigned, 8> requests_by_open_state{};
  std::array<unsigned, 32> rejected_by{};
  std::vector<std::pair<int64_t, bool>> start_order;   // COMMIT write after the frame was queued, ordered after it
  std::set<size_t> failed_frames;
  std::array<unsigned, 16> picked{};
  std::array<int, 4> slot_profile{{-2, -2, -2, -2}};   // image in each shadow slot, -2 while unknown
  unsigned ready_episodes = 0, lost = 0;
  double worst_processing = 0.0;

  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  unsigned pick(unsigned n) { return unsigned(rng() % n); }
  std::string frame_text(size_t k) const {
    return "frame " + std::to_string(k) + (k < bench.jobs.size() ? " (" + bench.jobs[k].label + ")" : std::string());
  }
  std::string fed_text() const { return bench.fed ? frame_text(bench.fed - 1) : std::string("before the first frame"); }

  const SlotSetup &setup_of(int profile) const { return profile < 0 ? bad_range.setup : profiles[profile].setup; }
  const std::string &name_of(int profile) const { return profile < 0 ? bad_range.name : profiles[profile].name; }
  std::string label_of(int profile, const JobPlan &plan) const {
    return name_of(profile) + (plan.ecc ? ", double-bit error in the cube writer buffer" : "") +
           (plan.framing ? ", chirp end missing" : "");
  }
  uint64_t processing_bound(const prs::Profile &p, unsigned detections) const;
  Scene scene_for(const prs::Profile &p);

  void hook();
  enum Added { kAdded, kTiming, kHeld };
  Added add_job();
  void corrupt_fed();
  void arm_ecc();
  void release_memory();
  bool ensure_bound(size_t k);
  void account_processing();
  void poll_frames();

  uint32_t read(uint32_t addr) { return env.apb.read(addr); }
  void poll_commit();
  void resolve(int id, bool active, uint16_t first);
  void action();
  int pick_profile(int other_than);
  void request(unsigned slot, uint32_t seal, bool at_frame, uint16_t frame, int profile, const char *kind,
               bool near_start, bool starting_frame = false);
  std::vector<unsigned> idle_slots();
  unsigned write_slot(unsigned slot, int profile);
};

Run::Run(Env &e, uint64_t seed, unsigned n, double slack, const std::vector<std::string> &skip)
    : env(e), bench(e, prs_tb::Layout()), rng(seed * 7919 + 17), frames(n) {
  margin = slack;
  profiles = make_profiles(bench.host.layout);
  for (Entry &entry : profiles)
    for (const std::string &word : skip)
      if (entry.name.find(word) != std::string::npos) {
        std::printf("  profile %s left out of the switches\n", entry.name.c_str());
        entry.weight = 0.0;
      }
  prs::Profile wrong = profiles[0].setup.profile;
  wrong.rg_guard = 5;
  bad_range = Entry{"rg_guard 5", prs_tb::prepare_slot(wrong, bench.host.layout.steer(12)), 0.0};
  bench.poll_interval = 16;
  bench.hooks.push_back([this] { hook(); });
}

uint64_t Run::processing_bound(const prs::Profile &p, unsigned detections) const {
  const double channels = p.mimo ? 16.0 : 16.0 * p.n_tx;
  const double virtuals = 16.0 * p.n_tx;
  const double bw = 6.0 * 16.0 / (173.0 + 16.0);
  const double cells = double(p.R) * channels * p.N_d;
  const double drain = 4.0 * p.R + 6200.0;
  const double dop = std::max(cells / 4.0 + 200.0 * p.R / 4.0, cells / 8.0 / bw);
  const double cfar = double(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4.0, channels / 4.0);
  const double bursts = p.mimo ? p.n_tx : std::ceil(p.n_tx / 8.0) + 1.0;
  const double gather = std::max(64.0 * p.n_tx, 32.0 * bursts * 175.0 / 16.0);
  const double beam = std::ceil(detections / 32.0 + 1.0) * (std::max(double(p.n_az * p.n_el) * virtuals, gather) + 300.0);
  return uint64_t(std::ceil(drain + dop + cfar + beam));
}

Scene Run::scene_for(const prs::Profile &p) {
  Scene s;
  s.noise_rms = 4.0;
  s.seed = rng();
  const unsigned count = 1 + pick(3);
  for (unsigned k = 0; k < count; ++k) {
    Target t;
    t.range_bin = 6.0 + (p.R - 12.0) * unit();
    t.doppler_bin = (unit() - 0.5) * (p.N_d - 6.0);
    t.sine_angle = -0.7 + 1.4 * unit();
    t.amplitude = 0.04 + 0.16 * unit();
    s.targets.push_back(t);
  }
  return s;
}

// per core cycle: corrupt a frame that was just queued, queue the next frame when the rules allow it
void Run::hook() {
  // TREADY may never fall once it has risen after the last reset; each low episode is reported with the frame
  // being fed, or as part of bring-up
  if (env.top->s_axis_tready) {
    ready_seen = true;
    ready_low = false;
  } else if (ready_seen && !ready_low && env.top->core_rst_n && env.top->ing_rst_n) {
    ready_low = true;
    ready_episodes++;
    env.check(false, "s_axis_tready low at core cycle " + std::to_string(env.core_cycle) + " while " +
                         (started ? fed_text() + " is fed" : std::string("the first slot is set up after reset")));
  }
  if (!env.top->core_rst_n || !env.top->ing_rst_n) {
    if (env.top->s_axis_tready && !ready_in_reset) {
      ready_in_reset = true;
      env.check(false, "s_axis_tready high at core cycle " + std::to_string(env.core_cycle) + " with core_rst_n " +
                           std::to_string(env.top->core_rst_n) + " and ing_rst_n " + std::to_string(env.top->ing_rst_n));
    }
    ready_seen = false;
  }
  if (!started) return;
  if (bench.fed != last_fed) {
    corrupt_fed();
    last_fed = bench.fed;
  }
  if (bench.fed == bench.jobs.size() && bench.jobs.size() < frames && env.src.queue.empty()) {
    const Added added = add_job();
    if (added != kHeld && hold_since) {
      hold_cycles += env.core_cycle - hold_since;
      hold_since = 0;
    } else if (added == kHeld && !hold_since) {
      hold_since = env.core_cycle;
    }
  }
}

// a chirp end taken away half way through the frame: CHIRP_END
void Run::corrupt_fed() {
  const size_t k = bench.fed - 1;
  if (!plans[k].framing) return;
  const FrameSamples &s = *bench.jobs[k].samples;
  const size_t per_chirp = size_t(s.instants) * 2;
  const size_t total = per_chirp * s.chirps;
  auto &queue = env.src.queue;
  if (queue.size() != total) {
    env.check(false, frame_text(k) + ": framing error placed (queue holds " + std::to_string(queue.size()) + " beats)");
    return;
  }
  const size_t chirp = s.chirps / 2;
  queue[(chirp + 1) * per_chirp - 1].user &= uint8_t(~prs_tb::TUSER_CHIRP_END);
}

Run::Added Run::add_job() {
  const size_t n = bench.jobs.size();

  // frame timing rule: frame n starts after frame n - 2 has released its half
  if (n >= 2) {
    if (!ensure_bound(n - 2)) return kTiming;
    if (env.core_cycle <= plans[n - 2].release) return kTiming;
  }

  // profile: the running one, or the open commit's when it must or may take effect at this frame
  JobPlan plan;
  plan.base_slot = running_slot;
  plan.base_profile = running_profile;
  if (open >= 0) {
    Commit &c = commits[open];
    plan.commit = open;
    if (c.want != 0) {
      plan.may_take = false;
    } else {
      const bool due = !c.at_frame || uint16_t(n) == c.target;
      const bool passed = c.at_frame && int16_t(uint16_t(n - c.target)) > 0;
      if (c.armed_seen && (due || passed)) {
        plan.must_take = plan.may_take = true;
      } else if (due || passed) {
        // it may arm before this frame starts: only a frame of the same shape can go now
        if (!(shape_of(setup_of(c.profile).profile) == shape_of(setup_of(plan.base_profile).profile))) return kHeld;
        plan.may_take = true;
        ambiguous++;
      }
    }
  }
  int generate = plan.must_take ? commits[open].profile : plan.base_profile;
  if (plan.may_take && !plan.must_take && (rng() & 1)) generate = commits[open].profile;
  const SlotSetup &gen = setup_of(generate);

  // aborts: never two in a row, so the frame after each is checked exact
  const bool after_abort = n > 0 && (plans[n - 1].ecc || plans[n - 1].framing);
  if (n > 0 && !after_abort && unit() < abort_rate) {
    if (rng() & 1)
      plan.ecc = true;
    else
      plan.framing = true;
  }

  auto samples = std::make_shared<FrameSamples>(prs_tb::make_frame(gen.profile, scene_for(gen.profile)));
  const int initial = plan.must_take ? commits[open].profile : plan.base_profile;
  const unsigned slot = plan.must_take ? commits[open].slot : plan.base_slot;
  if (!plan.may_take || plan.must_take) plan.taken = initial;
  plan.range = gen.profile.R;
  plans.push_back(plan);
  bench.add_samples(slot, setup_of(initial), samples, label_of(initial, plan));
  if (plan.ecc) bench.expect_closed(uint16_t(n), prs::kAborted, PRS_RSN_ECC_DATA);
  if (plan.framing) bench.expect_closed(uint16_t(n), prs::kAborted, PRS_RSN_CHIRP_END);
  if (plan.ecc || plan.framing) aborts++;
  if (plan.ecc) ecc_aborts++;
  return kAdded;
}

// the cube writer buffer holds data of the frame being captured once the frame before has left the
// capture pipeline, which takes up to 4,200 + 4 R cycles after its last sample
void Run::arm_ecc() {
  for (size_t k = bench.modelled; k < bench.fed && k < plans.size(); ++k) {
    JobPlan &p = plans[k];
    e2e::FrameJob &j = bench.jobs[k];
    if (!p.ecc || p.ecc_armed || j.first_beat_cycle == 0) continue;
    const uint64_t ahead = k > 0 ? 4200 + 4 * plans[k - 1].range + 2000 : 0;
    if (env.core_cycle < j.first_beat_cycle + std::max<uint64_t>(j.beats * 575 * 45 / 160 / 100, ahead)) continue;
    if (j.last_beat_cycle) {
      // the host was busy past the frame's capture, so the frame runs without the error
      std::printf("  %s: ECC injection left out, the frame was captured before it could be armed\n", frame_text(k).c_str());
      p.ecc = false;
      j.status = prs::kGood;
      j.reason = 0;
      j.label = label_of(p.taken >= 0 ? p.taken : p.base_profile, p);
      aborts--;
      ecc_aborts--;
      continue;
    }
    env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_DOUBLE | PRS_RAM_CUBE_BUF);
    p.ecc_armed = true;
    if (k > 0)
      std::printf("  %s: double-bit injection armed at cycle %llu, %llu cycles after the last sample of frame %zu\n",
                  frame_text(k).c_str(), (unsigned long long)env.core_cycle,
                  (unsigned long long)(env.core_cycle - bench.jobs[k - 1].last_beat_cycle), k - 1);
  }
}

// the processing time bound of the frame timing rule, once the frame's capture has ended
bool Run::ensure_bound(size_t k) {
  JobPlan &plan = plans[k];
  const e2e::FrameJob &job = bench.jobs[k];
  if (plan.release) return true;
  if (job.last_beat_cycle == 0 || !job.samples) return false;
  if (k > 0 && !ensure_bound(k - 1)) return false;
  std::vector<int> candidates;
  if (plan.taken >= 0) {
    candidates.push_back(plan.taken);
  } else {
    candidates.push_back(plan.base_profile);
    if (plan.commit >= 0) candidates.push_back(commits[plan.commit].profile);
  }
  uint64_t bound = 0;
  for (int c : candidates) {
    if (c < 0) continue;
    const SlotSetup &s = setup_of(c);
    if (!(shape_of(s.profile) == Shape{job.samples->instants / s.profile.D, s.profile.D, job.samples->chirps})) continue;
    const prs::FrameOutput out = prs::run_frame(s.profile, s.steer, prs_tb::frame_chirps(*job.samples), job.frame, 0);
    bound = std::max(bound, processing_bound(s.profile, unsigned(out.detection_records.size())));
  }
  // processing starts at the end of capture, or when the frame before has let its half go
  const uint64_t start = std::max(job.last_beat_cycle, k > 0 ? plans[k - 1].release : 0);
  plan.bound = start + bound - job.last_beat_cycle;
  plan.release = start + uint64_t(double(bound) * (1.0 + margin));
  return true;
}

// a good frame's last ring response must come within the bound after its last sample
void Run::account_processing() {
  for (; accounted < bench.modelled; ++accounted) {
    const JobPlan &plan = plans[accounted];
    const e2e::FrameJob &job = bench.jobs[accounted];
    if (job.status != prs::kGood || !job.recorded || !plan.bound || job.last_response_cycle < job.last_beat_cycle) continue;
    const uint64_t seen = job.last_response_cycle - job.last_beat_cycle;
    worst_processing = std::max(worst_processing, double(seen) / double(plan.bound));
    if (seen <= plan.bound) continue;
    env.check(false, frame_text(accounted) + ": last record answered " + std::to_string(seen) +
                         " cycles after the last sample, over the frame timing rule's " + std::to_string(plan.bound));
    // the frame two later started before this one let its half go, so it is dropped; checking it as
    // dropped keeps the ring model in step with the design for the rest of the run
    const size_t later = accounted + 2;
    if (later < bench.jobs.size() && bench.jobs[later].first_beat_cycle &&
        bench.jobs[later].first_beat_cycle < job.last_response_cycle) {
      std::printf("  %s expected dropped with NO_HALF, because frame %zu overran the bound\n", frame_text(later).c_str(),
                  accounted);
      bench.expect_closed(uint16_t(later), prs::kDropped, PRS_RSN_NO_HALF);
      if (plans[later].ecc || plans[later].framing) aborts--;
      if (plans[later].ecc) ecc_aborts--;
      plans[later].ecc = plans[later].framing = false;
      dropped++;
    }
  }
}

void Run::release_memory() {
  // the frame timing rule of frame k + 2 still needs the samples of frame k
  for (size_t k = 0; k < bench.modelled && k + 2 < bench.jobs.size(); ++k) {
    e2e::FrameJob &j = bench.jobs[k];
    if (!j.samples) continue;
    j.samples.reset();
    j.out = prs::FrameOutput();
  }
}

void Run::resolve(int id, bool active, uint16_t first) {
  Commit &c = commits[id];
  c.state = active ? Commit::kActive : Commit::kRejected;
  c.first_frame = first;
  const std::string who = "commit of slot " + std::to_string(c.slot) + " (" + name_of(c.profile) + ")";
  if (active) {
    env.check(c.want == 0, who + " took effect at frame " + std::to_string(first) + ", model verdict " + reason_name(c.want));
    env.check(first >= c.first_job, who + " took effect at frame " + std::to_string(first) + ", first frame queued after the request " +
                                        std::to_string(c.first_job));
    if (c.at_frame)
      env.check(first == c.target, who + " with AT_FRAME " + std::to_string(c.target) + " took effect at frame " +
                                       std::to_string(first));
    running_slot = c.slot;
    running_profile = c.profile;
    running_since = first;
  }
  for (size_t k = c.first_job; k < plans.size(); ++k) {
    JobPlan &p = plans[k];
    if (p.commit != id) continue;
    const bool takes = active && k >= first;
    if (takes && !p.may_take)
      env.check(false, frame_text(k) + " took the profile of the " + who + " although the commit could not be armed before it started");
    if (!takes && p.must_take)
      env.check(false, frame_text(k) + " kept the old profile although the " + who + " was armed before it started");
    const int taken = takes ? c.profile : p.base_profile;
    const unsigned slot = takes ? c.slot : p.base_slot;
    // a frame recorded before the commit settled was checked against the running profile
    const int checked = p.taken >= 0 ? p.taken : p.base_profile;
    if (checked != taken && bench.jobs[k].ring_done)
      env.check(false, frame_text(k) + ": recorded and checked against " + name_of(checked) +
                           " before the commit settled, but it took " + name_of(taken));
    p.taken = taken;
    bench.jobs[k].slot = slot;
    bench.jobs[k].setup = &setup_of(taken);
    bench.jobs[k].label = label_of(taken, p);
  }
  if (open == id) open = -1;
}

// COMMIT_STATUS always shows the latest event, so it is read before every request
void Run::poll_commit() {
  const uint32_t cs = read(PRS_COMMIT_STATUS);
  const unsigned result = cs & PRS_CS_RESULT_MASK;
  const unsigned slot = (cs & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT;
  const unsigned reason = (cs & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
  const uint16_t frame = uint16_t(cs >> PRS_CS_FRAME_SHIFT);
  if (open < 0 || slot != commits[open].slot) {
    // with nothing pending, an active report can only repeat the last commit that took effect
    if (result == PRS_CS_ACTIVE && cs != reported && !(slot == running_slot && frame == running_since)) {
      reported = cs;
      env.check(false, "COMMIT_STATUS " + e2e::hex(cs) + " reports slot " + std::to_string(slot) + " active from frame " +
                           std::to_string(frame) + ", but slot " + std::to_string(running_slot) + " has run since frame " +
                           std::to_string(running_since) + " and no commit was pending (frames queued " +
                           std::to_string(bench.fed) + ")");
    }
    return;
  }
  Commit &c = commits[open];
  if (result == PRS_CS_ARMED) {
    if (!c.armed_seen)
      env.check(c.want == 0, "commit of slot " + std::to_string(c.slot) + " armed, model verdict " + reason_name(c.want));
    c.armed_seen = true;
  } else if (result == PRS_CS_ACTIVE && (cs & PRS_CS_FRAME_VALID)) {
    resolve(open, true, uint16_t(cs >> PRS_CS_FRAME_SHIFT));
  } else if (result == PRS_CS_REJECTED && reason != PRS_RSN_COMMIT_BUSY && reason != PRS_RSN_COMMIT_PENDING) {
    // AT_FRAME is checked again at the end of loading, so a target that started first rejects the commit
    const bool late = c.at_frame && reason == PRS_RSN_COMMIT_FRAME && !c.armed_seen && bench.fed > c.target;
    env.check(reason == c.want || (c.want == 0 && late),
              "commit of slot " + std::to_string(c.slot) + " rejected with " + reason_name(reason) + ", model verdict " +
                  reason_name(c.want) + (c.at_frame ? ", AT_FRAME " + std::to_string(c.target) : "") +
                  ", frames queued " + std::to_string(bench.fed));
    rejections++;
    rejected_by[reason & 31]++;
    const unsigned state = PRS_SLOT_STATE_OF(read(PRS_SLOT_STATE), c.slot);
    env.check(state == PRS_SLOT_IDLE, "slot " + std::to_string(c.slot) + " back to IDLE after its commit was rejected with " +
                                          reason_name(reason) + " (state " + std::to_string(state) + ")");
    resolve(open, false, 0);
  }
}

std::vector<unsigned> Run::idle_slots() {
  const uint32_t states = read(PRS_SLOT_STATE);
  std::vector<unsigned> idle;
  for (unsigned s = 0; s < 4; ++s)
    if (PRS_SLOT_STATE_OF(states, s) == PRS_SLOT_IDLE && s != running_slot && (open < 0 || s != commits[open].slot))
      idle.push_back(s);
  return idle;
}

unsigned Run::write_slot(unsigned slot, int profile) {
  const prs::Image &image = setup_of(profile).image;
  slot_profile[slot] = profile;
  unsigned errors = 0;
  for (unsigned w = 0; w < prs::kImageWords; ++w)
    if (!shadow_known[slot] || shadow[slot][w] != image[w]) {
      errors += env.apb.write(PRS_SHADOW(slot, w), image[w]);
      if ((w & 63) == 0) arm_ecc();
    }
  shadow[slot] = image;
  shadow_known[slot] = true;
  env.check(errors == 0, "image of idle slot " + std::to_string(slot) + " written without PSLVERR");
  return errors;
}

// requests are ordered against the frame start only through the registers, so the outcome is checked
// against the slot states read just before and just after the request
void Run::request(unsigned slot, uint32_t seal, bool at_frame, uint16_t frame, int profile, const char *kind,
                  bool near_start, bool starting_frame) {
  poll_commit();
  const size_t fed = bench.fed;
  if (starting_frame) frame = uint16_t(fed);
  if (!near_start) {
    if (bench.fed && bench.jobs[bench.fed - 1].first_beat_cycle && !bench.jobs[bench.fed - 1].last_beat_cycle)
      requests_in_capture++;
    if (open >= 0) requests_by_open_state[PRS_SLOT_STATE_OF(read(PRS_SLOT_STATE), commits[open].slot)]++;
  }

  // state before the request. Near a frame start it is read before the wait, because reads after the frame was
  // queued would move the request past the start; only the open commit can change state meanwhile.
  const uint32_t states_before = read(PRS_SLOT_STATE);
  const uint16_t next_before = uint16_t(read(PRS_STATUS) >> PRS_STATUS_NEXT_FRAME_SHIFT);
  const int open_before = open;
  env.apb.write(PRS_COMMIT_CRC, seal);
  env.apb.write(PRS_COMMIT_FRAME, uint32_t(frame) | (at_frame ? PRS_COMMIT_AT_FRAME : 0));

  // the COMMIT write ends a random number of cycles after the next frame is queued at the source, across the
  // cycle in which its frame-start beat leaves the FIFO
  int64_t offset = -1;
  if (near_start) {
    const uint64_t limit = env.core_cycle + 400000;
    while (!env.run_until([&] { return bench.fed != fed; }, 2048) && env.core_cycle < limit) {
      poll_commit();
      arm_ecc();
    }
    if (bench.fed != fed && open == open_before) {
      const uint64_t queued = env.core_cycle;
      const uint64_t end = queued + pick(kStartWindow);
      while (env.core_cycle + 2 < end) env.step_core();
      offset = int64_t(env.core_cycle + 2 - queued);
    }
    requests_near_start++;
  }
  const Commit *was_open = open >= 0 ? &commits[open] : nullptr;
  const bool open_armed = was_open && was_open->armed_seen;
  const uint64_t when = env.core_cycle;
  env.apb.write(PRS_COMMIT, slot);
  const uint32_t cs = read(PRS_COMMIT_STATUS);
  const uint32_t states_after = read(PRS_SLOT_STATE);
  const uint16_t next_after = uint16_t(read(PRS_STATUS) >> PRS_STATUS_NEXT_FRAME_SHIFT);

  const SlotSetup &s = setup_of(profile);
  const prs::Image &image = shadow[slot];
  auto verdict = [&](uint32_t states, uint16_t next) {
    prs::CommitRequest r;
    r.slot_idle = PRS_SLOT_STATE_OF(states_before, slot) == PRS_SLOT_IDLE;
    for (unsigned k = 0; k < 4; ++k) {
      const unsigned st = PRS_SLOT_STATE_OF(states, k);
      if (k != slot && (st == PRS_SLOT_CHECKING || st == PRS_SLOT_LOADING || st == PRS_SLOT_ARMED)) r.other_pending = true;
    }
    r.seal = seal;
    r.at_frame = at_frame;
    r.frame = frame;
    r.next_frame = next;
    r.half_size = bench.host.layout.half_size;
    return prs::commit_check(image, r, s.steer);
  };
  const unsigned want_before = verdict(states_before, next_before);
  const unsigned want_after = verdict(states_after, next_after);
  auto immediate = [](unsigned reason) {
    return reason == PRS_RSN_COMMIT_BUSY || reason == PRS_RSN_COMMIT_PENDING || reason == PRS_RSN_COMMIT_FRAME;
  };

  const unsigned result = cs & PRS_CS_RESULT_MASK;
  const unsigned seen_slot = (cs & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT;
  const unsigned reason = (cs & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
  const std::string who = std::string(kind) + " request for slot " + std::to_string(slot) + " (" + name_of(profile) +
                          (at_frame ? ", AT_FRAME " + std::to_string(frame) : std::string()) + ") at cycle " +
                          std::to_string(when) + " while " + fed_text() + " is fed (next frame " +
                          std::to_string(next_before) + ", COMMIT_STATUS " + e2e::hex(cs) + ", states " +
                          e2e::hex(states_before) + " then " + e2e::hex(states_after) + ")";
  bool taken = false;
  bool ordered_after_start = false;
  if (result == PRS_CS_REJECTED && seen_slot == slot) {
    env.check(reason == want_before || reason == want_after,
              who + ": rejected with " + reason_name(reason) + ", model verdict " + reason_name(want_before) +
                  (want_after != want_before ? std::string(" or ") + reason_name(want_after) : ""));
    rejections++;
    rejected_by[reason & 31]++;
    ordered_after_start = starting_frame && reason == PRS_RSN_COMMIT_FRAME;
  } else if (result == PRS_CS_ACTIVE && was_open && seen_slot == was_open->slot) {
    // the open commit took effect after this request, which was rejected as pending or busy
    env.check(immediate(want_before) || immediate(want_after), who + ": open commit took effect, request rejected");
    rejections++;
    rejections_replaced++;
  } else if ((result == PRS_CS_BUSY || result == PRS_CS_ARMED) && seen_slot == slot) {
    taken = true;
    env.check(!immediate(want_before) || !immediate(want_after),
              who + ": accepted, model verdict " + reason_name(want_before));
  } else {
    env.check(false, who + ": COMMIT_STATUS shows neither the request nor the open commit");
  }

  // order against the frame start where the outcome shows it: an armed slot that takes effect at this start
  // turns a pending request into an accepted one, and AT_FRAME on the starting frame is rejected at once
  const bool armed_for_start = open_armed && !was_open->at_frame && std::string(kind) == "pending";
  if (offset >= 0 && (starting_frame || armed_for_start)) {
    if (armed_for_start) ordered_after_start = taken;
    start_order.emplace_back(offset, ordered_after_start);
    std::printf("  %s request %lld cycles after frame %zu was queued: ordered %s its start\n", kind, (long long)offset,
                fed, ordered_after_start ? "after" : "before");
  }
  // the open commit took effect between the reads before the request and the request itself, and the
  // request's result replaced that report
  if (!taken && open >= 0 && commits[open].armed_seen &&
      PRS_SLOT_STATE_OF(states_after, commits[open].slot) == PRS_SLOT_ACTIVE && result != PRS_CS_ACTIVE) {
    const Commit &c = commits[open];
    const uint16_t first = c.at_frame ? c.target : (next_after == uint16_t(next_before + 1) ? next_before : uint16_t(next_before - 1));
    resolve(open, true, first);
  }
  poll_commit();
  if (!taken) return;

  // a request accepted with a commit open: that commit took effect, or was rejected, between the reads
  if (open >= 0 && PRS_SLOT_STATE_OF(states_after, commits[open].slot) == PRS_SLOT_IDLE) {
    const Commit &c = commits[open];
    const bool late = c.at_frame && !c.armed_seen && bench.fed > c.target;
    env.check(c.want != 0 || late, who + ": accepted after the open commit of slot " + std::to_string(c.slot) +
                                       " returned to IDLE, the model's verdict " + reason_name(c.want));
    rejections++;
    rejections_replaced++;
    resolve(open, false, 0);
  }
  if (open >= 0) {
    const Commit &c = commits[open];
    const uint16_t first = c.at_frame ? c.target : (next_after == uint16_t(next_before + 1) ? next_before : uint16_t(next_before - 1));
    env.check(open_armed || c.want == 0, who + ": accepted while a commit was open");
    resolve(open, true, first);
  }
  prs::CommitRequest r;
  r.seal = seal;
  r.at_frame = at_frame;
  r.frame = frame;
  r.next_frame = next_before;
  r.half_size = bench.host.layout.half_size;
  Commit c;
  c.slot = slot;
  c.profile = profile;
  c.at_frame = at_frame;
  c.target = frame;
  c.want = prs::commit_check(image, r, s.steer);
  c.requested = when;
  c.first_job = bench.jobs.size();
  c.base_slot = running_slot;
  c.base_profile = running_profile;
  commits.push_back(c);
  open = int(commits.size()) - 1;
  accepted++;
  if (unit() < 0.3) next_action = env.core_cycle + pick(3000);
  if (c.want == 0) switches++;
}

int Run::pick_profile(int other_than) {
  if (rotate) {
    int chosen = -1;
    for (size_t k = 0; k < profiles.size(); ++k)
      if (int(k) != other_than && profiles[k].weight > 0.0 && (chosen < 0 || picked[k] < picked[chosen])) chosen = int(k);
    if (chosen >= 0) picked[chosen]++;
    return chosen;
  }
  double total = 0.0;
  for (size_t k = 0; k < profiles.size(); ++k)
    if (int(k) != other_than) total += profiles[k].weight;
  double x = unit() * total;
  int chosen = -1;
  for (size_t k = 0; k < profiles.size(); ++k) {
    if (int(k) == other_than || profiles[k].weight <= 0.0) continue;
    chosen = int(k);
    if ((x -= profiles[k].weight) < 0.0) break;
  }
  return chosen;
}

void Run::action() {
  const uint64_t period = 20000;
  next_action = env.core_cycle + pick(unsigned(2 * period));
  const uint16_t next_job = uint16_t(bench.jobs.size());
  const bool waiting = open >= 0 && commits[open].armed_seen && !commits[open].at_frame;
  // the state before a near-start request is read before its wait, so an open commit that could still be
  // rejected meanwhile rules one out
  const bool near_start = unit() < (waiting ? 0.6 : 0.25) && hold_since == 0 && (open < 0 || commits[open].armed_seen);

  if (open >= 0) {
    const Commit &c = commits[open];
    // a commit that will be rejected frees its slot at an unknown cycle, so nothing is named meanwhile
    if (c.want != 0) return;

    // a slot armed for the next frame start turns a pending request into an accepted one at that start; the
    // image already in an idle slot is named, so no shadow write delays the request
    if (c.armed_seen && !c.at_frame && near_start)
      for (unsigned slot : idle_slots())
        if (slot_profile[slot] != -2) {
          request(slot, setup_of(slot_profile[slot]).seal, false, 0, slot_profile[slot], "pending", true);
          return;
        }
    if (unit() < 0.5) {
      request(c.slot, setup_of(c.profile).seal, false, 0, c.profile, "busy (open slot)", near_start);
      return;
    }
    std::vector<unsigned> idle = idle_slots();
    if (idle.empty()) return;

    // while the open commit is checked, the image already in an idle slot is named, so the request lands
    // before the check ends
    if (!c.armed_seen) {
      for (unsigned slot : idle)
        if (slot_profile[slot] != -2) {
          request(slot, setup_of(slot_profile[slot]).seal, false, 0, slot_profile[slot], "pending", false);
          return;
        }
      return;
    }
    const unsigned slot = idle[pick(unsigned(idle.size()))];
    const int profile = pick_profile(-1);
    write_slot(slot, profile);
    bench.host.place_steer(profiles[profile].setup);
    request(slot, profiles[profile].setup.seal, false, 0, profile, "pending", near_start);
    return;
  }

  const double roll = unit();
  std::vector<unsigned> idle = idle_slots();
  if (roll < 0.08) {
    request(running_slot, setup_of(running_profile).seal, false, 0, running_profile, "busy (running slot)", near_start);
    return;
  }
  if (idle.empty()) return;
  const unsigned slot = idle[pick(unsigned(idle.size()))];
  if (roll < 0.16) {
    const uint16_t next = uint16_t(read(PRS_STATUS) >> PRS_STATUS_NEXT_FRAME_SHIFT);
    if (next < 2) return;
    request(slot, setup_of(running_profile).seal, true, uint16_t(next - 1 - pick(std::min<unsigned>(next - 1, 4))),
            running_profile, "passed frame number", near_start);
    return;
  }
  if (roll < 0.26) {
    write_slot(slot, -1);
    bench.host.place_steer(bad_range.setup);
    request(slot, bad_range.setup.seal, false, 0, -1, "out-of-range image", near_start);
    return;
  }

  // a switch to another profile
  const int profile = pick_profile(running_profile);
  const SlotSetup &s = profiles[profile].setup;
  write_slot(slot, profile);
  bench.host.place_steer(s);
  if (roll < 0.36) {
    request(slot, s.seal ^ (1u << pick(32)), false, 0, profile, "stale seal", near_start);
    return;
  }
  if (roll < 0.44 && hold_since == 0) {
    request(slot, s.seal, true, 0, profile, "AT_FRAME on the starting frame", true, true);
    return;
  }
  if (roll < 0.6)
    request(slot, s.seal, true, uint16_t(std::min<unsigned>(next_job + pick(4), frames - 1)), profile, "AT_FRAME switch",
            near_start);
  else
    request(slot, s.seal, false, 0, profile, "switch", near_start);
}

void Run::run() {
  const SlotSetup &first = profiles[0].setup;
  for (const Entry &e : profiles) bench.host.place_steer(e.setup);
  if (!bench.bring_up(0, first)) return;
  shadow[0] = first.image;
  shadow_known[0] = true;
  slot_profile[0] = 0;
  running_slot = 0;
  running_profile = 0;
  next_action = env.core_cycle + 5000;
  started = true;

  const uint64_t start = env.core_cycle;
  uint64_t last_report = start;
  while (bench.jobs.size() < frames || bench.fed < bench.jobs.size() || !env.src.queue.empty()) {
    poll_frames();
    poll_commit();
    arm_ecc();
    if (env.core_cycle >= next_action && bench.jobs.size() < frames) action();
    if (open >= 0 && !commits[open].armed_seen && env.core_cycle - commits[open].requested > 1500000) {
      env.check(false, "commit of slot " + std::to_string(commits[open].slot) + " (" + name_of(commits[open].profile) +
                           ") requested at cycle " + std::to_string(commits[open].requested) +
                           " neither armed nor was rejected (SLOT_STATE " + e2e::hex(read(PRS_SLOT_STATE)) + ")");
      resolve(open, false, 0);
    }
    for (size_t k = bench.modelled; k < bench.fed; ++k) ensure_bound(k);
    account_processing();
    release_memory();
    if (env.core_cycle - last_report > 2000000) {
      last_report = env.core_cycle;
      std::printf("  %zu frames queued, %u recorded, %u commits, %u rejections, %u failed checks\n", bench.jobs.size(),
                  bench.published_frames, accepted, rejections, env.failures);
      std::fflush(stdout);
    }
  }
  // a commit armed after the last frame start, or for a later frame, never takes effect
  const uint64_t settle = env.core_cycle;
  while (open >= 0 && (env.core_cycle - settle < 2000 || !commits[open].armed_seen) && env.core_cycle - settle < 400000) {
    env.run_core(256);
    poll_commit();
  }
  if (open >= 0) {
    env.check(commits[open].armed_seen, "last commit (slot " + std::to_string(commits[open].slot) +
                                            ") armed or rejected after the last frame");
    resolve(open, false, 0);
  }
  const unsigned failures = env.failures - ready_episodes;
  const size_t from = bench.modelled;
  bench.run_to_idle(4000000);
  if (env.failures - ready_episodes != failures)
    for (size_t k = from; k < bench.modelled; ++k) failed_frames.insert(k);
  poll_commit();
  account_processing();
  release_memory();

  for (size_t k = 0; k < plans.size(); ++k)
    if (plans[k].ecc) env.check(plans[k].ecc_armed, frame_text(k) + ": ECC injection was armed");
  bench.check_reg(PRS_FRAMES_DONE, unsigned(frames - aborts - dropped), "FRAMES_DONE");
  bench.check_reg(PRS_FRAMES_ABORTED, aborts, "FRAMES_ABORTED");
  bench.check_reg(PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED, no frame lost to a switch");
  lost = read(PRS_FRAMES_DROPPED);
  for (const e2e::FrameJob &j : bench.jobs)
    if (!j.ring_done) lost++;
  bench.check_reg(PRS_ECC_UNCORR_COUNT, ecc_aborts, "ECC_UNCORR_COUNT");
  env.check(env.src.ready_drops == 0, "s_axis_tready never fell (" + std::to_string(env.src.ready_drops) + " low cycles)");

  unsigned by_profile[16] = {};
  unsigned unknown = 0;
  for (const JobPlan &p : plans)
    if (p.taken >= 0)
      by_profile[p.taken]++;
    else
      unknown++;
  env.check(unknown == 0, "profile of every frame known from COMMIT_STATUS (" + std::to_string(unknown) + " not)");
  for (size_t k = 0; k < profiles.size(); ++k) std::printf("  profile %-30s %u frames\n", profiles[k].name.c_str(), by_profile[k]);
  std::printf("  rejections by reason:");
  for (unsigned r = 0; r < 32; ++r)
    if (rejected_by[r]) std::printf(" %s %u", reason_name(r), rejected_by[r]);
  std::printf(", reason replaced in COMMIT_STATUS by a later event %u\n",
              rejections_replaced);
  std::printf("  %u requests near a frame start; of the others, %u while a frame was captured, %u while another "
              "commit was in CHECKING, %u in LOADING, %u ARMED\n",
              requests_near_start, requests_in_capture, requests_by_open_state[PRS_SLOT_CHECKING],
              requests_by_open_state[PRS_SLOT_LOADING], requests_by_open_state[PRS_SLOT_ARMED]);
  int64_t last_before = -1, first_after = -1;
  unsigned before = 0, after = 0;
  for (const auto &o : start_order) {
    if (o.second) {
      after++;
      if (first_after < 0 || o.first < first_after) first_after = o.first;
    } else {
      before++;
      last_before = std::max(last_before, o.first);
    }
  }
  std::printf("  frame-start order: %u requests ordered before the start (latest %lld cycles after the frame was "
              "queued), %u after it (earliest %lld)\n",
              before, (long long)last_before, after, (long long)first_after);
  std::printf("  %u frames queued before their profile was known, %llu cycles held for an unresolved commit\n", ambiguous,
              (unsigned long long)hold_cycles);
  std::printf("  longest processing time seen: %.2f of the frame timing rule's bound\n", worst_processing);
  if (!failed_frames.empty()) {
    std::printf("  frames with a failed check:");
    for (size_t k : failed_frames) std::printf(" %zu", k);
    std::printf("\n");
  }
  std::printf("switching: frames %u, commits %u (switches %u), rejections %u (busy %u, pending %u, crc %u, range %u, "
              "frame %u, replaced %u), aborts %u (framing %u, ecc %u), lost %u, mismatches %zu, failed checks %u\n",
              frames, accepted, switches, rejections, rejected_by[PRS_RSN_COMMIT_BUSY], rejected_by[PRS_RSN_COMMIT_PENDING],
              rejected_by[PRS_RSN_COMMIT_CRC], rejected_by[PRS_RSN_COMMIT_RANGE], rejected_by[PRS_RSN_COMMIT_FRAME],
              rejections_replaced, aborts, aborts - ecc_aborts, ecc_aborts, lost, failed_frames.size(), env.failures);
}

// ring checks that fail while frames are modelled are charged to those frames
void Run::poll_frames() {
  const unsigned failures = env.failures - ready_episodes;
  const size_t from = bench.modelled;
  bench.poll();
  if (env.failures - ready_episodes == failures) return;
  for (size_t k = from; k < bench.modelled; ++k) {
    failed_frames.insert(k);
    auto seen = bench.seen.find(uint16_t(k));
    if (seen == bench.seen.end()) {
      std::printf("  %s: no frame record published\n", frame_text(k).c_str());
      continue;
    }
    const prs::Record &r = seen->second.record;
    std::printf("  %s: published frame record at %u, status %u, reason %s, %u detections (words 0 to 2 %08x %08x %08x)\n",
                frame_text(k).c_str(), seen->second.index, (r[0] >> 8) & 3, reason_name((r[1] >> 8) & 0x1F),
                (r[1] >> 16) & 0x7FF, r[0], r[1], r[2]);
  }
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  unsigned frames = 1000;
  double margin_pct = 0.0;
  double abort_rate = 0.04;
  bool rotate = false;
  std::vector<std::string> skip;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc)
      seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--frames") && k + 1 < argc)
      frames = unsigned(std::strtoul(argv[++k], nullptr, 0));
    else if (!std::strcmp(argv[k], "--skip") && k + 1 < argc)
      skip.push_back(argv[++k]);
    else if (!std::strcmp(argv[k], "--abort-rate") && k + 1 < argc)
      abort_rate = std::strtod(argv[++k], nullptr);
    else if (!std::strcmp(argv[k], "--rotate"))
      rotate = true;
    else if (!std::strcmp(argv[k], "--margin") && k + 1 < argc)
      margin_pct = std::strtod(argv[++k], nullptr);
  }
  std::printf("switching, seed %llu, %u frames, frames spaced %.1f %% over the frame timing rule\n",
              (unsigned long long)seed, frames, margin_pct);
  Env env(seed);
  env.watchdog_cycles = uint64_t(frames) * 300000 + 2000000;
  env.axi.cfg.min_latency = 4;
  env.axi.cfg.max_latency = 60;
  env.axi.cfg.ready_stall = 0.1;
  env.axi.cfg.valid_stall = 0.1;
  env.top->core_rst_n = 1;
  env.top->ing_rst_n = 1;
  env.top->eval();
  env.top->core_rst_n = 0;
  env.top->ing_rst_n = 0;
  env.top->eval();
  Run run(env, seed, frames, margin_pct / 100.0, skip);
  run.abort_rate = abort_rate;
  run.rotate = rotate;
  run.run();
  const std::string final_text = env.finalize();
  env.check(final_text.find("FAIL") == std::string::npos && final_text.find("%Error") == std::string::npos,
            "checkers report no failure at the end");
  return env.finish("switching");
}
