// Doppler FFT and CFAR unit test: range cubes in a memory model, results against the reference model
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vprs_dfft_tb.h"
#include "prs_model.h"
#include "verilated.h"
#include "../../tb/prs_coverage.h"

namespace {

constexpr uint64_t kWatchdogCycles = 3000000;
// Doppler size of the product; a reduced build runs its own case list of 32-point profiles
constexpr unsigned kDopLog2Max = 9;
constexpr uint64_t kBase[2] = {0x1000000000ull, 0x2000000000ull};

struct Case {
  std::string name;
  unsigned slot, frame, half;
  unsigned range_log2, n_tx, loops, dop_log2, dop_shift;
  unsigned status;          // job status, 0 good
  long abort_after;         // cycles after the job is taken, -1 for none
  unsigned amplitude;
  uint32_t cfar0, cfar1;    // slot image words 5 and 6
  unsigned ecc = 0;         // error injected during the job: 0 none, 1 single bit, 2 double bit
  unsigned ecc_ram = 0;     // RAM of the injection
  unsigned ecc_inst = 0;    // instance of that RAM
  unsigned ecc_after = 0;   // cycles after the job is taken
  int ecc_load_word = -1;   // Doppler window word that takes the injection while the table loads
  bool ecc_unknown = false; // the instance is not in the RAM table and must never take the injection
  int ecc_word = -1;        // word address that every report of the injection must name
  unsigned mimo = 0;        // 1 for DDM
  unsigned bands_log2 = 0;  // K = 2^bands_log2 in DDM
  unsigned scene = 0;       // 0 noise, 1 DDM targets in noise, 2 noise on even chirps only, 3 flat map
  long abort_at = -1;       // cycle after the jobs are first offered at which the sequencer aborts the frame
  unsigned abort_reason = 13;
  // reads made to fail in one cycle, each 0 none, 1 corrected or 2 uncorrectable: a Doppler window
  // report already held when that cycle comes, then the window, a corner-turn bank and a delay line
  bool forced = false;
  unsigned force_held = 0, force_win = 0, force_ct = 0, force_dly = 0;
};

// a failing read and the report that a cycle of failing reads gives
struct Read {
  unsigned kind, ram, inst, addr;
};

struct Report {
  uint64_t cycle;
  unsigned corr_count, uncorr_count, ram, inst, addr;
};

// cube half as the sequencer exports it
struct Half {
  bool owned = false;
  unsigned frame = 0;
  bool aborted = false;
  unsigned reason = 0;
  uint64_t aborted_cycle = 0;
};

// the lookup of a frame in its half may lag the sequencer by this many cycles before bursts stop
constexpr uint64_t kHalfLag = 4;

struct Memory {
  unsigned min_latency = 20, max_latency = 120;
  double ready = 0.8;       // chance of AR, AW and W ready
  double data = 0.85;       // chance of an R beat or B response in a cycle
  double det_ready = 0.9;   // chance that the detection consumer is ready
  double drain_ready = -1;  // the same once every stream of the group has ended, -1 for det_ready
  int hold_bin = -1;        // responses of this range bin come hold_cycles late
  unsigned hold_cycles = 0;
};

struct Det {
  unsigned kind, frame, status, reason, r, d, q;
  uint32_t m, z, rlo, rhi, dlo, dhi;
  unsigned count, drops, drop_fifo, drop_max;
};

struct Job {
  Case c;
  prs::Profile p;
  prs::RdCube expected;
  std::vector<std::array<uint32_t, 4>> stream;
  unsigned max_exp = 0;
  uint64_t rd_base = 0, bin_bytes = 0;
  std::map<unsigned, unsigned> bin_responses;
  unsigned answered_bins = 0;    // bins 0 to answered_bins - 1 have every response
  uint64_t answered_cycle = 0;   // cycle in which the last of them arrived
  bool mark_early = false;       // the watermark moved while writes of the frame were in flight
  unsigned requests = 0, outstanding_writes = 0;
  size_t stream_pos = 0;
  bool sof = false, eof = false;
  unsigned eof_status = 0, eof_reason = 0;
  std::vector<Det> dets;
  bool taken = false, aborted = false;
  uint64_t taken_cycle = 0, eof_cycle = 0, det_end_cycle = 0;
  unsigned corrected = 0, uncorrectable = 0;
  bool ecc_armed = false, ecc_injected = false, ecc_aborted = false;
  unsigned force_phase = 0, force_restarts = 0, forced_corr = 0, forced_uncorr = 0;
  bool force_lost = false, hold_valid = false;
  Read hold{};
  std::deque<Report> reports;
  unsigned expected_reason = 0, observed_reason = 0;
  long report_latency = -1;
  bool det_done() const { return !dets.empty() && dets.back().kind == 2; }
};

struct ReadBurst {
  uint64_t addr;
  unsigned beats, sent, offset;
  uint64_t due;
};

struct Response {
  uint64_t due;
  uint64_t addr;
  unsigned frame;
  unsigned burst;
};

// the watermark follows the write responses of its bins within this many cycles
constexpr uint64_t kMarkLag = 40;
// cycles from the data of a failing read to its report
constexpr long kReportLatency = 3;

int failures = 0;
unsigned checks = 0;

void check(bool ok, const char *what, const std::string &detail = "") {
  ++checks;
  if (!ok) {
    ++failures;
    if (failures < 20) std::printf("FAIL: %s %s\n", what, detail.c_str());
  }
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), top_(new Vprs_dfft_tb) {}

  void tick() {
    top_->core_clk = 0;
    top_->eval();
    top_->core_clk = 1;
    top_->eval();
    ++cycle_;
    if (cycle_ > group_start_ + kWatchdogCycles) {
      std::printf("FAIL: watchdog at cycle %llu\n", (unsigned long long)cycle_);
      for (auto &entry : jobs_)
        std::printf("  job %s: %zu of %zu stream beats, end marker %s, %zu detection stream entries\n",
                    entry.second.c.name.c_str(), entry.second.stream_pos, entry.second.stream.size(),
                    entry.second.eof ? "seen" : "not seen", entry.second.dets.size());
      std::exit(1);
    }
  }

  std::mt19937 random_state() const { return rng_; }
  uint64_t cycles() const { return cycle_; }
  unsigned max_dop_log2() {
    top_->eval();
    return top_->max_dop_log2;
  }
  void restore_random(const std::mt19937 &state) { rng_ = state; }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned pick(unsigned lo, unsigned hi) { return std::uniform_int_distribution<unsigned>(lo, hi)(rng_); }

  void reset() {
    top_->core_rst_n = 0;
    idle_inputs();
    top_->cube_base0 = kBase[0];
    top_->cube_base1 = kBase[1];
    for (int i = 0; i < 5; ++i) tick();
    top_->core_rst_n = 1;
    tick();
  }

  void run_group(const std::vector<Case> &cases, const Memory &memory, bool expect_stall = false,
                 long reset_after = -1);

 private:
  void idle_inputs() {
    top_->job_valid = 0;
    top_->cfg_valid = 0;
    top_->abort_valid = 0;
    top_->rd_ready = 0;
    top_->rdat_valid = 0;
    top_->wr_ready = 0;
    top_->wdat_ready = 0;
    top_->wrsp_valid = 0;
    top_->det_ready = 0;
    top_->inj_arm = 0;
    top_->force_win = 0;
    top_->force_ct_corr = 0;
    top_->force_ct_uncorr = 0;
    top_->force_dly = 0;
  }
  void prepare(Job &job);
  void force_reads();
  void assign_halves(const std::vector<unsigned> &order, bool settle = true);
  void abort_frame(unsigned frame, unsigned reason);
  void drive_halves();
  void drive_memory();
  void sample_outputs();
  void finish(Job &job);
  std::vector<uint8_t> &half(uint64_t addr, uint64_t &offset) {
    unsigned h = addr >= kBase[1] ? 1 : 0;
    offset = addr - kBase[h];
    return halves_[h];
  }
  Job *job_of(unsigned frame) {
    auto it = jobs_.find(frame);
    return it == jobs_.end() ? nullptr : &it->second;
  }

  std::mt19937 rng_;
  std::unique_ptr<Vprs_dfft_tb> top_;
  uint64_t cycle_ = 0, group_start_ = 0;
  Memory memory_;
  std::vector<uint8_t> halves_[2];
  std::vector<ReadBurst> reads_;
  std::deque<unsigned> write_requests_;
  std::deque<unsigned> write_bursts_;
  std::deque<uint64_t> write_addrs_;
  std::deque<std::array<uint32_t, 8>> write_beats_;
  std::vector<Response> responses_;
  unsigned outstanding_writes_ = 0;
  std::map<unsigned, Job> jobs_;
  unsigned stream_frame_ = 0;
  bool mark_seen_ = false;
  unsigned mark_frame_ = 0, mark_bin_ = 0;
  uint64_t stream_stalls_ = 0;
  Half halves_state_[2];
  std::vector<unsigned> half_queue_[2];
  uint64_t offer_start_ = 0;
  std::deque<std::pair<uint64_t, std::pair<unsigned, unsigned>>> broadcasts_;
  std::deque<std::pair<uint64_t, unsigned>> handovers_;
};

// every half goes to the first frame that uses it; later frames of that half wait for a hand-over
void Bench::assign_halves(const std::vector<unsigned> &order, bool settle) {
  for (unsigned h = 0; h < 2; ++h) {
    halves_state_[h] = Half();
    half_queue_[h].clear();
  }
  broadcasts_.clear();
  handovers_.clear();
  for (unsigned frame : order) {
    const Case &c = jobs_[frame].c;
    if (c.status == 3) continue;
    half_queue_[c.half].push_back(frame);
  }
  for (unsigned h = 0; h < 2; ++h) {
    if (half_queue_[h].empty()) continue;
    halves_state_[h].owned = true;
    halves_state_[h].frame = half_queue_[h].front();
  }

  // the sequencer allocates a half long before it offers the job, so the state settles first
  top_->job_valid = 0;
  for (int i = 0; settle && i < 4; ++i) {
    drive_halves();
    tick();
  }
}

// the sequencer marks the half at once and broadcasts a cycle later; a half whose frame has not been
// taken yet goes to the next frame of that half two cycles later, as a new frame start would take it
void Bench::abort_frame(unsigned frame, unsigned reason) {
  Job *job = job_of(frame);
  for (unsigned h = 0; h < 2; ++h) {
    Half &half = halves_state_[h];
    if (!half.owned || half.frame != frame || half.aborted) continue;
    half.aborted = true;
    half.reason = reason;
    half.aborted_cycle = cycle_;
    broadcasts_.push_back({cycle_ + 1, {frame, reason}});
    if (job && !job->taken) handovers_.push_back({cycle_ + 3, h});
  }
  if (job) job->aborted = true;
}

void Bench::drive_halves() {
  while (!handovers_.empty() && handovers_.front().first <= cycle_) {
    unsigned h = handovers_.front().second;
    handovers_.pop_front();
    std::vector<unsigned> &queue = half_queue_[h];
    if (!queue.empty()) queue.erase(queue.begin());
    halves_state_[h] = Half();
    if (!queue.empty()) {
      halves_state_[h].owned = true;
      halves_state_[h].frame = queue.front();
    }
  }
  top_->abort_valid = 0;
  while (!broadcasts_.empty() && broadcasts_.front().first <= cycle_) {
    top_->abort_valid = 1;
    top_->abort_frame = broadcasts_.front().second.first;
    top_->abort_reason = broadcasts_.front().second.second;
    broadcasts_.pop_front();
    break;
  }
  for (unsigned h = 0; h < 2; ++h) {
    const Half &half = halves_state_[h];
    top_->half_owned = (top_->half_owned & ~(1u << h)) | (unsigned(half.owned) << h);
    top_->half_aborted = (top_->half_aborted & ~(1u << h)) | (unsigned(half.aborted) << h);
    top_->half_frame[h] = half.frame;
    top_->half_reason[h] = half.reason;
  }
}

void Bench::prepare(Job &job) {
  const Case &c = job.c;

  // slot image: scalars, cfar words, doppler window and band table
  prs::Image image(prs::kImageWords, 0);
  image[0] = c.range_log2 | (c.mimo << 8) | (c.n_tx << 12) | (c.loops << 16);
  image[4] = c.dop_log2 | (c.dop_shift << 4) | (c.bands_log2 << 8);
  image[5] = c.cfar0;
  image[6] = c.cfar1;
  const double pi = std::acos(-1.0);
  for (unsigned n = 0; n < 512; n += 2) {
    auto coef = [&](unsigned l) -> uint32_t {
      if (c.scene == 1) return uint16_t(int16_t(std::lround(32767 * 0.5 * (1 - std::cos(2 * pi * l / c.loops)))));
      if (c.scene >= 2) return 32767;
      return uint16_t(int16_t(pick(0, 1) ? 32767 - int(pick(0, 20000)) : -int(pick(0, 32768))));
    };
    uint32_t low = coef(n);
    image[576 + n / 2] = low | (coef(n + 1) << 16);
  }
  // distinct bands for the transmitters, shifts in bins
  const unsigned bands = 1u << c.bands_log2;
  std::vector<unsigned> band_order(bands);
  for (unsigned k = 0; k < bands; ++k) band_order[k] = k;
  // a table whose occupied bands repeat under a cyclic shift leaves the band search ambiguous
  auto symmetric = [&]() {
    for (unsigned shift = 1; shift < bands; ++shift) {
      bool same = true;
      for (unsigned t = 0; t < c.n_tx && same; ++t) {
        unsigned moved = (band_order[t] + shift) % bands;
        same = std::find(band_order.begin(), band_order.begin() + c.n_tx, moved) != band_order.begin() + c.n_tx;
      }
      if (same) return true;
    }
    return false;
  };
  do std::shuffle(band_order.begin(), band_order.end(), rng_);
  while (c.mimo && symmetric());
  for (unsigned t = 0; t < 16; ++t)
    image[1040 + t] = c.mimo && t < c.n_tx ? band_order[t] * ((1u << c.dop_log2) / bands) : pick(0, 511);
  job.p = prs::decode_profile(image);
  const prs::Profile &p = job.p;

  // table load with the memory side idle
  idle_inputs();
  for (unsigned w = 0; w < 11; ++w) top_->prof_word[c.slot][w] = image[w];
  for (unsigned a = 0; a < 256; ++a) {
    top_->cfg_valid = 1;
    top_->cfg_table = 1;
    top_->cfg_slot = c.slot;
    top_->cfg_addr = a;
    top_->cfg_data = image[576 + a];
    bool inject = c.ecc_load_word == int(a);
    top_->inj_arm = inject;
    top_->inj_double = c.ecc == 2;
    top_->inj_ram = c.ecc_ram;
    top_->inj_inst = c.ecc_inst;
    top_->eval();
    if (top_->inj_done) job.ecc_injected = true;
    tick();
  }
  for (unsigned a = 0; a < 16; ++a) {
    top_->cfg_valid = 1;
    top_->cfg_table = 4;
    top_->cfg_slot = c.slot;
    top_->cfg_addr = a;
    top_->cfg_data = image[1040 + a];
    tick();
  }
  top_->cfg_valid = 0;
  top_->inj_arm = 0;
  for (int i = 0; i < 4; ++i) {
    top_->eval();
    if (top_->inj_done) job.ecc_injected = true;
    tick();
  }
  if (c.ecc_load_word >= 0) check(job.ecc_injected, "injection into the Doppler window during its load");

  // range cube with per-chirp exponents
  prs::RangeCube cube;
  cube.resize(p.R, p.Nc);
  for (auto &s : cube.data) {
    s.i = int16_t(int(pick(0, 2 * c.amplitude)) - int(c.amplitude));
    s.q = int16_t(int(pick(0, 2 * c.amplitude)) - int(c.amplitude));
  }
  if (c.scene == 0) {
    for (unsigned ch = 0; ch < p.Nc; ++ch) cube.exponent[ch] = uint8_t(pick(0, c.frame % 4));
    cube.exponent[pick(0, p.Nc - 1)] = uint8_t(c.frame % 4);
  } else {
    for (unsigned ch = 0; ch < p.Nc; ++ch) cube.exponent[ch] = 0;
  }
  if (c.scene == 3) {
    // an impulse on the first chirp gives every cell the same power, so every cell is a detection
    for (auto &x : cube.data) x = prs::Sample{};
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned rx = 0; rx < prs::kReceivers; ++rx) cube.at(r, 0, rx) = prs::Sample{int16_t(c.amplitude), 0};
  }
  if (c.scene == 2) {
    // a spectrum of period N_d / 2 leaves the two bands equal, so the band search ties
    for (unsigned ch = 1; ch < p.Nc; ch += 2)
      for (unsigned r = 0; r < p.R; ++r)
        for (unsigned rx = 0; rx < prs::kReceivers; ++rx) cube.at(r, ch, rx) = prs::Sample{};
  }
  if (c.scene == 1) {
    // DDM targets: transmitter t adds its tone shifted by its band table entry
    for (unsigned n = 0; n < 24; ++n) {
      unsigned r0 = pick(2, p.R - 3), d0 = pick(0, p.N_d - 1);
      double amplitude = 300 + pick(0, 1200);
      std::vector<double> phase(16 * c.n_tx);
      for (double &ph : phase) ph = 2 * pi * pick(0, 1023) / 1024;
      for (unsigned l = 0; l < p.Nc; ++l)
        for (unsigned rx = 0; rx < prs::kReceivers; ++rx) {
          double re = 0, im = 0;
          for (unsigned t = 0; t < c.n_tx; ++t) {
            double a = 2 * pi * double((d0 + p.band_shift[t]) % p.N_d) * l / p.N_d + phase[16 * t + rx];
            re += amplitude * std::cos(a);
            im += amplitude * std::sin(a);
          }
          prs::Sample &x = cube.at(r0, l, rx);
          x.i = int16_t(std::clamp<long>(x.i + std::lround(re), -32768, 32767));
          x.q = int16_t(std::clamp<long>(x.q + std::lround(im), -32768, 32767));
        }
    }
  }
  job.max_exp = prs::largest_exponent(cube);
  std::vector<uint8_t> &h = halves_[c.half];
  h.assign(p.footprint, 0xa5);
  prs::write_range_cube(p, cube, h);
  job.expected = prs::dfft_frame(p, cube);

  if (c.status == 0) {
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned d = 0; d < p.N_d; ++d)
        for (unsigned g = 0; g < p.C / 4; ++g) {
          std::array<uint32_t, 4> beat;
          for (int k = 0; k < 4; ++k) beat[k] = prs::unpack_sample(job.expected.at(r, d, 4 * g + k));
          job.stream.push_back(beat);
        }
  }
  job.rd_base = kBase[c.half] + p.rd_base;
  job.bin_bytes = uint64_t(p.N_d) * p.C * 4;
}

// The reads fail in a cycle in which the window, a corner-turn bank and, where asked, the forced delay line
// are all read. With a held report asked for, a window read fails first beside a corner-turn read,
// and corrected corner-turn or delay-line reads keep the hold busy until the window is read again.
void Bench::force_reads() {
  top_->force_win = 0;
  top_->force_ct_corr = 0;
  top_->force_ct_uncorr = 0;
  top_->force_dly = 0;
  for (auto &entry : jobs_) {
    Job &job = entry.second;
    const Case &c = job.c;
    if (!c.forced || !job.taken) continue;
    bool placing = !job.eof && job.force_phase != 2;
    std::vector<unsigned> banks;
    for (unsigned b = 0; b < 16; ++b)
      if ((top_->probe_ct_read >> b) & 1) banks.push_back(b);
    bool dly = top_->probe_dly_read;
    bool coincide = top_->probe_win_read && !banks.empty() && (c.force_dly == 0 || dly);
    unsigned bank = banks.empty() ? 0 : banks[pick(0, unsigned(banks.size()) - 1)];
    unsigned win_kind = 0;
    std::vector<Read> others;
    if (!placing) {
      // nothing more is forced, and the model lets the hold drain
    } else if (coincide && (job.force_phase == 1 || !c.force_held)) {
      win_kind = c.force_win;
      if (c.force_ct) others.push_back({c.force_ct, 9, bank, top_->probe_ct_addr[bank]});
      if (c.force_dly) others.push_back({c.force_dly, 10, top_->probe_dly_inst, top_->probe_dly_addr});
      job.force_phase = 2;
    } else if (coincide && !job.hold_valid) {
      win_kind = c.force_held;
      others.push_back({1, 9, bank, top_->probe_ct_addr[bank]});
      job.force_phase = 1;
    } else if (job.force_phase == 1 && !banks.empty()) {
      others.push_back({1, 9, bank, top_->probe_ct_addr[bank]});
    } else if (job.force_phase == 1 && dly) {
      others.push_back({1, 10, top_->probe_dly_inst, top_->probe_dly_addr});
    } else if (job.force_phase == 1) {
      // the held report leaves in this quiet cycle, so start again unless it aborts the frame
      ++job.force_restarts;
      job.force_phase = c.force_held == 2 ? 2 : 0;
      job.force_lost = c.force_held == 2;
    }

    top_->force_win = win_kind;
    for (const Read &r : others) {
      if (r.ram == 9 && r.kind == 1) top_->force_ct_corr |= 1u << r.inst;
      if (r.ram == 9 && r.kind == 2) top_->force_ct_uncorr |= 1u << r.inst;
      if (r.ram == 10) top_->force_dly = r.kind;
      (r.kind == 2 ? job.forced_uncorr : job.forced_corr) += 1;
    }

    // the hold and the report as the error log section gives them
    unsigned window_addr = top_->probe_win_addr;
    Read window{win_kind, 2, 0, ((window_addr >> 8) << 9) | (window_addr & 255)};
    if (win_kind) {
      check(window_addr >> 8 == c.slot, "forced window read belongs to the slot of the job");
      (win_kind == 2 ? job.forced_uncorr : job.forced_corr) += 1;
    }
    std::vector<Read> presented;
    if (job.hold_valid && win_kind) {
      presented.push_back(job.hold);
      job.hold = window;
    } else if (job.hold_valid && others.empty()) {
      presented.push_back(job.hold);
      job.hold_valid = false;
    } else if (win_kind && others.empty()) {
      presented.push_back(window);
    } else if (win_kind) {
      job.hold = window;
      job.hold_valid = true;
    }
    presented.insert(presented.end(), others.begin(), others.end());
    if (presented.empty()) continue;
    Report report{cycle_, 0, 0, 0, 0, 0};
    const Read *named = nullptr;
    for (const Read &r : presented) {
      (r.kind == 2 ? report.uncorr_count : report.corr_count) += 1;
      if (r.kind == 2 && (!named || named->kind != 2)) named = &r;
      if (!named) named = &r;
    }
    report.ram = named->ram;
    report.inst = named->inst;
    report.addr = named->addr;
    job.reports.push_back(report);
    if (report.uncorr_count && !job.expected_reason) job.expected_reason = report.ram == 2 ? 12 : 11;
  }
}

void Bench::drive_memory() {
  // reordered, interleaved read data
  top_->rdat_valid = 0;
  std::vector<size_t> ready;
  for (size_t i = 0; i < reads_.size(); ++i)
    if (reads_[i].due <= cycle_) ready.push_back(i);
  if (!ready.empty() && chance(memory_.data)) {
    ReadBurst &b = reads_[ready[pick(0, unsigned(ready.size()) - 1)]];
    uint64_t offset;
    std::vector<uint8_t> &h = half(b.addr, offset);
    uint64_t at = offset + 32ull * b.sent;
    for (int w = 0; w < 8; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= uint32_t(at + 4 * w + k < h.size() ? h[at + 4 * w + k] : 0) << (8 * k);
      top_->rdat_data[w] = word;
    }
    top_->rdat_valid = 1;
    top_->rdat_offset = (b.offset + b.sent) & 0xffff;
    top_->rdat_last = (b.sent + 1 == b.beats);
    ++b.sent;
  }
  for (size_t i = 0; i < reads_.size();) {
    if (reads_[i].sent == reads_[i].beats)
      reads_.erase(reads_.begin() + long(i));
    else
      ++i;
  }

  // write responses in any order once due
  top_->wrsp_valid = 0;
  std::vector<size_t> due;
  for (size_t i = 0; i < responses_.size(); ++i)
    if (responses_[i].due <= cycle_) due.push_back(i);
  if (!due.empty() && chance(memory_.data)) {
    size_t i = due[pick(0, unsigned(due.size()) - 1)];
    top_->wrsp_valid = 1;
    top_->wrsp_frame = responses_[i].frame;
    top_->wrsp_burst = responses_[i].burst;
    if (Job *job = job_of(responses_[i].frame)) {
      ++job->bin_responses[unsigned((responses_[i].addr - job->rd_base) / job->bin_bytes)];
      --job->outstanding_writes;
      unsigned per_bin = unsigned(job->bin_bytes / 512);
      unsigned before = job->answered_bins;
      while (job->bin_responses.count(job->answered_bins) && job->bin_responses[job->answered_bins] == per_bin)
        ++job->answered_bins;
      if (job->answered_bins != before) job->answered_cycle = cycle_;
    }
    --outstanding_writes_;
    responses_.erase(responses_.begin() + long(i));
  }

  // the AXI port has 16 read and 16 write IDs
  top_->rd_ready = chance(memory_.ready) && reads_.size() < 16;
  top_->wr_ready = chance(memory_.ready) && outstanding_writes_ + write_requests_.size() < 16;
  top_->wdat_ready = chance(memory_.ready);
  bool ended = memory_.drain_ready >= 0;
  for (auto &entry : jobs_) ended = ended && entry.second.eof;
  top_->det_ready = chance(ended ? memory_.drain_ready : memory_.det_ready);
}

void Bench::sample_outputs() {
  if (top_->rd_valid && top_->rd_ready) {
    unsigned latency = pick(memory_.min_latency, memory_.max_latency);
    reads_.push_back({top_->rd_addr, unsigned(top_->rd_len) + 1, 0, unsigned(top_->rd_offset), cycle_ + latency});
    uint64_t first = top_->rd_addr, last = top_->rd_addr + 32ull * (top_->rd_len + 1) - 1;
    check((first >> 12) == (last >> 12), "read burst inside 4 KB");
    check(job_of(top_->rd_frame) != nullptr, "read tag names a job");
  }
  if (top_->wr_valid && top_->wr_ready) {
    check(top_->wr_len == 15, "write burst of 16 beats");
    Job *job = job_of(top_->wr_frame);
    check(job != nullptr, "write tag names a job");
    if (job) {
      const Half &half = halves_state_[job->c.half];
      check(half.owned && half.frame == job->c.frame && (!half.aborted || cycle_ <= half.aborted_cycle + kHalfLag),
            "write burst into a half owned by its frame and not aborted",
            "frame " + std::to_string(job->c.frame));
      ++job->requests;
      ++job->outstanding_writes;
    }
    write_requests_.push_back(top_->wr_frame);
    write_bursts_.push_back(top_->wr_burst);
    write_addrs_.push_back(top_->wr_addr);
    ++outstanding_writes_;
  }
  if (top_->wdat_valid && top_->wdat_ready) {
    std::array<uint32_t, 8> beat;
    for (int w = 0; w < 8; ++w) beat[w] = top_->wdat_data[w];
    write_beats_.push_back(beat);
    check(bool(top_->wdat_last) == (write_beats_.size() % 16 == 0), "write last beat");
  }
  while (!write_requests_.empty() && write_beats_.size() >= 16) {
    uint64_t addr = write_addrs_.front();
    unsigned frame = write_requests_.front();
    unsigned burst = write_bursts_.front();
    write_addrs_.pop_front();
    write_requests_.pop_front();
    write_bursts_.pop_front();
    uint64_t offset;
    std::vector<uint8_t> &h = half(addr, offset);
    for (int beat = 0; beat < 16; ++beat) {
      for (int w = 0; w < 8; ++w)
        for (int k = 0; k < 4; ++k)
          if (offset + 32 * beat + 4 * w + k < h.size())
            h[offset + 32 * beat + 4 * w + k] = uint8_t(write_beats_.front()[w] >> (8 * k));
      write_beats_.pop_front();
    }
    uint64_t due = cycle_ + pick(memory_.min_latency, memory_.max_latency);
    if (Job *job = job_of(frame))
      if (memory_.hold_bin >= 0 && (addr - job->rd_base) / job->bin_bytes == uint64_t(memory_.hold_bin))
        due += memory_.hold_cycles;
    responses_.push_back({due, addr, frame, burst});
  }

  // stream between the units
  if (top_->rd_stream_valid && !top_->rd_stream_ready) ++stream_stalls_;
  if (top_->rd_stream_valid && top_->rd_stream_ready) {
    unsigned kind = top_->rd_stream_kind;
    if (kind == 1) stream_frame_ = top_->rd_stream_frame;
    Job *job = job_of(top_->rd_stream_frame);
    check(job != nullptr && top_->rd_stream_frame == stream_frame_, "stream frame");
    if (job && kind == 1) {
      check(!job->sof, "one start marker");
      job->sof = true;
    } else if (job && kind == 2) {
      check(job->sof && !job->eof, "end marker after start");
      job->eof = true;
      job->eof_cycle = cycle_;
      job->eof_status = top_->rd_stream_status;
      job->eof_reason = top_->rd_stream_reason;
      check(top_->rd_stream_max_exp == job->max_exp, "end marker exponent");
      check(top_->rd_stream_stats == ((uint64_t(0x123456) << 24) | 0x654321), "end marker statistics");
      check(job->outstanding_writes == 0, "end marker after every write response");
    } else if (job) {
      check(job->sof && !job->eof, "data between markers");
      const Case &c = job->c;
      if (job->stream_pos < job->stream.size()) {
        const auto &e = job->stream[job->stream_pos];
        unsigned groups = job->p.C / 4;
        unsigned g = unsigned(job->stream_pos % groups);
        unsigned cell = unsigned(job->stream_pos / groups);
        unsigned d = cell % (1u << c.dop_log2), r = cell >> c.dop_log2;
        bool ok = top_->rd_stream_range == r && top_->rd_stream_dop == d && top_->rd_stream_group == g &&
                  bool(top_->rd_stream_cell_last) == (g == groups - 1);
        for (int w = 0; w < 4; ++w) ok = ok && top_->rd_stream_smp[w] == e[w];
        char text[96];
        std::snprintf(text, sizeof text, "frame %u r %u d %u group %u", c.frame, r, d, g);
        // a frame with an uncorrectable error streams what it read and is then aborted
        if (c.ecc != 2) check(ok, "stream beat", text);
      } else {
        check(false, "stream beat beyond the cube");
      }
      ++job->stream_pos;
    }
  }

  // detections
  if (top_->det_valid && top_->det_ready) {
    Det d;
    d.kind = top_->det_kind;
    d.frame = top_->det_frame;
    d.status = top_->det_status;
    d.reason = top_->det_reason;
    d.r = top_->det_range;
    d.d = top_->det_dop;
    d.q = top_->det_band_shift;
    d.m = top_->det_power;
    d.z = top_->det_noise;
    d.rlo = top_->det_range_lo;
    d.rhi = top_->det_range_hi;
    d.dlo = top_->det_dop_lo;
    d.dhi = top_->det_dop_hi;
    d.count = top_->det_count;
    d.drops = top_->det_drop_count;
    d.drop_fifo = top_->det_drop_fifo;
    d.drop_max = top_->det_drop_max;
    Job *job = job_of(d.frame);
    check(job != nullptr, "detection frame names a job");
    if (job) {
      job->dets.push_back(d);
      if (d.kind == 2) job->det_end_cycle = cycle_;
    }
  }

  // error injection and reports
  if (top_->inj_done) {
    for (auto &entry : jobs_)
      if (entry.second.ecc_armed && !entry.second.ecc_injected) entry.second.ecc_injected = true;
  }
  struct EccEvent {
    bool corr, uncorr, tag_valid;
    unsigned ram, inst, corr_count, uncorr_count, addr, frame;
  };
  const EccEvent events[2] = {
      {bool(top_->dfft_ecc_corr), bool(top_->dfft_ecc_uncorr), bool(top_->dfft_ecc_tag_valid), top_->dfft_ecc_ram,
       top_->dfft_ecc_inst, top_->dfft_ecc_corr_count, top_->dfft_ecc_uncorr_count, top_->dfft_ecc_addr,
       top_->dfft_ecc_frame},
      {bool(top_->cfar_ecc_corr), bool(top_->cfar_ecc_uncorr), bool(top_->cfar_ecc_tag_valid), top_->cfar_ecc_ram,
       top_->cfar_ecc_inst, top_->cfar_ecc_corr_count, top_->cfar_ecc_uncorr_count, top_->cfar_ecc_addr,
       top_->cfar_ecc_frame}};
  for (const EccEvent &e : events) {
    if ((e.corr || e.uncorr) && e.tag_valid) {
      Job *job = job_of(e.frame);
      check(job != nullptr, "ecc event tag names a job");
      if (job && job->c.forced) {
        check(&e == &events[0], "forced reads reported by prs_dfft only");
        bool ok = !job->reports.empty();
        char text[160] = "no failing read left to report";
        if (ok) {
          const Report &x = job->reports.front();
          long latency = long(cycle_ - x.cycle);
          if (job->report_latency < 0) job->report_latency = latency;
          ok = e.corr == (x.corr_count > 0) && e.uncorr == (x.uncorr_count > 0) && e.corr_count == x.corr_count &&
               e.uncorr_count == x.uncorr_count && e.ram == x.ram && e.inst == x.inst && e.addr == x.addr &&
               latency == kReportLatency;
          std::snprintf(text, sizeof text,
                        "got %u+%u named %u/%u/%u after %ld, expected %u+%u named %u/%u/%u after %ld", e.corr_count,
                        e.uncorr_count, e.ram, e.inst, e.addr, latency, x.corr_count, x.uncorr_count, x.ram, x.inst,
                        x.addr, kReportLatency);
          job->reports.pop_front();
        }
        check(ok, "report of forced reads", text);
        job->corrected += e.corr_count;
        job->uncorrectable += e.uncorr_count;
        if (e.uncorr && !job->observed_reason) job->observed_reason = e.ram == 2 ? 12 : 11;
      } else if (job) {
        check(job->c.ecc != 0 && e.ram == job->c.ecc_ram && e.inst == job->c.ecc_inst,
              "ecc event only for the injected RAM instance");
        check(e.corr_count == e.corr && e.uncorr_count == e.uncorr, "ecc event counts one failing read");
        job->corrected += e.corr;
        job->uncorrectable += e.uncorr;
        // a table ram reports the table address: slot in bits 10:9, word index below
        if (job->c.ecc_load_word >= 0)
          check(e.addr == ((job->c.slot << 9) | unsigned(job->c.ecc_load_word)),
                "Doppler window event names the slot and word of the table");
        if (job->c.ecc_word >= 0)
          check(e.addr == unsigned(job->c.ecc_word), "ecc event names the injected word",
                "address " + std::to_string(e.addr));
      }
    } else {
      check(!e.corr && !e.uncorr, "ecc event carries a tag");
    }
  }

  // watermark never ahead of the write responses, and a new frame only with every older write answered
  if (top_->mark_valid) {
    unsigned f = top_->mark_frame, b = top_->mark_bin;
    if (mark_seen_ && f == mark_frame_) check(b >= mark_bin_, "watermark monotonic");
    if (mark_seen_ && f != mark_frame_) {
      bool older_done = true;
      for (auto &entry : jobs_)
        if (entry.first != f) older_done = older_done && entry.second.outstanding_writes == 0;
      check(older_done, "watermark changes frame with every older write answered");
    }
    if (Job *job = job_of(f)) {
      unsigned per_bin = unsigned(job->bin_bytes / 512);
      bool ok = true;
      unsigned first_bad = 0;
      for (unsigned r = 0; r <= b; ++r)
        if (ok && job->bin_responses[r] != per_bin) {
          ok = false;
          first_bad = r;
        }
      char text[96];
      std::snprintf(text, sizeof text, "mark %u, bin %u has %u of %u responses", b, first_bad,
                    job->bin_responses[first_bad], per_bin);
      check(ok, "watermark behind write responses", text);
      if (job->outstanding_writes != 0 && (!mark_seen_ || f != mark_frame_ || b != mark_bin_))
        job->mark_early = true;
    }
    mark_seen_ = true;
    mark_frame_ = f;
    mark_bin_ = b;
  }

  // and reaches every bin soon after its last response, without waiting for later bins
  for (auto &entry : jobs_) {
    Job &job = entry.second;
    if (!job.taken || job.answered_bins == 0 || cycle_ < job.answered_cycle + kMarkLag) continue;
    if (job.eof || job.c.abort_after >= 0 || job.c.ecc == 2 || job.ecc_aborted) continue;
    bool reached = top_->mark_valid && top_->mark_frame == job.c.frame && top_->mark_bin + 1 >= job.answered_bins;
    char text[96];
    std::snprintf(text, sizeof text, "frame %u, bins 0 to %u answered %llu cycles ago", job.c.frame,
                  job.answered_bins - 1, (unsigned long long)(cycle_ - job.answered_cycle));
    check(reached, "watermark follows its answered bins", text);
  }
}

void Bench::finish(Job &job) {
  const Case &c = job.c;
  const prs::Profile &p = job.p;
  const std::vector<Det> &dets = job.dets;
  std::printf("case %s: frame %u, R %u, n_tx %u, L %u, N_d %u, %s, status %u, abort %ld\n", c.name.c_str(),
              c.frame, p.R, c.n_tx, c.loops, p.N_d, c.mimo ? ("DDM K " + std::to_string(p.K)).c_str() : "TDM",
              c.status, c.abort_after);

  // detection stream: start marker, detections, end marker
  check(dets.size() >= 2 && dets.front().kind == 1 && dets.back().kind == 2, "detection stream markers");
  bool drop_policy = (c.cfar0 >> 31) & 1;
  bool ecc_abort = c.ecc == 2 || (c.forced && job.forced_uncorr > 0);
  unsigned ecc_reason = c.forced ? job.expected_reason : c.ecc_ram == 2 ? 12u : 11u;
  if (c.status == 0 && c.abort_after < 0 && c.abort_at < 0 && !ecc_abort && dets.size() >= 2) {
    prs::CfarResult cfar = prs::cfar_frame(p, job.expected);
    size_t got = dets.size() - 2;
    const Det &end = dets.back();
    if (!drop_policy) {
      check(got == cfar.detections.size(), "detection count",
            std::to_string(got) + " against " + std::to_string(cfar.detections.size()));
    }
    // with policy DROP the kept detections are in order a subset of the model's list
    size_t bad = 0, e = 0;
    for (size_t i = 0; i < got; ++i) {
      const Det &g = dets[i + 1];
      while (drop_policy && e < cfar.detections.size() &&
             (cfar.detections[e].r != g.r || cfar.detections[e].d != g.d))
        ++e;
      bool ok = e < cfar.detections.size();
      if (ok) {
        const prs::Detection &x = cfar.detections[e];
        ok = g.kind == 0 && g.r == x.r && g.d == x.d && g.q == x.band_shift && g.m == x.m && g.z == x.z &&
             g.rlo == x.range_lo && g.rhi == x.range_hi && g.dlo == x.dop_lo && g.dhi == x.dop_hi;
        if (!ok && bad < 4)
          std::printf("  detection %zu: got r %u d %u q %u m %u z %u, expected r %u d %u q %u m %u z %u\n", i, g.r,
                      g.d, g.q, g.m, g.z, x.r, x.d, x.band_shift, x.m, x.z);
      }
      bad += !ok;
      ++e;
    }
    check(bad == 0, "detections match the model");
    unsigned dropped = unsigned(cfar.detections.size() - got) + cfar.over_max;
    bool truncated = dropped > 0;
    check(end.count == got && end.drops == dropped && end.drop_max == (cfar.over_max > 0) &&
              end.drop_fifo == (cfar.detections.size() > got) && end.status == (truncated ? 2u : 0u),
          "detection end marker counts and status");
    std::printf("  %zu detections kept, %zu by the model, %u over max_dets\n", got, cfar.detections.size(),
                cfar.over_max);

    // band search: shifts other than 0, and detections whose least empty-band power is shared
    if (c.mimo) {
      unsigned shifted = 0, ties = 0;
      for (const prs::Detection &x : cfar.detections) {
        std::vector<uint64_t> energy(p.K, 0);
        for (unsigned q = 0; q < p.K; ++q)
          for (unsigned k = 0; k < p.K; ++k) {
            bool occupied = false;
            for (unsigned t = 0; t < p.n_tx; ++t) occupied = occupied || (q + p.band_shift[t] / p.W) % p.K == k;
            if (!occupied) energy[q] += cfar.map[size_t(x.r) * p.N_d + x.u + k * p.W];
          }
        uint64_t least = *std::min_element(energy.begin(), energy.end());
        ties += std::count(energy.begin(), energy.end(), least) > 1;
        shifted += x.band_shift != 0;
      }
      std::printf("  band search: %u detections with a shift, %u with a tie\n", shifted, ties);
      if (c.scene < 2) check(shifted > 0, "band search finds shifts other than 0");
      if (c.scene == 2) check(ties > 0, "band search meets ties");
    }

    // drain of the last range lines against T_cfar of the frame-timing rule
    uint64_t t_cfar = uint64_t(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4u, p.C / 4);
    uint64_t drain = job.det_end_cycle - job.eof_cycle;
    std::printf("  %llu cycles from the stream end marker to the detection end marker, T_cfar %llu\n",
                (unsigned long long)drain, (unsigned long long)t_cfar);
    if (memory_.det_ready >= 0.9) check(drain <= t_cfar, "CFAR drain within T_cfar");
  } else if (!dets.empty()) {
    check(dets.back().status == (c.status ? c.status : 1u), "detection end marker status");
    check(c.status != 0 || dets.back().reason == (ecc_abort ? ecc_reason : c.abort_reason),
          "detection end marker reason");
  }

  if (c.forced) {
    std::printf("  forced reads: %u corrected, %u uncorrectable, reported %u and %u, %u restarts, latency %ld\n",
                job.forced_corr, job.forced_uncorr, job.corrected, job.uncorrectable, job.force_restarts,
                job.report_latency);
    check(job.force_phase == 2 && !job.force_lost, "forced reads placed in one cycle");
    check(job.reports.empty() && !job.hold_valid, "every report of the forced reads presented");
    check(job.corrected == job.forced_corr && job.uncorrectable == job.forced_uncorr,
          "every forced read counted once");
    check(job.observed_reason == job.expected_reason, "abort reason of the named RAM");
  }

  if (c.ecc && c.ecc_unknown) {
    std::printf("  injection armed for RAM %u instance %u: %u corrected, %u uncorrectable events\n", c.ecc_ram,
                c.ecc_inst, job.corrected, job.uncorrectable);
    check(!job.ecc_injected && job.corrected == 0 && job.uncorrectable == 0,
          "no instance outside the RAM table takes an injection");
  } else if (c.ecc) {
    std::printf("  %s-bit error injected into RAM %u: %u corrected, %u uncorrectable events\n",
                c.ecc == 2 ? "two" : "one", c.ecc_ram, job.corrected, job.uncorrectable);
    check(job.ecc_injected, "error injection taken");
    if (c.ecc == 1) check(job.corrected >= 1 && job.uncorrectable == 0, "single-bit error corrected and counted");
    if (c.ecc == 2) check(job.uncorrectable >= 1 && job.corrected == 0, "double-bit error reported");
  }
  if (ecc_abort) {
    check(job.eof_status == 1 && job.eof_reason == ecc_reason, "end marker of the frame with an uncorrectable error",
          "status " + std::to_string(job.eof_status) + " reason " + std::to_string(job.eof_reason));
    check(job.outstanding_writes == 0, "aborted job drained its writes");
  } else if (c.status != 0) {
    check(job.eof_status == c.status, "end marker of a skipped job keeps its status");
    check(job.stream_pos == 0 && job.requests == 0, "skipped job has no data and no memory traffic");
    check(dets.size() == 2, "skipped job has no detections");
  } else if (c.abort_at >= 0) {
    // aborted while offered: the job is taken and skipped, however many aborts came after it
    check(job.eof_status == 1 && job.eof_reason == c.abort_reason, "end marker of a job aborted while it waited",
          "status " + std::to_string(job.eof_status) + " reason " + std::to_string(job.eof_reason));
    check(job.stream_pos == 0 && job.requests == 0, "job aborted while it waited has no data and no memory traffic");
    check(dets.size() == 2, "job aborted while it waited has no detections");
  } else if (c.abort_after >= 0) {
    check(job.eof_status == 1 && job.eof_reason == 13, "end marker of an aborted job");
    check(job.outstanding_writes == 0, "aborted job drained its writes");
    std::printf("  aborted after %zu of %zu stream beats, %zu detection records\n", job.stream_pos,
                job.stream.size(), dets.size());
  } else {
    check(job.eof_status == 0, "end marker status good");
    check(job.stream_pos == job.stream.size(), "every stream beat");
    prs::RdCube got = prs::read_rd_cube(p, halves_[c.half]);
    size_t bad = 0;
    for (size_t i = 0; i < got.data.size(); ++i)
      if (got.data[i].i != job.expected.data[i].i || got.data[i].q != job.expected.data[i].q) {
        if (bad < 4)
          std::printf("  cube mismatch at %zu: got %d %d expected %d %d\n", i, got.data[i].i, got.data[i].q,
                      job.expected.data[i].i, job.expected.data[i].q);
        ++bad;
      }
    check(bad == 0, "range-Doppler cube in memory bit-exact");
    double ideal = double(p.R) * p.C * p.N_d / 4;
    uint64_t cycles = job.eof_cycle - job.taken_cycle;
    std::printf("  %llu cycles from job to end marker, %.3f of R C N_d / 4\n", (unsigned long long)cycles,
                cycles / ideal);
    if (c.scene == 3) check(cycles < 1.1 * ideal, "CFAR keeps up with the stream with every cell a detection");
  }
}

void Bench::run_group(const std::vector<Case> &cases, const Memory &memory, bool expect_stall, long reset_after) {
  memory_ = memory;
  group_start_ = cycle_;
  jobs_.clear();
  std::vector<unsigned> order;
  for (const Case &c : cases) {
    Job &job = jobs_[c.frame];
    job.c = c;
    prepare(job);
    order.push_back(c.frame);
  }
  stream_stalls_ = 0;
  assign_halves(order);
  offer_start_ = cycle_;

  // jobs are offered back to back: the next one waits on the ready of the unit only
  size_t next = 0;
  auto all_done = [&]() {
    for (auto &entry : jobs_)
      if (!entry.second.eof || !entry.second.det_done()) return false;
    return true;
  };
  bool reset_done = false;
  uint64_t reset_release = 0;
  while (!all_done()) {
    // a core reset in mid-job: the memory side is reset with it and the first job is abandoned
    Job &first = jobs_[order[0]];
    if (reset_after >= 0 && !reset_done && first.taken && cycle_ == first.taken_cycle + uint64_t(reset_after)) {
      std::printf("case %s: core reset %ld cycles into the job\n", first.c.name.c_str(), reset_after);
      top_->core_rst_n = 0;
      idle_inputs();
      for (int i = 0; i < 4; ++i) tick();
      reads_.clear();
      responses_.clear();
      write_requests_.clear();
      write_bursts_.clear();
      write_addrs_.clear();
      write_beats_.clear();
      outstanding_writes_ = 0;
      mark_seen_ = false;
      jobs_.erase(order[0]);
      order.erase(order.begin());
      --next;
      assign_halves(order, false);
      top_->core_rst_n = 1;
      reset_done = true;
      reset_release = cycle_;
      continue;
    }
    drive_memory();
    for (auto &entry : jobs_) {
      Job &job = entry.second;
      if (job.taken && job.c.abort_after >= 0 && cycle_ == job.taken_cycle + uint64_t(job.c.abort_after))
        abort_frame(job.c.frame, 13);
      if (job.c.abort_at >= 0 && cycle_ == offer_start_ + uint64_t(job.c.abort_at)) {
        check(!job.taken, "frame aborted while its job waits", job.c.name);
        abort_frame(job.c.frame, job.c.abort_reason);
      }
    }
    // error injection held until taken; an uncorrectable event aborts its frame as the sequencer would
    top_->inj_arm = 0;
    for (auto &entry : jobs_) {
      Job &job = entry.second;
      if (job.taken && job.c.ecc && !job.ecc_injected && job.c.ecc_load_word < 0 &&
          cycle_ >= job.taken_cycle + job.c.ecc_after) {
        top_->inj_arm = 1;
        top_->inj_double = job.c.ecc == 2;
        top_->inj_ram = job.c.ecc_ram;
        top_->inj_inst = job.c.ecc_inst;
        job.ecc_armed = true;
      }
      if (job.uncorrectable && !job.ecc_aborted && !job.eof) {
        abort_frame(job.c.frame, job.c.forced ? job.observed_reason : job.c.ecc_ram == 2 ? 12 : 11);
        job.ecc_aborted = true;
      }
    }
    force_reads();
    drive_halves();
    top_->job_valid = 0;
    if (next < order.size() && (!reset_done || cycle_ >= reset_release + 4)) {
      const Case &c = jobs_[order[next]].c;
      top_->job_valid = 1;
      top_->job_slot = c.slot;
      top_->job_frame = c.frame;
      top_->job_half = c.half;
      top_->job_status = c.status;
      top_->job_reason = c.status == 1 ? c.abort_reason : c.status ? 9 : 0;
      top_->job_max_exp = jobs_[order[next]].max_exp;
      top_->job_sat_count = 0x123456;
      top_->job_blank_count = 0x654321;
    }
    top_->eval();
    sample_outputs();
    if (reset_done && cycle_ == reset_release) {
      check(top_->job_ready && !top_->mark_valid && !top_->rd_valid && !top_->wr_valid && !top_->det_valid,
            "idle and ready for a job in the first cycle after reset");
    }
    if (top_->job_valid && top_->job_ready) {
      Job &job = jobs_[order[next]];
      job.taken = true;
      job.taken_cycle = cycle_;
      ++next;
    }
    tick();
  }

  // the memory side settles, then every job is checked
  for (int i = 0; i < 300; ++i) {
    drive_memory();
    top_->job_valid = 0;
    top_->abort_valid = 0;
    top_->eval();
    sample_outputs();
    tick();
  }
  check(reads_.empty() && responses_.empty() && write_requests_.empty() && write_beats_.empty(),
        "memory side idle after the group");
  for (unsigned frame : order) finish(jobs_[frame]);
  if (memory.hold_bin >= 0)
    for (unsigned frame : order)
      check(jobs_[frame].mark_early, "watermark moves while later writes of the frame are in flight");
  std::printf("  stream to cfar held back in %llu cycles\n", (unsigned long long)stream_stalls_);
  if (expect_stall) check(stream_stalls_ > 10000, "a slow detection consumer holds back the stream");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  std::string only;
  bool full = false;
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = uint32_t(std::atoi(argv[i] + 6));
    if (std::string(argv[i]).rfind("+only=", 0) == 0) only = argv[i] + 6;
    if (std::string(argv[i]) == "+full") full = true;
  }
  Bench bench(seed);
  bench.reset();

  // cfar words: mode, combine, guards, training and policy, then alpha, int_shift and max_dets
  auto cfar0 = [](unsigned mode, unsigned comb, unsigned gr, unsigned tr, unsigned gd, unsigned td,
                  unsigned policy = 0, unsigned k_range = 0, unsigned k_dop = 0) {
    return mode | (comb << 2) | (gr << 4) | (tr << 8) | (gd << 12) | (td << 16) | (k_range << 20) |
           (k_dop << 24) | (policy << 31);
  };
  auto cfar1 = [](unsigned alpha, unsigned shift, unsigned max_dets) {
    return alpha | (shift << 16) | (max_dets << 20);
  };

  Memory random_memory;
  Memory slow_consumer = random_memory;
  slow_consumer.det_ready = 0.002;
  Memory slower_consumer = random_memory;
  slower_consumer.det_ready = 0.001;
  // the detection FIFO has met its policy by the end of the streams, so CI drains it at the normal rate
  if (!full) slow_consumer.drain_ready = slower_consumer.drain_ready = random_memory.det_ready;
  // and holds the stream of the TDM stall frame half as long
  Memory stall_consumer = slow_consumer;
  if (!full) stall_consumer.det_ready = 0.004;
  Memory reference = random_memory;
  reference.min_latency = reference.max_latency = 173;
  reference.data = 0.8;

  // the reduced case list needs its ram delay lines in the stage that 32-point FFTs enter
  const unsigned max_dop_log2 = bench.max_dop_log2();
  if (max_dop_log2 < kDopLog2Max && (full || !only.empty() || max_dop_log2 != 5)) {
    std::printf("FAIL: a build with %u-point Doppler FFTs at most runs the 32-point case list alone\n",
                1u << max_dop_log2);
    return 1;
  }

  // a job that follows a job aborted in mid-frame must run to its end
  if (only == "abort_next") {
    bench.run_group({{"aborted_nd256_l200", 3, 29, 1, 7, 1, 200, 8, 4, 0, 60000, 1000, cfar0(0, 0, 1, 1, 1, 1),
                      cfar1(30, 4, 1024)},
                     {"nd128_after_abort", 0, 30, 0, 7, 1, 100, 7, 3, 0, -1, 1000, cfar0(1, 2, 3, 1, 2, 2),
                      cfar1(500, 4, 1024)}},
                    random_memory);
    std::printf("dfft abort_next: %u checks, %d failures\n", checks, failures);
    prs_tb::write_coverage(Verilated::threadContextp());
    return failures ? 1 : 0;
  }
  // DDM: fold of K bands, CFAR on the folded line, band search on the unfolded cells
  auto ddm = [](Case c, unsigned bands_log2, unsigned scene) {
    c.mimo = 1;
    c.bands_log2 = bands_log2;
    c.scene = scene;
    return c;
  };

  // a reduced build: every kind of job on 32-point profiles, expected values from the model as at the
  // product size. The delay lines in ram are those of stage 0, instances 0, 1, 8 and 9.
  if (max_dop_log2 < kDopLog2Max) {
    const uint32_t narrow0 = cfar0(0, 0, 1, 1, 1, 2), narrow1 = cfar1(400, 4, 1024);
    auto plain = [&](const std::string &name, unsigned slot, unsigned frame, unsigned half) {
      return Case{name, slot, frame, half, 7, 1, 17, 5, 2, 0, -1, 3000, narrow0, narrow1};
    };
    bench.run_group({plain("nd32_tx1", 0, 1, 0)}, random_memory);

    // a skipped job, then three transmitters and two back to back. The skipped job comes first, because
    // each job fills the memory image of its half as the group starts.
    bench.run_group({{"skipped", 3, 2, 0, 7, 1, 17, 5, 2, 3, -1, 1000, narrow0, narrow1},
                     {"nd32_tx3_l22_go", 1, 3, 1, 7, 3, 22, 5, 3, 0, -1, 2000, cfar0(1, 2, 2, 2, 2, 2),
                      cfar1(384, 6, 1024)},
                     {"nd32_tx2_l20_os_narrow", 2, 4, 0, 7, 2, 20, 5, 3, 0, -1, 3000, cfar0(3, 2, 0, 1, 1, 1, 0, 4, 1),
                      cfar1(280, 5, 1024)}},
                    random_memory);

    // abort in mid-frame, then a frame that must be exact
    bench.run_group({{"aborted_nd32_tx3", 1, 5, 1, 7, 3, 22, 5, 3, 0, 9000, 2000, cfar0(0, 0, 2, 2, 2, 2),
                      cfar1(300, 6, 1024)},
                     plain("nd32_tx1_after_abort", 0, 6, 0)},
                    random_memory);

    // aborts of a frame whose job waits behind a running one
    {
      Case busy = plain("waits_busy_frame", 0, 20, 0);
      Case waiting = plain("waits_aborted", 1, 21, 1);
      waiting.abort_at = 2000;
      waiting.abort_reason = 13;
      Case framing = plain("waits_framing_error", 2, 22, 1);
      framing.status = 1;
      framing.abort_at = 3000;
      framing.abort_reason = 3;
      Case after = {"waits_next_in_half", 3, 23, 1, 7, 2, 20, 5, 3, 0, -1, 3000, narrow0, narrow1};
      bench.run_group({busy, waiting, framing, after}, random_memory);
    }

    // ram ids: 9 corner turn, 10 delay lines, 11 transpose, 20 write buffer, 2 Doppler window
    Case dly_double = plain("nd32_tx1_dly0_double_bit", 0, 30, 0);
    dly_double.ecc = 2;
    dly_double.ecc_ram = 10;
    dly_double.ecc_inst = 0;
    dly_double.ecc_after = 5000;
    Case ct_single = plain("nd32_tx1_ct_single_bit", 1, 31, 1);
    ct_single.ecc = 1;
    ct_single.ecc_ram = 9;
    ct_single.ecc_after = 2000;
    bench.run_group({dly_double, ct_single}, random_memory);
    Case ct_bank = plain("nd32_tx1_ct_bank11_single_bit", 2, 32, 0);
    ct_bank.ecc = 1;
    ct_bank.ecc_ram = 9;
    ct_bank.ecc_inst = 11;
    ct_bank.ecc_after = 500;
    Case dly_pipe1 = plain("nd32_tx1_dly8_pipe1_single_bit", 3, 33, 1);
    dly_pipe1.ecc = 1;
    dly_pipe1.ecc_ram = 10;
    dly_pipe1.ecc_inst = 8;
    dly_pipe1.ecc_after = 3000;
    bench.run_group({ct_bank, dly_pipe1}, random_memory);
    Case dly_top = plain("nd32_tx1_dly9_top_double_bit", 0, 34, 0);
    dly_top.ecc = 2;
    dly_top.ecc_ram = 10;
    dly_top.ecc_inst = 9;
    dly_top.ecc_after = 4000;
    bench.run_group({dly_top}, random_memory);
    Case transpose = {"nd32_tx2_tr_double_bit", 2, 35, 0, 7, 2, 30, 5, 3, 0, -1, 3000, narrow0, narrow1};
    transpose.ecc = 2;
    transpose.ecc_ram = 11;
    transpose.ecc_after = 3000;
    bench.run_group({transpose}, random_memory);
    Case write_buffer = plain("nd32_tx1_wbuf_double_bit", 2, 36, 0);
    write_buffer.ecc = 2;
    write_buffer.ecc_ram = 20;
    write_buffer.ecc_after = 3000;
    bench.run_group({write_buffer}, random_memory);
    // word 13 holds the coefficients of loops 26 and 27, so the frame runs 30 loops
    Case window = plain("nd32_tx1_l30_dwin_slot3_double_bit", 3, 37, 1);
    window.loops = 30;
    window.ecc = 2;
    window.ecc_ram = 2;
    window.ecc_load_word = 13;
    bench.run_group({window}, random_memory);
    Case reloaded = plain("nd32_tx1_l30_dwin_slot3_reloaded", 3, 38, 0);
    reloaded.loops = 30;
    bench.run_group({reloaded}, random_memory);
    // delay lines 2 and 6 are flops at this size and must never take an injection
    for (unsigned inst : {2u, 6u}) {
      Case absent = plain("nd32_tx1_dly" + std::to_string(inst) + "_not_taken", 0, 39 + inst, 1);
      absent.ecc = 1;
      absent.ecc_ram = 10;
      absent.ecc_inst = inst;
      absent.ecc_unknown = true;
      bench.run_group({absent}, random_memory);
    }

    // failing reads of the window, a corner-turn bank and delay line 0 in one cycle
    {
      Memory dense = random_memory;
      dense.data = 1.0;
      dense.ready = 1.0;
      struct Mix {
        unsigned held, win, ct, dly;
      };
      unsigned frame = 50;
      for (const Mix &m : {Mix{0, 1, 1, 2}, Mix{0, 2, 0, 1}, Mix{1, 1, 2, 1}, Mix{2, 2, 2, 2}}) {
        Case forced = {"same_cycle_" + std::to_string(m.held) + std::to_string(m.win) + std::to_string(m.ct) +
                           std::to_string(m.dly),
                       frame % 4, frame, 0, 7, 1, 30, 5, 3, 0, -1, 3000, narrow0, narrow1};
        forced.forced = true;
        forced.force_held = m.held;
        forced.force_win = m.win;
        forced.force_ct = m.ct;
        forced.force_dly = m.dly;
        bench.run_group({forced, plain("nd32_tx1_after_same_cycle", (frame + 1) % 4, frame + 1, 1)}, dense);
        frame += 2;
      }
    }

    bench.run_group({{"reset_midway", 2, 60, 0, 7, 3, 22, 5, 3, 0, -1, 2000, cfar0(0, 0, 2, 2, 2, 2),
                      cfar1(300, 6, 1024)},
                     plain("nd32_tx1_after_reset", 3, 61, 1)},
                    random_memory, false, 7000);
    bench.run_group({ddm({"ddm_tx3_k4_ca", 0, 62, 0, 7, 3, 32, 5, 3, 0, -1, 1000, cfar0(0, 0, 2, 2, 1, 1),
                          cfar1(600, 4, 1024)},
                         2, 1),
                     plain("nd32_tx1_after_ddm", 1, 63, 1)},
                    random_memory);
    bench.run_group({{"nd32_tx1_stall", 2, 64, 0, 7, 1, 31, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2, 0),
                      cfar1(300, 4, 1024)}},
                    stall_consumer, true);
    // the largest chirp count at this size, 264 chirps over 192 channels
    bench.run_group({{"nd32_tx12_l22_full_scale", 1, 65, 1, 7, 12, 22, 5, 0, 0, -1, 32000, cfar0(0, 0, 2, 2, 2, 2),
                      cfar1(280, 8, 1024)}},
                    reference);

    std::printf("dfft at %u points: %u checks, %d failures, %llu cycles\n", 1u << max_dop_log2, checks, failures,
                (unsigned long long)bench.cycles());
    prs_tb::write_coverage(Verilated::threadContextp());
    return failures ? 1 : 0;
  }

  // failing reads of the Doppler window, a corner-turn bank and delay line 6 in one cycle, every mix of
  // corrected and uncorrectable, with and without a window report already held, each followed by a
  // frame in the other half that must be exact. Without every mix, the mixes with a delay-line read and
  // three without one still meet each pair of window, corner-turn and hold kinds.
  auto same_cycle_groups = [&](bool every_mix) {
    Memory dense = random_memory;
    dense.data = 1.0;
    dense.ready = 1.0;
    const char *kinds = "-cu";
    struct Mix {
      unsigned held, win, ct, dly;
    };
    std::vector<Mix> mixes;
    for (unsigned held = 0; held < 3; ++held)
      for (unsigned win = 1; win < 3; ++win)
        for (unsigned ct = 1; ct < 3; ++ct) mixes.push_back({held, win, ct, 0});
    mixes.push_back({0, 1, 1, 2});
    mixes.push_back({0, 2, 0, 1});
    mixes.push_back({0, 2, 1, 1});
    mixes.push_back({1, 1, 2, 1});
    mixes.push_back({2, 2, 2, 2});
    auto sampled = [](const Mix &m) {
      return m.dly != 0 || (m.held == 0 && m.win == 1 && m.ct == 2) || (m.held == 1 && m.win == 2 && m.ct == 1) ||
             (m.held == 2 && m.win == 1 && m.ct == 1);
    };
    unsigned frame = 40;
    for (const Mix &m : mixes) {
      if (!every_mix && !sampled(m)) {
        frame += 2;
        continue;
      }
      Case forced = {std::string("same_cycle_held_") + kinds[m.held] + "_win_" + kinds[m.win] + "_ct_" + kinds[m.ct] +
                         "_dly_" + kinds[m.dly],
                     frame % 4, frame, 0, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2), cfar1(400, 4, 1024)};
      forced.forced = true;
      forced.force_held = m.held;
      forced.force_win = m.win;
      forced.force_ct = m.ct;
      forced.force_dly = m.dly;
      Case next = {"nd32_tx1_after_same_cycle", (frame + 1) % 4, frame + 1, 1, 7, 1, 17, 5, 2, 0, -1, 3000,
                   cfar0(0, 0, 1, 1, 1, 2), cfar1(400, 4, 1024)};
      bench.run_group({forced, next}, dense);
      frame += 2;
    }
  };

  // a double-bit error in every unfolded-line bank (RAM 24), armed as the job is taken. The first word
  // written into bank 4 k + j holds cell j of band k in range bin 0, which is word 0, and every cell
  // of the flat map is a detection, so the band search reads it.
  auto band_groups = [&](bool every_bank) {
    unsigned frame = 80;
    for (unsigned bank = 0; bank < 16; ++bank) {
      if (!every_bank && bank % 5 != 0) continue;
      Case band = ddm({"ddm_tx3_k4_cfar_band" + std::to_string(bank) + "_double_bit", bank % 4, frame, 0, 7, 3, 64, 6,
                       3, 0, -1, 4000, cfar0(0, 0, 1, 1, 1, 1), cfar1(200, 4, 1024)},
                      2, 3);
      band.ecc = 2;
      band.ecc_ram = 24;
      band.ecc_inst = bank;
      band.ecc_word = 0;
      Case next = {"nd32_tx1_after_band", (bank + 1) % 4, frame + 1, 1, 7, 1, 17, 5, 2, 0, -1, 3000,
                   cfar0(0, 0, 1, 1, 1, 2), cfar1(400, 4, 1024)};
      bench.run_group({band, next}, random_memory);
      frame += 2;
    }
  };
  if (only == "same_cycle" || only == "band_sweep") {
    if (only == "same_cycle") same_cycle_groups(true);
    if (only == "band_sweep") band_groups(true);
    std::printf("dfft %s: %u checks, %d failures\n", only.c_str(), checks, failures);
    prs_tb::write_coverage(Verilated::threadContextp());
    return failures ? 1 : 0;
  }

  // name, slot, frame, half, range_log2, n_tx, loops, dop_log2, dop_shift, status, abort, amplitude, cfar
  bench.run_group({{"nd32_tx1", 0, 1, 0, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  random_memory);
  // the greatest-of frame with three transmitters in the full set, one in CI
  bench.run_group({{full ? "nd64_tx3_l37_go" : "nd64_tx1_l37_go", 1, 2, 1, 7, full ? 3u : 1u, 37, 6, 3, 0, -1, 2000,
                    cfar0(1, 2, 4, 3, 4, 4), cfar1(384, 6, 1024)},
                   {"skipped", 0, 3, 0, 7, 1, 17, 5, 2, 3, -1, 1000, cfar0(0, 0, 1, 1, 1, 1),
                    cfar1(400, 4, 1024)}},
                  random_memory);
  bench.run_group({{"aborted", 1, 4, 1, 7, 3, 37, 6, 3, 0, 9000, 2000, cfar0(0, 0, 2, 2, 2, 2),
                    cfar1(300, 6, 1024)}},
                  random_memory);
  // frame 21 waits behind frame 20 and is aborted, its half passes to frame 22, which is aborted in turn,
  // and then to frame 23; job 21 must still be skipped and frame 23 must find its cube untouched
  {
    Case busy = {"waits_busy_frame", 0, 20, 0, 7, 3, 37, 6, 3, 0, -1, 2000, cfar0(0, 0, 2, 2, 2, 2),
                 cfar1(300, 6, 1024)};
    if (!full) {
      busy.n_tx = 1;
      busy.loops = 17;
      busy.dop_log2 = 5;
      busy.dop_shift = 2;
    }
    Case waiting = {"waits_aborted", 1, 21, 1, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)};
    waiting.abort_at = 2000;
    waiting.abort_reason = 13;
    Case framing = {"waits_framing_error", 2, 22, 1, 7, 1, 17, 5, 2, 1, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)};
    framing.abort_at = 3000;
    framing.abort_reason = 3;
    Case after = {"waits_next_in_half", 3, 23, 1, 7, 2, 20, 5, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                  cfar1(400, 4, 1024)};
    bench.run_group({busy, waiting, framing, after}, random_memory);

    // the same with three aborts after the waiting frame's own, the waiting job now in half 0
    busy.frame = 24;
    busy.half = 1;
    busy.name = "waits_busy_frame_half1";
    waiting.frame = 25;
    waiting.half = 0;
    waiting.abort_reason = 11;
    waiting.name = "waits_aborted_ecc";
    std::vector<Case> group = {busy, waiting};
    for (unsigned k = 0; k < 3; ++k) {
      Case next = framing;
      next.frame = 26 + k;
      next.half = 0;
      next.slot = 2 + (k & 1);
      next.abort_at = 3000 + 1000 * long(k);
      next.abort_reason = 1 + k;
      next.name = "waits_aborted_after_" + std::to_string(k + 1);
      group.push_back(next);
    }
    after.frame = 29;
    after.half = 0;
    group.push_back(after);
    bench.run_group(group, random_memory);
  }
  bench.run_group({{"nd512_tx1_l300_so_stall", 2, 5, 0, 7, 1, 300, 9, 6, 0, -1, 1500, cfar0(2, 1, 0, 2, 0, 3),
                    cfar1(512, 2, 1024)},
                   {full ? "nd128_tx2_l100_max_dets" : "nd32_tx2_l20_max_dets", 3, 6, 1, full ? 8u : 7u, 2,
                    full ? 100u : 20u, full ? 7u : 5u, full ? 5u : 4u, 0, -1, 2500, cfar0(0, 3, 3, 1, 3, 1),
                    cfar1(350, 5, 40)}},
                  slow_consumer);
  if (full)
    bench.run_group({{"nd32_tx12_l22_reference_memory", 0, 7, 0, 7, 12, 22, 5, 4, 0, -1, 2500,
                      cfar0(0, 0, 2, 2, 2, 2), cfar1(280, 8, 1024)}},
                    reference);
  bench.run_group({{"nd64_tx1_l40_os_wide", 0, 10, 0, 7, 1, 40, 6, 3, 0, -1, 3000,
                    cfar0(3, 0, 4, 3, 4, 4, 0, 12, 20), cfar1(300, 4, 1024)},
                   {"nd32_tx2_l20_os_narrow", 1, 11, 1, 7, 2, 20, 5, 3, 0, -1, 3000,
                    cfar0(3, 2, 0, 1, 1, 1, 0, 4, 1), cfar1(280, 5, 1024)}},
                  random_memory);
  // ram ids: 9 corner turn, 10 pipeline delay lines, 11 transpose, 20 write buffer. Delay line
  // instance 6 is pipeline 0, stage 3, the first stage that a 64-point FFT uses.
  Case single = {"nd64_tx1_ct_single_bit", 0, 14, 0, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                 cfar1(400, 4, 1024)};
  single.ecc = 1;
  single.ecc_ram = 9;
  single.ecc_after = 2000;
  Case twice = {"nd64_tx1_dly_double_bit", 1, 15, 1, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                cfar1(400, 4, 1024)};
  twice.ecc = 2;
  twice.ecc_ram = 10;
  twice.ecc_inst = 6;
  twice.ecc_after = 5000;
  Case transpose = {"nd32_tx2_tr_double_bit", 2, 16, 0, 7, 2, 30, 5, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)};
  transpose.ecc = 2;
  transpose.ecc_ram = 11;
  transpose.ecc_after = 3000;
  bench.run_group({single, twice}, random_memory);
  bench.run_group({transpose}, random_memory);
  Case corner_bank = {"nd64_tx1_ct_bank11_single_bit", 0, 21, 0, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                      cfar1(400, 4, 1024)};
  corner_bank.ecc = 1;
  corner_bank.ecc_ram = 9;
  corner_bank.ecc_inst = 11;
  corner_bank.ecc_after = 500;
  Case second_pipe = {"nd128_tx1_dly_pipe1_single_bit", 1, 22, 1, 7, 1, 100, 7, 4, 0, -1, 3000,
                      cfar0(0, 0, 1, 1, 1, 2), cfar1(400, 4, 1024)};
  second_pipe.ecc = 1;
  second_pipe.ecc_ram = 10;
  second_pipe.ecc_inst = 13;
  second_pipe.ecc_after = 3000;
  Case write_buffer = {"nd32_tx1_wbuf_double_bit", 2, 23, 0, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                       cfar1(400, 4, 1024)};
  write_buffer.ecc = 2;
  write_buffer.ecc_ram = 20;
  write_buffer.ecc_after = 3000;
  bench.run_group({corner_bank, second_pipe}, random_memory);
  bench.run_group({write_buffer}, random_memory);
  // a double-bit error in the Doppler window of slot 3: the event names slot 3 and the word, and
  // the frame is aborted with ECC_TABLE; the same slot then runs exact after the word is reloaded
  Case window = {"nd64_tx1_dwin_slot3_double_bit", 3, 24, 1, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                 cfar1(400, 4, 1024)};
  window.ecc = 2;
  window.ecc_ram = 2;
  window.ecc_load_word = 13;
  bench.run_group({window}, random_memory);
  bench.run_group({{"nd64_tx1_dwin_slot3_reloaded", 3, 25, 0, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  random_memory);
  bench.run_group({{"reset_midway", 2, 12, 0, 7, 3, 37, 6, 3, 0, -1, 2000, cfar0(0, 0, 2, 2, 2, 2),
                    cfar1(300, 6, 1024)},
                   {"nd32_tx1_after_reset", 3, 13, 1, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  random_memory, false, 7000);
  bench.run_group({{"r1024_nd32_tx1", 3, 17, 1, 10, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  random_memory);
  // near full-scale cells over 192 channels carry the power sums into the upper accumulator part; without the
  // full set this is also the run of 192 channels on the reference memory
  bench.run_group({{"nd32_tx12_l22_full_scale", 1, 18, 1, 7, 12, 22, 5, 0, 0, -1, 32000, cfar0(0, 0, 2, 2, 2, 2),
                    cfar1(280, 8, 1024)}},
                  full ? random_memory : reference);
  bench.run_group({{"nd32_tx1_drop", 1, 8, 1, 7, 1, 31, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2, 1),
                    cfar1(300, 4, 1024)}},
                  slow_consumer);
  bench.run_group({{"nd32_tx1_stall", 2, 9, 0, 7, 1, 31, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2, 0),
                    cfar1(300, 4, 1024)}},
                  stall_consumer, true);

  // responses of one range bin held back: gathers of earlier bins may start, later ones wait for it
  Memory held_bin = random_memory;
  held_bin.hold_bin = 5;
  held_bin.hold_cycles = 4000;
  bench.run_group({{"nd64_tx2_held_bin", 0, 32, 0, 7, 2, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)},
                   {"nd32_tx1_after_held_bin", 1, 33, 1, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  held_bin);

  bench.run_group({ddm({"ddm_tx12_k16_ca", 0, 20, 0, 7, 12, 128, 7, 3, 0, -1, 1000, cfar0(0, 0, 2, 2, 1, 1),
                        cfar1(600, 4, 1024)},
                       4, 1),
                   {"nd32_tx1_after_ddm", 1, 21, 1, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)}},
                  random_memory);
  // the folded line at its limit: 2 (g_d + t_d) + 1 = 15 of W = 16
  bench.run_group({ddm({"ddm_tx4_k8_go", 2, 22, 0, 7, 4, 100, 7, 3, 0, -1, 1000, cfar0(1, 2, 3, 1, 2, 2),
                        cfar1(500, 4, 1024)},
                       3, 1),
                   ddm({"ddm_tx2_k4_limit_so", 3, 23, 1, 7, 2, 64, 6, 3, 0, -1, 1000, cfar0(2, 1, 1, 1, 3, 2),
                        cfar1(450, 4, 1024)},
                       2, 1)},
                  random_memory);
  bench.run_group({ddm({"ddm_tx3_k4_os", 0, 24, 0, 7, 3, full ? 200u : 100u, full ? 8u : 7u, full ? 4u : 3u, 0, -1,
                        1000, cfar0(3, 0, 4, 3, 4, 4, 0, 12, 20),
                        cfar1(500, 5, 1024)},
                       2, 1)},
                  random_memory);
  if (full)
    bench.run_group({ddm({"ddm_tx1_k2_tie", 1, 25, 1, 7, 1, 512, 9, 6, 0, -1, 3000, cfar0(0, 0, 1, 1, 2, 2),
                          cfar1(350, 6, 1024)},
                         1, 2)},
                    random_memory);
  else
    bench.run_group({ddm({"ddm_tx1_k2_tie_nd64", 1, 25, 1, 7, 1, 64, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 2, 2),
                          cfar1(350, 6, 1024)},
                         1, 2)},
                    random_memory);
  // the flat map also runs below with an injection into the unfolded lines
  if (full)
    bench.run_group({ddm({"ddm_tx12_k16_every_cell", 2, 28, 0, 8, 12, 128, 7, 0, 0, -1, 4000,
                          cfar0(0, 0, 1, 1, 1, 1), cfar1(200, 4, 1024)},
                         4, 3)},
                    random_memory);
  // a frame aborted in mid-line leaves no candidate behind for the next frame
  bench.run_group({{"aborted_nd256", 3, 29, 1, 7, 1, 200, 8, 4, 0, 60000, 1000, cfar0(0, 0, 1, 1, 1, 1),
                    cfar1(30, 4, 1024)},
                   ddm({"ddm_tx4_k8_after_abort", 0, 30, 0, 7, 4, 100, 7, 3, 0, -1, 1000, cfar0(1, 2, 3, 1, 2, 2),
                        cfar1(500, 4, 1024)},
                       3, 1)},
                  slow_consumer);
  // in CI the stall keeps 128 points, which it needs to hold the stream, and the drop runs at 64
  const unsigned stall_loops = full ? 200 : 100, stall_dop_log2 = full ? 8 : 7;
  const unsigned drop_loops = full ? 200 : 50, drop_dop_log2 = full ? 8 : 6, drop_shift = full ? 4 : 3;
  bench.run_group({ddm({"ddm_tx4_k8_stall", 2, 26, 0, 7, 4, stall_loops, stall_dop_log2, 4, 0, -1, 1000,
                        cfar0(0, 0, 1, 1, 1, 1, 0), cfar1(30, 4, 1024)},
                       3, 0)},
                  slower_consumer, true);
  bench.run_group({ddm({"ddm_tx4_k8_drop", 3, 27, 1, 7, 4, drop_loops, drop_dop_log2, drop_shift, 0, -1, 1000,
                        cfar0(0, 0, 1, 1, 1, 1, 1), cfar1(30, 4, 1024)},
                       3, 0)},
                  slower_consumer);

  // CFAR RAMs: 12 line banks, 23 band sums of the fold, 24 unfolded-line banks. Every cell of the flat
  // map is a candidate, so every word of the unfolded lines is read back.
  Case line_bank = {"nd64_tx1_cfar_line5_single_bit", 1, 34, 1, 7, 1, 40, 6, 3, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2),
                    cfar1(400, 4, 1024)};
  line_bank.ecc = 1;
  line_bank.ecc_ram = 12;
  line_bank.ecc_inst = 5;
  line_bank.ecc_after = 500;
  // in CI the fold and the absent instance take the smaller DDM frame of the limit case
  Case fold_sum = full ? ddm({"ddm_tx4_k8_cfar_fold_single_bit", 2, 35, 0, 7, 4, 100, 7, 3, 0, -1, 1000,
                              cfar0(1, 2, 3, 1, 2, 2), cfar1(500, 4, 1024)},
                             3, 1)
                       : ddm({"ddm_tx2_k4_cfar_fold_single_bit", 2, 35, 0, 7, 2, 64, 6, 3, 0, -1, 1000,
                              cfar0(1, 2, 3, 1, 2, 2), cfar1(500, 4, 1024)},
                             2, 1);
  fold_sum.ecc = 1;
  fold_sum.ecc_ram = 23;
  fold_sum.ecc_after = 2000;
  Case band_bank = ddm({"ddm_tx12_k16_cfar_band13_single_bit", 3, 36, 1, 8, 12, 128, 7, 0, 0, -1, 4000,
                        cfar0(0, 0, 1, 1, 1, 1), cfar1(200, 4, 1024)},
                       4, 3);
  band_bank.ecc = 1;
  band_bank.ecc_ram = 24;
  band_bank.ecc_inst = 13;
  band_bank.ecc_after = 20000;
  Case band_outside = full ? ddm({"ddm_tx4_k8_cfar_band16_not_taken", 0, 37, 1, 7, 4, 100, 7, 3, 0, -1, 1000,
                                  cfar0(1, 2, 3, 1, 2, 2), cfar1(500, 4, 1024)},
                                 3, 1)
                           : ddm({"ddm_tx2_k4_cfar_band16_not_taken", 0, 37, 1, 7, 2, 64, 6, 3, 0, -1, 1000,
                                  cfar0(1, 2, 3, 1, 2, 2), cfar1(500, 4, 1024)},
                                 2, 1);
  band_outside.ecc = 1;
  band_outside.ecc_ram = 24;
  band_outside.ecc_inst = 16;
  band_outside.ecc_unknown = true;
  bench.run_group({line_bank}, random_memory);
  bench.run_group({fold_sum}, random_memory);
  bench.run_group({band_bank}, random_memory);
  bench.run_group({band_outside}, random_memory);

  // the last case draws the same stimulus with or without these groups
  std::mt19937 saved = bench.random_state();
  same_cycle_groups(full);
  band_groups(full);
  bench.restore_random(saved);

  // an abort while candidates wait in the band search; it runs last because a job that follows an
  // abort at this point stops in prs_dfft (see the known issues)
  bench.run_group({ddm({"ddm_aborted", 1, 31, 1, 7, 4, 200, 8, 4, 0, 60000, 1000, cfar0(0, 0, 1, 1, 1, 1),
                        cfar1(30, 4, 1024)},
                       3, 0)},
                  slow_consumer);

  std::printf("dfft: %u checks, %d failures, %llu cycles\n", checks, failures, (unsigned long long)bench.cycles());
  prs_tb::write_coverage(Verilated::threadContextp());
  return failures ? 1 : 0;
}
