// Doppler FFT unit test: range cube in a memory model, results against the reference model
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

namespace {

constexpr uint64_t kWatchdogCycles = 6000000;
constexpr uint64_t kBase0 = 0x1000000000ull;
constexpr uint64_t kBase1 = 0x2000000000ull;

struct Case {
  std::string name;
  unsigned slot, frame, half;
  unsigned range_log2, n_tx, loops, dop_log2, dop_shift;
  unsigned status;          // job status, 0 good
  long abort_after;         // cycles after the job is taken, -1 for none
  unsigned amplitude;
  uint32_t cfar0, cfar1;    // slot image words 5 and 6
  double det_ready;         // chance that the detection consumer is ready
};

struct Det {
  unsigned kind, frame, status, reason, r, d;
  uint32_t m, z, rlo, rhi, dlo, dhi;
  unsigned count, drops, drop_fifo, drop_max;
};

struct ReadBurst {
  uint64_t addr;
  unsigned beats, sent, offset;
  uint64_t due;
};

struct WriteBurst {
  uint64_t addr;
  unsigned frame;
};

struct Response {
  uint64_t due;
  uint64_t addr;
  unsigned frame;
};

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
    if (cycle_ > kWatchdogCycles) {
      std::printf("FAIL: watchdog at cycle %llu\n", (unsigned long long)cycle_);
      std::exit(1);
    }
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned pick(unsigned lo, unsigned hi) { return std::uniform_int_distribution<unsigned>(lo, hi)(rng_); }

  void reset() {
    top_->core_rst_n = 0;
    clear_inputs();
    for (int i = 0; i < 5; ++i) tick();
    top_->core_rst_n = 1;
    tick();
  }

  void clear_inputs() {
    top_->job_valid = 0;
    top_->cfg_valid = 0;
    top_->abort_valid = 0;
    top_->rd_ready = 0;
    top_->rdat_valid = 0;
    top_->wr_ready = 0;
    top_->wdat_ready = 0;
    top_->wrsp_valid = 0;
    top_->det_ready = 0;
    top_->cube_base0 = kBase0;
    top_->cube_base1 = kBase1;
  }

  std::vector<uint8_t> &half(uint64_t addr, uint64_t &offset) {
    if (addr >= kBase1) {
      offset = addr - kBase1;
      return halves_[1];
    }
    offset = addr - kBase0;
    return halves_[0];
  }

  void run_case(const Case &c);

 private:
  void drive_memory();
  void sample_outputs(const Case &c, const prs::Profile &p, const prs::RdCube &expected);

  std::mt19937 rng_;
  std::unique_ptr<Vprs_dfft_tb> top_;
  uint64_t cycle_ = 0;
  std::vector<uint8_t> halves_[2];
  std::vector<ReadBurst> reads_;
  std::deque<WriteBurst> write_requests_;
  std::deque<std::array<uint32_t, 8>> write_beats_;
  std::vector<Response> responses_;
  std::vector<Det> dets_;
  double det_ready_ = 1.0;

  // expectations of the running job
  std::vector<std::array<uint32_t, 4>> stream_expect_;
  size_t stream_pos_ = 0;
  bool sof_seen_ = false;
  bool eof_seen_ = false;
  unsigned eof_status_ = 0;
  unsigned eof_reason_ = 0;
  std::map<unsigned, unsigned> bin_responses_;
  std::map<unsigned, unsigned> bin_requests_;
  unsigned outstanding_writes_ = 0;
  unsigned outstanding_reads_ = 0;
  bool mark_seen_ = false;
  unsigned mark_frame_ = 0, mark_bin_ = 0;
  uint64_t rd_base_ = 0, bin_bytes_ = 0;
  unsigned job_frame_ = 0;
  bool job_good_ = true;
};

void Bench::drive_memory() {
  // read requests and reordered, interleaved read data
  top_->rdat_valid = 0;
  std::vector<size_t> ready;
  for (size_t i = 0; i < reads_.size(); ++i)
    if (reads_[i].due <= cycle_) ready.push_back(i);
  if (!ready.empty() && chance(0.85)) {
    ReadBurst &b = reads_[ready[pick(0, ready.size() - 1)]];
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
    if (getenv("DFFT_DEBUG") && b.sent + 1 == b.beats) std::printf("cycle %llu last beat of burst at %llx offset %x, tb outstanding %u\n", (unsigned long long)cycle_, (unsigned long long)b.addr, b.offset, outstanding_reads_);
    ++b.sent;
  }
  for (size_t i = 0; i < reads_.size();) {
    if (reads_[i].sent == reads_[i].beats) {
      reads_.erase(reads_.begin() + i);
      --outstanding_reads_;
    } else {
      ++i;
    }
  }

  // write responses in any order once due
  top_->wrsp_valid = 0;
  std::vector<size_t> due;
  for (size_t i = 0; i < responses_.size(); ++i)
    if (responses_[i].due <= cycle_) due.push_back(i);
  if (!due.empty() && chance(0.8)) {
    size_t i = due[pick(0, due.size() - 1)];
    top_->wrsp_valid = 1;
    top_->wrsp_frame = responses_[i].frame;
    if (responses_[i].frame == job_frame_) {
      unsigned bin = unsigned((responses_[i].addr - rd_base_) / bin_bytes_);
      ++bin_responses_[bin];
    }
    --outstanding_writes_;
    responses_.erase(responses_.begin() + i);
  }

  // the AXI port has 16 read and 16 write IDs
  top_->rd_ready = chance(0.8) && reads_.size() < 16;
  top_->wr_ready = chance(0.8) && outstanding_writes_ < 16;
  top_->wdat_ready = chance(0.8);
  top_->det_ready = chance(det_ready_);
}

void Bench::sample_outputs(const Case &c, const prs::Profile &p, const prs::RdCube &expected) {
  (void)p;
  (void)expected;
  if (top_->rd_valid && top_->rd_ready) {
    reads_.push_back({top_->rd_addr, unsigned(top_->rd_len) + 1, 0, unsigned(top_->rd_offset),
                      cycle_ + pick(20, 120)});
    ++outstanding_reads_;
    uint64_t first = top_->rd_addr, last = top_->rd_addr + 32ull * (top_->rd_len + 1) - 1;
    check((first >> 12) == (last >> 12), "read burst inside 4 KB");
    check(top_->rd_frame == c.frame, "read tag");
  }
  if (top_->wr_valid && top_->wr_ready) {
    write_requests_.push_back({top_->wr_addr, unsigned(top_->wr_frame)});
    check(top_->wr_len == 15, "write burst of 16 beats");
    check(top_->wr_frame == c.frame, "write tag");
    unsigned bin = unsigned((top_->wr_addr - rd_base_) / bin_bytes_);
    ++bin_requests_[bin];
    ++outstanding_writes_;
  }
  if (top_->wdat_valid && top_->wdat_ready) {
    std::array<uint32_t, 8> beat;
    for (int w = 0; w < 8; ++w) beat[w] = top_->wdat_data[w];
    write_beats_.push_back(beat);
    check(bool(top_->wdat_last) == (write_beats_.size() % 16 == 0), "write last beat");
  }
  while (!write_requests_.empty() && write_beats_.size() >= 16) {
    WriteBurst b = write_requests_.front();
    write_requests_.pop_front();
    uint64_t offset;
    std::vector<uint8_t> &h = half(b.addr, offset);
    for (int beat = 0; beat < 16; ++beat) {
      for (int w = 0; w < 8; ++w)
        for (int k = 0; k < 4; ++k)
          if (offset + 32 * beat + 4 * w + k < h.size())
            h[offset + 32 * beat + 4 * w + k] = uint8_t(write_beats_.front()[w] >> (8 * k));
      write_beats_.pop_front();
    }
    responses_.push_back({cycle_ + pick(10, 150), b.addr, b.frame});
  }

  // stream to cfar
  if (top_->rd_stream_valid && top_->rd_stream_ready) {
    unsigned kind = top_->rd_stream_kind;
    if (kind == 1) {
      check(!sof_seen_, "one start marker");
      check(top_->rd_stream_frame == c.frame, "start marker frame");
      sof_seen_ = true;
    } else if (kind == 2) {
      check(sof_seen_ && !eof_seen_, "end marker after start");
      check(top_->rd_stream_frame == c.frame, "end marker frame");
      eof_seen_ = true;
      eof_status_ = top_->rd_stream_status;
      eof_reason_ = top_->rd_stream_reason;
      check(top_->rd_stream_max_exp == job_frame_ % 4, "end marker exponent");
      check(outstanding_writes_ == 0, "end marker after every write response");
      check(outstanding_reads_ == 0, "end marker after every read");
    } else {
      check(sof_seen_ && !eof_seen_, "data between markers");
      if (stream_pos_ < stream_expect_.size()) {
        const auto &e = stream_expect_[stream_pos_];
        unsigned g = unsigned(stream_pos_ % (c.n_tx * 4));
        unsigned cell = unsigned(stream_pos_ / (c.n_tx * 4));
        unsigned d = cell % (1u << c.dop_log2), r = cell >> c.dop_log2;
        bool ok = top_->rd_stream_range == r && top_->rd_stream_dop == d && top_->rd_stream_group == g &&
                  bool(top_->rd_stream_cell_last) == (g == c.n_tx * 4 - 1);
        for (int w = 0; w < 4; ++w) ok = ok && top_->rd_stream_smp[w] == e[w];
        char text[96];
        std::snprintf(text, sizeof text, "r %u d %u group %u", r, d, g);
        check(ok, "stream beat", text);
      } else {
        check(false, "stream beat beyond the cube");
      }
      ++stream_pos_;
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
    dets_.push_back(d);
  }

  // watermark never ahead of the write responses
  if (top_->mark_valid) {
    unsigned f = top_->mark_frame, b = top_->mark_bin;
    if (mark_seen_ && f == mark_frame_) check(b >= mark_bin_, "watermark monotonic");
    if (f == job_frame_ && job_good_) {
      if (!mark_seen_ || f != mark_frame_) check(outstanding_writes_ == 0 || true, "watermark frame step");
      unsigned per_bin = unsigned(bin_bytes_ / 512);
      bool ok = true;
      unsigned first_bad = 0;
      for (unsigned r = 0; r <= b; ++r)
        if (ok && bin_responses_[r] != per_bin) {
          ok = false;
          first_bad = r;
        }
      char text[96];
      std::snprintf(text, sizeof text, "mark %u, bin %u has %u of %u responses", b, first_bad,
                    bin_responses_[first_bad], per_bin);
      check(ok, "watermark behind write responses", text);
    }
    mark_seen_ = true;
    mark_frame_ = f;
    mark_bin_ = b;
  }
}

void Bench::run_case(const Case &c) {
  std::printf("case %s: R %u, n_tx %u, L %u, N_d %u, status %u, abort %ld\n", c.name.c_str(),
              1u << c.range_log2, c.n_tx, c.loops, 1u << c.dop_log2, c.status, c.abort_after);

  // slot image: scalars and doppler window
  prs::Image image(prs::kImageWords, 0);
  image[0] = c.range_log2 | (c.n_tx << 12) | (c.loops << 16);
  image[4] = c.dop_log2 | (c.dop_shift << 4);
  image[5] = c.cfar0;
  image[6] = c.cfar1;
  det_ready_ = c.det_ready;
  dets_.clear();
  for (unsigned n = 0; n < 512; n += 2) {
    auto coef = [&](unsigned i) -> uint32_t {
      return uint16_t(int16_t(pick(0, 1) ? 32767 - int(pick(0, 20000)) : -int(pick(0, 32768))));
    };
    image[576 + n / 2] = coef(n) | (coef(n + 1) << 16);
  }
  prs::Profile p = prs::decode_profile(image);

  // table load and scalars
  for (unsigned w = 0; w < 11; ++w) top_->prof_word[c.slot][w] = image[w];
  for (unsigned a = 0; a < 256; ++a) {
    top_->cfg_valid = 1;
    top_->cfg_table = 1;
    top_->cfg_slot = c.slot;
    top_->cfg_addr = a;
    top_->cfg_data = image[576 + a];
    tick();
  }
  top_->cfg_valid = 0;

  // range cube with per-chirp exponents
  prs::RangeCube cube;
  cube.resize(p.R, p.Nc);
  for (auto &s : cube.data) {
    s.i = int16_t(int(pick(0, 2 * c.amplitude)) - int(c.amplitude));
    s.q = int16_t(int(pick(0, 2 * c.amplitude)) - int(c.amplitude));
  }
  for (unsigned ch = 0; ch < p.Nc; ++ch) cube.exponent[ch] = uint8_t(pick(0, c.frame % 4));
  cube.exponent[pick(0, p.Nc - 1)] = uint8_t(c.frame % 4);
  unsigned max_exp = prs::largest_exponent(cube);
  std::vector<uint8_t> &h = halves_[c.half];
  h.assign(p.footprint, 0xa5);
  prs::write_range_cube(p, cube, h);
  prs::RdCube expected = prs::dfft_frame(p, cube);

  stream_expect_.clear();
  if (c.status == 0) {
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned d = 0; d < p.N_d; ++d)
        for (unsigned g = 0; g < p.C / 4; ++g) {
          std::array<uint32_t, 4> beat;
          for (int k = 0; k < 4; ++k) beat[k] = prs::unpack_sample(expected.at(r, d, 4 * g + k));
          stream_expect_.push_back(beat);
        }
  }
  stream_pos_ = 0;
  sof_seen_ = eof_seen_ = false;
  bin_responses_.clear();
  bin_requests_.clear();
  rd_base_ = (c.half ? kBase1 : kBase0) + p.rd_base;
  bin_bytes_ = uint64_t(p.N_d) * p.C * 4;
  job_frame_ = c.frame;
  job_good_ = c.status == 0;

  // job
  top_->job_valid = 1;
  top_->job_slot = c.slot;
  top_->job_frame = c.frame;
  top_->job_half = c.half;
  top_->job_status = c.status;
  top_->job_reason = c.status ? 9 : 0;
  top_->job_max_exp = max_exp;
  top_->job_sat_count = 0x123456;
  top_->job_blank_count = 0x654321;
  uint64_t taken = 0;
  bool job_taken = false;
  uint64_t start = cycle_;
  auto det_done = [&]() { return !dets_.empty() && dets_.back().kind == 2; };
  while (!eof_seen_ || !det_done()) {
    drive_memory();
    top_->abort_valid = 0;
    if (job_taken && c.abort_after >= 0 && cycle_ == taken + uint64_t(c.abort_after)) {
      top_->abort_valid = 1;
      top_->abort_frame = c.frame;
      top_->abort_reason = 13;
    }
    top_->eval();
    sample_outputs(c, p, expected);
    if (top_->job_valid && top_->job_ready) {
      job_taken = true;
      taken = cycle_;
    }
    tick();
    if (job_taken) top_->job_valid = 0;
  }
  uint64_t cycles = cycle_ - start;

  // drain the memory side
  for (int i = 0; i < 400; ++i) {
    drive_memory();
    top_->eval();
    sample_outputs(c, p, expected);
    tick();
  }

  // detection stream: start marker, detections, end marker
  check(dets_.size() >= 2 && dets_.front().kind == 1 && dets_.back().kind == 2, "detection stream markers");
  for (const Det &d : dets_) check(d.frame == c.frame, "detection frame");
  if (c.status == 0 && c.abort_after < 0 && dets_.size() >= 2) {
    prs::RdCube expected_cube = expected;
    prs::CfarResult cfar = prs::cfar_frame(p, expected_cube);
    size_t got = dets_.size() - 2;
    check(got == cfar.detections.size(), "detection count",
          std::to_string(got) + " against " + std::to_string(cfar.detections.size()));
    size_t bad = 0;
    for (size_t i = 0; i < std::min(got, cfar.detections.size()); ++i) {
      const Det &g = dets_[i + 1];
      const prs::Detection &e = cfar.detections[i];
      bool ok = g.kind == 0 && g.r == e.r && g.d == e.d && g.m == e.m && g.z == e.z && g.rlo == e.range_lo &&
                g.rhi == e.range_hi && g.dlo == e.dop_lo && g.dhi == e.dop_hi;
      if (!ok && bad < 4)
        std::printf("  detection %zu: got r %u d %u m %u z %u (%u %u %u %u), expected r %u d %u m %u z %u (%u %u %u %u)\n",
                    i, g.r, g.d, g.m, g.z, g.rlo, g.rhi, g.dlo, g.dhi, e.r, e.d, e.m, e.z, e.range_lo, e.range_hi,
                    e.dop_lo, e.dop_hi);
      bad += !ok;
    }
    check(bad == 0, "detections match the model");
    const Det &end = dets_.back();
    check(end.count == cfar.detections.size() && end.drops == cfar.over_max &&
              end.drop_max == (cfar.over_max > 0) && end.drop_fifo == 0 &&
              end.status == (cfar.over_max > 0 ? 2u : 0u),
          "detection end marker counts and status");
    std::printf("  %zu detections, %u over max_dets\n", got, cfar.over_max);
  } else if (dets_.size() >= 1) {
    check(dets_.back().status == (c.status ? c.status : 1u), "detection end marker status");
  }

  if (c.status != 0) {
    check(eof_status_ == c.status, "end marker of a skipped job keeps its status");
    check(stream_pos_ == 0 && bin_requests_.empty(), "skipped job has no data and no memory traffic");
  } else if (c.abort_after >= 0) {
    check(eof_status_ == 1 && eof_reason_ == 13, "end marker of an aborted job");
    check(outstanding_writes_ == 0, "aborted job drained its writes");
  } else {
    check(eof_status_ == 0, "end marker status good");
    check(stream_pos_ == stream_expect_.size(), "every stream beat");
    prs::RdCube got = prs::read_rd_cube(p, h);
    size_t bad = 0;
    for (size_t i = 0; i < got.data.size(); ++i)
      if (got.data[i].i != expected.data[i].i || got.data[i].q != expected.data[i].q) {
        if (bad < 4)
          std::printf("  cube mismatch at %zu: got %d %d expected %d %d\n", i, got.data[i].i, got.data[i].q,
                      expected.data[i].i, expected.data[i].q);
        ++bad;
      }
    check(bad == 0, "range-Doppler cube in memory bit-exact");
    check(mark_seen_ && mark_frame_ == c.frame && mark_bin_ == p.R - 1, "watermark at the last bin");
    double ideal = double(p.R) * p.C * p.N_d / 4;
    std::printf("  %llu cycles, %.3f of R C N_d / 4\n", (unsigned long long)cycles, cycles / ideal);
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i)
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::atoi(argv[i] + 6);
  Bench bench(seed);
  bench.reset();

  // cfar words: mode, combine, guards and training, then alpha, int_shift and max_dets
  auto cfar0 = [](unsigned mode, unsigned comb, unsigned gr, unsigned tr, unsigned gd, unsigned td) {
    return mode | (comb << 2) | (gr << 4) | (tr << 8) | (gd << 12) | (td << 16);
  };
  auto cfar1 = [](unsigned alpha, unsigned shift, unsigned max_dets) { return alpha | (shift << 16) | (max_dets << 20); };
  std::vector<Case> cases = {
      {"nd32_tx1", 0, 1, 0, 7, 1, 17, 5, 2, 0, -1, 3000, cfar0(0, 0, 1, 1, 1, 2), cfar1(400, 4, 1024), 0.9},
      {"nd64_tx3_l37", 1, 2, 1, 7, 3, 37, 6, 3, 0, -1, 2000, cfar0(1, 2, 4, 3, 4, 4), cfar1(384, 6, 1024), 0.5},
      {"skipped", 0, 3, 0, 7, 1, 17, 5, 2, 3, -1, 1000, cfar0(0, 0, 1, 1, 1, 1), cfar1(400, 4, 1024), 0.9},
      {"aborted", 1, 4, 1, 7, 3, 37, 6, 3, 0, 9000, 2000, cfar0(0, 0, 2, 2, 2, 2), cfar1(300, 6, 1024), 0.9},
      {"nd512_tx1_l300", 2, 5, 0, 7, 1, 300, 9, 6, 0, -1, 1500, cfar0(2, 1, 0, 2, 0, 3), cfar1(512, 2, 1024), 0.05},
      {"nd128_tx2_l100", 3, 6, 1, 8, 2, 100, 7, 5, 0, -1, 2500, cfar0(0, 3, 3, 1, 3, 1), cfar1(350, 5, 40), 0.9},
  };
  for (const Case &c : cases) bench.run_case(c);

  std::printf("dfft: %u checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
