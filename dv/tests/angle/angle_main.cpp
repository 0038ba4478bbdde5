#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vprs_angle_tb.h"
#include "prs_model.h"
#include "verilated.h"
#include "../../tb/prs_coverage.h"

namespace {

constexpr int kKindData = 0;
constexpr int kKindSof = 1;
constexpr int kKindEof = 2;
constexpr uint64_t kWatchdogCycles = 400000;
constexpr unsigned kRingSize = 64;
constexpr uint64_t kRingBase = 0x200000F00ull;   // eight records before a 4 KB boundary
constexpr uint64_t kCubeBase[2] = {0x100000000ull, 0x140000000ull};
constexpr unsigned kReasonEccData = 11;
constexpr unsigned kReasonAxiResp = 13;
constexpr unsigned kReasonChirpEnd = 3;
constexpr unsigned kReasonSteerCrc = 14;
constexpr unsigned kReasonWatchdog = 15;
constexpr unsigned kReasonNoHalf = 9;
constexpr unsigned kReasonRingFull = 27;
constexpr unsigned kReasonNoRecord = 28;
constexpr unsigned kTableCal = 2;
constexpr unsigned kTableBand = 4;
constexpr unsigned kRamCal = 3;
constexpr unsigned kRamVec = 14;
constexpr unsigned kRamStr = 21;
constexpr unsigned kRamDsc = 22;

std::unique_ptr<Vprs_angle_tb> dut;
uint64_t cycle = 0;
int failures = 0;
int checks = 0;
std::mt19937 rng(1);

// sizes of the unit under test; profiles keep to its beam count, and fewer lanes take longer
unsigned mac_lanes = 32;
unsigned max_beams = 256;
uint64_t watchdog_cycles = kWatchdogCycles;

void check(bool ok, const std::string &what) {
  ++checks;
  if (!ok) {
    ++failures;
    if (failures <= 40) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  }
}

unsigned uniform(unsigned lo, unsigned hi) { return std::uniform_int_distribution<unsigned>(lo, hi)(rng); }
bool chance(unsigned percent) { return uniform(0, 99) < percent; }

// memory model, 32-byte beats
using Beat = std::array<uint32_t, 8>;
std::unordered_map<uint64_t, Beat> memory;
std::unordered_map<uint64_t, bool> written;

void put_word(uint64_t addr, uint32_t word) {
  memory[addr & ~31ull][(addr >> 2) & 7] = word;
  written[addr & ~31ull] = true;
}

// slot profiles
struct Slot {
  prs::Profile profile;
  std::vector<uint32_t> steer;
  unsigned beam_shift = 0;
  bool corrupt = false;
};
Slot slots[4];

// bands_log2 above 0 selects DDM, with the transmitters on distinct random bands
prs::Profile make_profile(unsigned range_log2, unsigned n_tx, unsigned loops, unsigned dop_log2, unsigned n_az,
                          unsigned n_el, unsigned beam_shift, uint64_t steer_base, unsigned bands_log2 = 0) {
  prs::Image image(prs::kImageWords, 0);
  const unsigned mimo = bands_log2 > 0 ? 1 : 0;
  image[0] = range_log2 | (mimo << 8) | (n_tx << 12) | (loops << 16);
  image[4] = dop_log2 | (bands_log2 << 8);
  if (mimo) {
    std::vector<unsigned> bands(1u << bands_log2);
    for (unsigned k = 0; k < bands.size(); ++k) bands[k] = k;
    std::shuffle(bands.begin(), bands.end(), rng);
    const unsigned width = (1u << dop_log2) >> bands_log2;
    for (unsigned t = 0; t < n_tx; ++t) image[1040 + t] = bands[t] * width;
  }
  while (n_az * n_el > max_beams) {
    if (n_el > 1)
      n_el /= 2;
    else
      n_az /= 2;
  }
  image[7] = n_az | (n_el << 16) | (beam_shift << 28);
  image[8] = uint32_t(steer_base);
  image[9] = uint32_t(steer_base >> 32);
  for (unsigned v = 0; v < 192; ++v) {
    int gi = int(uniform(0, 40000)) - 20000;
    int gq = int(uniform(0, 40000)) - 20000;
    if (v % 37 == 5) gi = 32767;   // large gains reach saturation
    image[832 + v] = (uint32_t(uint16_t(gi))) | (uint32_t(uint16_t(gq)) << 16);
  }
  return prs::decode_profile(image);
}

// read ports with reordering and interleaving
struct ReadBurst {
  uint64_t addr = 0;
  unsigned beats = 0;
  unsigned offset = 0;
  unsigned next = 0;
  uint64_t ready_at = 0;
  unsigned frame = 0;
};

struct ReadPort {
  std::vector<ReadBurst> bursts;
  unsigned requests = 0;
  unsigned beats = 0;
  bool req_ready = false;
  bool data_valid = false;
  Beat data{};
  unsigned data_offset = 0;
  bool data_last = false;
  size_t data_burst = 0;
};
ReadPort gather_port;
ReadPort steer_port;

void read_port_drive(ReadPort &port) {
  port.req_ready = port.bursts.size() < 16 && chance(80);
  port.data_valid = false;
  std::vector<size_t> ready;
  for (size_t k = 0; k < port.bursts.size(); ++k)
    if (port.bursts[k].ready_at <= cycle) ready.push_back(k);
  if (ready.empty() || !chance(80)) return;
  port.data_burst = ready[uniform(0, unsigned(ready.size()) - 1)];
  ReadBurst &b = port.bursts[port.data_burst];
  uint64_t addr = b.addr + uint64_t(b.next) * 32;
  check(written.count(addr) != 0, "read of unwritten memory at " + std::to_string(addr));
  port.data = memory[addr];
  port.data_offset = (b.offset + b.next) & 0xFFFF;
  port.data_last = b.next + 1 == b.beats;
  port.data_valid = true;
}

void read_port_after(ReadPort &port) {
  if (!port.data_valid) return;
  ReadBurst &b = port.bursts[port.data_burst];
  ++b.next;
  ++port.beats;
  if (b.next == b.beats) port.bursts.erase(port.bursts.begin() + long(port.data_burst));
}

void read_request(ReadPort &port, uint64_t addr, unsigned len, unsigned offset, unsigned frame, const char *name) {
  ReadBurst b;
  b.addr = addr;
  b.beats = len + 1;
  b.offset = offset;
  b.ready_at = cycle + uniform(20, 250);
  b.frame = frame;
  check((addr & 31) == 0, std::string(name) + " burst address not beat aligned");
  check((addr & 0xFFF) + uint64_t(b.beats) * 32 <= 4096, std::string(name) + " burst crosses 4 KB");
  port.bursts.push_back(b);
  ++port.requests;
}

// ring write port
struct WriteBurst {
  uint64_t addr = 0;
  unsigned beats = 0;
  unsigned tag = 0;
};
std::deque<WriteBurst> write_requests;
std::deque<std::pair<Beat, bool>> write_beats;
std::deque<std::pair<uint64_t, unsigned>> write_responses;
std::map<uint32_t, prs::Record> ring_rtl;
std::map<unsigned, unsigned> frame_record_writes;   // frame record writes by frame number
unsigned write_bursts = 0;

void write_match() {
  while (!write_requests.empty() && write_beats.size() >= write_requests.front().beats) {
    WriteBurst w = write_requests.front();
    write_requests.pop_front();
    check((w.addr & 0xFFF) + uint64_t(w.beats) * 32 <= 4096, "ring burst crosses 4 KB");
    check(w.addr >= kRingBase && w.addr + uint64_t(w.beats) * 32 <= kRingBase + kRingSize * 32,
          "ring burst leaves the ring");
    for (unsigned k = 0; k < w.beats; ++k) {
      auto beat = write_beats.front();
      write_beats.pop_front();
      check(beat.second == (k + 1 == w.beats), "ring burst last flag");
      uint32_t index = uint32_t((w.addr - kRingBase) / 32) + k;
      prs::Record rec;
      for (unsigned j = 0; j < 8; ++j) rec[j] = beat.first[j];
      ring_rtl[index] = rec;
      if ((rec[0] & 0xFF) == 0xF1) ++frame_record_writes[rec[0] >> 16];
    }
    write_responses.emplace_back(cycle + uniform(10, 200), w.tag);
    ++write_bursts;
  }
}

// frames
struct DetIn {
  unsigned r = 0, d = 0;
  prs::Detection det;
};

struct Frame {
  uint16_t frame = 0;
  unsigned slot = 0;
  bool dropped = false;
  unsigned eof_status = prs::kGood;
  unsigned eof_reason = 0;
  unsigned drop_count = 0;
  bool drop_fifo = false, drop_max = false;
  unsigned sat = 0, blank = 0, max_exp = 0;
  std::vector<prs::Detection> dets;
  unsigned mark_step = 3;
  bool wait_before = true;
  int keep_unread = -1;             // host tail setting before the frame
  int abort_after = -1;             // seq abort cycles after the first detection
  bool expect_crc_abort = false;
  bool full_scale = false;          // cube samples at full scale saturate the beams
  bool race_close = false;          // offer detections only as a partial batch closes
  bool fast = false;                // TDM targets at the largest Doppler bins
  unsigned sensitive = 0;           // detections whose uncompensated beam result differs
  int post_abort_after = -1;        // seq abort cycles after the first beam reaches prs_post
  bool post_abort_at_eof = false;   // seq abort three cycles after the end marker reaches prs_post
  bool write_error = false;         // the first ring write response of the frame is an error
  bool abort_before_post = false;   // seq abort after prs_angle takes the end marker, before prs_post sees the start marker
  bool late_abort = false;          // aborted after prs_angle passed its end marker
  int half = -1;                    // cube half, the parity of the frame number unless given
  int early_abort_after = -1;       // seq abort this many cycles after the first detection of the
  unsigned early_abort_of = 0;      // frame this many places earlier, before this frame is queued
  unsigned early_reason = 0;
  int offer_abort_after = -1;       // seq abort this many cycles after the start marker is offered
  bool offer_abort_done = false;
  int hold_link = -1;               // the link to prs_post is held this many cycles from the queueing
  int release_after = -1;           // its half is released this many cycles after its abort is broadcast
  int injection = -1;               // ecc injection armed as the frame is queued
  int take_after = -1;              // takes its half this many cycles after the first detection of the
                                    // frame early_abort_of places earlier, before it is queued
  int next_sof_abort = -1;          // seq abort this many cycles after the next frame's start marker is taken
  bool half_taken = false;
  // expectations
  std::vector<prs::BeamResult> beams;
  std::vector<prs::Record> records;
  bool aborted = false;
  unsigned abort_reason = 0;
  // progress
  bool started = false;
  bool closed = false;
  unsigned beams_seen = 0;
  bool sof_seen = false, eof_seen = false;
  uint64_t first_det_cycle = 0;
  bool first_det = false;
  bool ring_full_logged = false;
};
std::vector<Frame> frames;
prs::Ring ring_model(kRingSize);

struct Item {
  int kind = kKindData;
  size_t frame_index = 0;
  size_t det_index = 0;
  uint64_t not_before = 0;
};
std::deque<Item> items;
bool det_presenting = false;

// watermark
unsigned mark_frame = 0;
unsigned mark_bin = 0;
unsigned mark_step = 3;
uint64_t mark_next = 0;
bool mark_valid = false;
unsigned mark_limit = 0;

// batch occupancy of the engine beyond beams x C cycles
bool engine_was_busy = false;
uint64_t engine_start = 0;
unsigned engine_slot = 0;
uint64_t overhead_max = 0;
unsigned batches = 0;

// gather time of a batch, from its first read request to its handover, per MIMO mode
bool gather_running = false;
uint64_t gather_start = 0;
unsigned gather_mode = 0;
uint64_t gather_max[2] = {0, 0};

// scheduled seq aborts, and releases of the halves of aborted frames
std::deque<std::pair<uint64_t, std::pair<unsigned, unsigned>>> aborts;
std::deque<std::pair<uint64_t, unsigned>> releases;
std::deque<std::pair<uint64_t, unsigned>> takes;

// cube halves as the sequencer exports them: a frame takes its half when it is queued, or when its
// abort before that is broadcast; the half is marked with the broadcast
struct Half {
  bool owned = false;
  unsigned frame = 0;
  bool aborted = false;
  unsigned reason = 0;
};
Half halves[2];

Frame *frame_by_number(unsigned number) {
  for (Frame &f : frames)
    if (f.frame == number) return &f;
  return nullptr;
}

unsigned half_of(const Frame &f) { return f.half >= 0 ? unsigned(f.half) : (f.frame & 1u); }

// a frame takes its half once, at its start
void take_half(Frame &f) {
  if (f.dropped || f.half_taken) return;
  f.half_taken = true;
  Half &h = halves[half_of(f)];
  h = Half();
  h.owned = true;
  h.frame = f.frame;
}

void mark_half(unsigned frame, unsigned reason) {
  for (Half &h : halves)
    if (h.owned && h.frame == frame && !h.aborted) {
      h.aborted = true;
      h.reason = reason;
    }
}

uint32_t to_model_tail(uint32_t ptr) { return (ptr % kRingSize) | (ptr >= kRingSize ? 0x80000000u : 0); }

uint32_t ring_tail_rtl = 0;

void set_unread(unsigned keep) {
  uint32_t head_reg = ring_model.head_register();
  uint32_t head_ptr = (head_reg & 0xFFFFF) + ((head_reg & 0x80000000u) ? kRingSize : 0);
  uint32_t tail_ptr = (head_ptr + 2 * kRingSize - keep) % (2 * kRingSize);
  ring_model.set_tail_register(to_model_tail(tail_ptr));
  ring_tail_rtl = (tail_ptr % kRingSize) | (tail_ptr >= kRingSize ? (1u << 20) : 0);
}

void prepare_frame(Frame &f) {
  if (f.dropped) return;
  const Slot &s = slots[f.slot];
  const prs::Profile &p = s.profile;
  const uint64_t half = kCubeBase[f.frame & 1];
  const int amplitude = f.full_scale ? 32767 : int(uniform(500, 6000));
  prs::RdCube cube;
  cube.resize(p.R, p.N_d, p.C);
  std::set<std::pair<unsigned, unsigned>> filled;
  auto fill = [&](unsigned r, unsigned d, bool silent) {
    if (!filled.insert({r, d}).second) return;
    for (unsigned v = 0; v < p.C; ++v) {
      prs::Sample &x = cube.at(r, d, v);
      x.i = silent ? 0 : int16_t(int(uniform(0, 2 * amplitude)) - amplitude);
      x.q = silent ? 0 : int16_t(int(uniform(0, 2 * amplitude)) - amplitude);
      if (uniform(0, 999) == 0) x.i = -32768;
      put_word(half + prs::rd_cube_offset(p, r, d, v), prs::unpack_sample(x));
    }
  };
  unsigned index = 0;
  for (const prs::Detection &det : f.dets) {
    // an all-zero cell ties every beam, so the lowest beam must win
    const bool silent = (index++ % 7) == 3;
    if (p.mimo == 1) {
      for (unsigned t = 0; t < p.n_tx; ++t) fill(det.r, (det.d + p.band_shift[t]) % p.N_d, silent);
    } else {
      fill(det.r, det.d, silent);
    }
  }
  if (s.corrupt || f.abort_after >= 0) return;
  for (const prs::Detection &det : f.dets) {
    prs::BeamResult beam = prs::beamform_cell(p, cube, det.r, det.d, s.steer);
    f.beams.push_back(beam);
    f.records.push_back(prs::detection_record(f.frame, det, beam));
    if (p.mimo == 0) {
      // the same cell without the phase compensation
      std::vector<prs::Sample> raw(p.V);
      for (unsigned v = 0; v < p.V; ++v) raw[v] = cube.at(det.r, det.d, v);
      prs::BeamResult plain = prs::beamform(p, raw, s.steer);
      if (plain.beam != beam.beam || plain.power != beam.power ||
          prs::unpack_sample(plain.peak) != prs::unpack_sample(beam.peak))
        ++f.sensitive;
    }
  }
}

// ecc injections into prs_angle, armed when their frame is queued and dropped once stored. A vector,
// steering or descriptor error shows only in the batches of its frame; a calibration error stays in
// its table, so its events may name any later frame.
struct Injection {
  unsigned ram = 0;
  unsigned inst = 0;
  bool double_bit = false;
  bool present = true;
  bool any_frame = false;
  unsigned frame = 0;
  bool armed = false;
  unsigned done = 0;
  unsigned corr = 0;
  unsigned uncorr = 0;
  int addr = -1;
  int expect_addr = -1;
};
std::vector<Injection> injections;
int armed_injection = -1;

void angle_ecc_events() {
  if (dut->angle_inj_done) {
    bool expected = armed_injection >= 0 && injections[armed_injection].present;
    check(expected, "injection done without an armed injection of an instance that exists");
    if (expected) {
      ++injections[armed_injection].done;
      injections[armed_injection].armed = false;
      armed_injection = -1;
    }
  }
  if (!dut->angle_ecc_corr && !dut->angle_ecc_uncorr) return;
  const unsigned frame = dut->angle_ecc_tag & 0xFFFF;
  Injection *source = nullptr;
  for (Injection &inj : injections)
    if (inj.done > 0 && inj.ram == dut->angle_ecc_ram && inj.inst == dut->angle_ecc_inst &&
        (inj.any_frame || inj.frame == frame))
      source = &inj;
  char what[160];
  std::snprintf(what, sizeof what, "ecc event of ram %u instance %u address %u frame %u", unsigned(dut->angle_ecc_ram),
                unsigned(dut->angle_ecc_inst), unsigned(dut->angle_ecc_addr), frame);
  check(source != nullptr, std::string("unexpected ") + what);
  if (source == nullptr) return;
  check(source->addr < 0 || unsigned(source->addr) == dut->angle_ecc_addr, std::string("address of ") + what);
  check(source->expect_addr < 0 || unsigned(source->expect_addr) == dut->angle_ecc_addr,
        std::string("table address of ") + what);
  source->addr = int(dut->angle_ecc_addr);
  check(dut->angle_ecc_uncorr == source->double_bit && dut->angle_ecc_corr != source->double_bit,
        std::string("kind of ") + what);
  if (dut->angle_ecc_uncorr) {
    ++source->uncorr;
    // the sequencer aborts the frame of an uncorrectable read
    Frame *f = frame_by_number(frame);
    if (f != nullptr && !f->aborted) {
      f->aborted = true;
      f->abort_reason = kReasonEccData;
      aborts.push_back({cycle + 2, {f->frame, kReasonEccData}});
    }
  } else {
    ++source->corr;
  }
}

void drive_injection() {
  const bool on = armed_injection >= 0 && injections[armed_injection].armed;
  dut->inj_arm = on;
  if (!on) return;
  const Injection &inj = injections[armed_injection];
  dut->inj_ram = inj.ram;
  dut->inj_inst = inj.inst;
  dut->inj_double = inj.double_bit;
}

uint64_t link_hold_until = 0;

void queue_frame(size_t index) {
  Frame &f = frames[index];
  f.started = true;
  if (f.injection >= 0) {
    Injection &inj = injections[size_t(f.injection)];
    inj.frame = f.frame;
    inj.armed = true;
    armed_injection = f.injection;
  }
  take_half(f);
  if (f.abort_before_post) link_hold_until = cycle + 3000;
  if (f.hold_link >= 0) link_hold_until = cycle + uint64_t(f.hold_link);
  // the cube is written only now, because frames two apart share a half
  prepare_frame(f);
  if (f.keep_unread >= 0) set_unread(unsigned(f.keep_unread));
  // the sequencer owns the half long before the start marker arrives, so the half state settles first
  items.push_back({kKindSof, index, 0, cycle + 4});
  for (size_t k = 0; k < f.dets.size(); ++k) items.push_back({kKindData, index, k});
  items.push_back({kKindEof, index, 0});
  mark_valid = true;
  mark_frame = f.frame;
  mark_bin = 0;
  mark_step = f.mark_step;
  mark_next = cycle + mark_step;
  mark_limit = f.dropped ? 0 : (slots[f.slot].profile.R - 1);
}

void drive_item() {
  if (!det_presenting) {
    bool hold = false;
    if (!items.empty() && items.front().kind == kKindData && frames[items.front().frame_index].race_close)
      hold = !dut->close_window && !dut->batch_empty;
    if (!items.empty() && items.front().not_before > cycle) hold = true;
    if (items.empty() || hold || !chance(70)) {
      dut->det_valid = 0;
      return;
    }
    det_presenting = true;
  }
  const Item &it = items.front();
  const Frame &f = frames[it.frame_index];
  dut->det_valid = 1;
  dut->det_kind = it.kind;
  dut->det_slot = f.slot;
  dut->det_frame = f.frame;
  dut->det_half = half_of(f);
  dut->det_status = it.kind == kKindEof ? f.eof_status : 0;
  dut->det_reason = it.kind == kKindEof ? f.eof_reason : 0;
  dut->det_drop_count = it.kind == kKindEof ? f.drop_count : 0;
  dut->det_drop_fifo = it.kind == kKindEof && f.drop_fifo;
  dut->det_drop_max = it.kind == kKindEof && f.drop_max;
  dut->det_max_exp = it.kind == kKindEof ? f.max_exp : 0;
  dut->det_sat = it.kind == kKindEof ? f.sat : 0;
  dut->det_blank = it.kind == kKindEof ? f.blank : 0;
  if (it.kind == kKindData) {
    const prs::Detection &d = f.dets[it.det_index];
    dut->det_range = d.r;
    dut->det_dop = d.d;
    dut->det_band_shift = d.band_shift;
    dut->det_power = d.m;
    dut->det_noise = d.z;
    dut->det_range_lo = d.range_lo;
    dut->det_range_hi = d.range_hi;
    dut->det_dop_lo = d.dop_lo;
    dut->det_dop_hi = d.dop_hi;
  } else {
    dut->det_range = 0;
    dut->det_dop = 0;
    dut->det_band_shift = 0;
    dut->det_power = dut->det_noise = 0;
    dut->det_range_lo = dut->det_range_hi = dut->det_dop_lo = dut->det_dop_hi = 0;
  }
}

// expected ring outcome of a closed frame
struct Expected {
  bool recorded = false;
  unsigned status = 0;
  unsigned det_count = 0;
  unsigned drop_count = 0;
  std::vector<std::pair<uint32_t, prs::Record>> writes;
};

Expected expect_close(const Frame &f) {
  Expected e;
  prs::FrameSummary summary;
  std::vector<prs::Record> records;
  if (f.dropped) {
    summary = prs::closed_frame(f.frame, f.slot, prs::kDropped, kReasonNoHalf);
  } else if (f.aborted) {
    summary = prs::closed_frame(f.frame, f.slot, prs::kAborted, f.abort_reason);
  } else {
    summary.frame = f.frame;
    summary.slot = f.slot;
    summary.status = f.eof_status;
    summary.reason = f.eof_reason;
    summary.dropped = f.drop_count;
    summary.fifo_overflow = f.drop_fifo;
    summary.over_max = f.drop_max;
    summary.full_scale = f.sat;
    summary.blanked = f.blank;
    summary.max_exponent = f.max_exp;
    records = f.records;
  }
  prs::Ring::Outcome outcome = ring_model.write_frame(summary, records);
  e.recorded = outcome.recorded;
  e.writes = outcome.writes;
  if (outcome.recorded) {
    const prs::Record &frec = outcome.writes.back().second;
    e.status = (frec[0] >> 8) & 3;
    e.det_count = (frec[1] >> 16) & 0x7FF;
    e.drop_count = frec[2] & 0xFFFF;
  }
  return e;
}

void on_close() {
  unsigned frame = dut->close_tag & 0xFFFF;
  Frame *f = frame_by_number(frame);
  check(f != nullptr, "close of an unknown frame " + std::to_string(frame));
  if (f == nullptr) return;
  check(!f->closed, "second close of frame " + std::to_string(frame));
  f->closed = true;
  Expected e = expect_close(*f);
  char buf[200];
  std::snprintf(buf, sizeof buf, "frame %u closed: recorded %u det %u drop %u status %u head %06x", frame,
                unsigned(dut->close_recorded), unsigned(dut->close_det_count), unsigned(dut->close_drop_count),
                unsigned(dut->close_status), unsigned(dut->head));
  std::printf("%s\n", buf);
  check(((dut->close_tag >> 16) & 3) == f->slot, "close slot of frame " + std::to_string(frame));
  check(bool(dut->close_recorded) == e.recorded, "close recorded flag of frame " + std::to_string(frame));
  if (e.recorded) {
    check(dut->close_status == e.status, "close status of frame " + std::to_string(frame));
    check(dut->close_det_count == e.det_count, "close detection count of frame " + std::to_string(frame));
    check(dut->close_drop_count == e.drop_count, "close drop count of frame " + std::to_string(frame));
  }
  uint32_t head_reg = ring_model.head_register();
  uint32_t head_rtl = (head_reg & 0xFFFFF) | ((head_reg >> 31) << 20);
  check(dut->head == head_rtl, "head after frame " + std::to_string(frame));
  for (const auto &w : e.writes) {
    auto it = ring_rtl.find(w.first);
    bool same = it != ring_rtl.end() && it->second == w.second;
    if (!same && failures < 40) {
      std::printf("  record %u expected:", w.first);
      for (uint32_t word : w.second) std::printf(" %08x", word);
      std::printf("\n  record %u seen:    ", w.first);
      if (it != ring_rtl.end())
        for (uint32_t word : it->second) std::printf(" %08x", word);
      std::printf("\n");
    }
    check(same, "ring record " + std::to_string(w.first) + " of frame " + std::to_string(frame));
  }
  if (!f->aborted && !f->dropped)
    check(f->beams_seen == f->beams.size(), "beam count of frame " + std::to_string(frame));
  // a frame record written as good before a late abort is written again with status aborted
  if (e.recorded)
    check(f->write_error ? (frame_record_writes[frame] == 1 || frame_record_writes[frame] == 2)
                         : frame_record_writes[frame] == (f->post_abort_at_eof ? 2u : 1u),
          "frame record of frame " + std::to_string(frame) + " written " + std::to_string(frame_record_writes[frame]) +
              " times");
  check(f->sof_seen && f->eof_seen, "markers of frame " + std::to_string(frame));
}

void on_beam() {
  unsigned frame = dut->beam_frame;
  Frame *f = frame_by_number(frame);
  check(f != nullptr, "beam of unknown frame");
  if (f == nullptr) return;
  if (dut->beam_kind == kKindSof) {
    check(!f->sof_seen, "second start marker");
    f->sof_seen = true;
    return;
  }
  if (dut->beam_kind == kKindEof) {
    f->eof_seen = true;
    unsigned status = dut->beam_status;
    if (f->post_abort_at_eof && !f->aborted) {
      aborts.push_back({cycle + 3, {f->frame, kReasonEccData}});
      f->aborted = true;
      f->late_abort = true;
      f->abort_reason = kReasonEccData;
      check(status == f->eof_status, "end marker status of frame " + std::to_string(frame));
      return;
    }
    if (f->aborted && !f->late_abort) {
      check(status == prs::kAborted, "end marker of aborted frame " + std::to_string(frame));
      check(dut->beam_reason == f->abort_reason, "end marker reason of frame " + std::to_string(frame));
    } else if (f->late_abort) {
      check(status == f->eof_status || (status == prs::kAborted && dut->beam_reason == f->abort_reason),
            "end marker status of frame " + std::to_string(frame) + " aborted late");
    } else {
      check(status == f->eof_status, "end marker status of frame " + std::to_string(frame));
    }
    return;
  }
  check(f->sof_seen && !f->eof_seen, "detection outside its frame markers");
  check(f->early_abort_after < 0 && f->offer_abort_after < 0,
        "no beam of frame " + std::to_string(frame) + ", aborted before its start marker was taken");
  if (f->post_abort_after >= 0 && !f->aborted) {
    aborts.push_back({cycle + unsigned(f->post_abort_after), {f->frame, kReasonEccData}});
    f->aborted = true;
    f->late_abort = true;
    f->abort_reason = kReasonEccData;
    return;
  }
  if (f->aborted || f->expect_crc_abort || f->abort_after >= 0) {
    check(!f->expect_crc_abort, "beam of a batch with a bad steering matrix");
    return;
  }
  if (f->beams_seen >= f->beams.size()) {
    check(false, "extra beam in frame " + std::to_string(frame));
    return;
  }
  const prs::BeamResult &b = f->beams[f->beams_seen];
  const prs::Detection &d = f->dets[f->beams_seen];
  ++f->beams_seen;
  std::string where = " of frame " + std::to_string(frame) + " detection " + std::to_string(f->beams_seen - 1);
  check(dut->beam_range == d.r && dut->beam_dop == d.d, "beam cell order" + where);
  check(dut->beam_az == b.az && dut->beam_el == b.el, "peak beam index" + where);
  check(dut->beam_peak == prs::unpack_sample(b.peak), "peak beam value" + where);
  check(dut->beam_power == uint32_t(b.power), "peak beam power" + where);
  check(dut->beam_nb[0] == uint32_t(b.az_lo) && dut->beam_nb[1] == uint32_t(b.az_hi) &&
            dut->beam_nb[2] == uint32_t(b.el_lo) && dut->beam_nb[3] == uint32_t(b.el_hi),
        "neighbour powers" + where);
}

void tick() {
  // inputs for this cycle
  drive_item();
  read_port_drive(gather_port);
  read_port_drive(steer_port);
  dut->g_req_ready = gather_port.req_ready;
  dut->s_req_ready = steer_port.req_ready;
  dut->g_dat_valid = gather_port.data_valid;
  dut->s_dat_valid = steer_port.data_valid;
  for (unsigned k = 0; k < 8; ++k) {
    dut->g_dat_data[k] = gather_port.data[k];
    dut->s_dat_data[k] = steer_port.data[k];
  }
  dut->g_dat_offset = gather_port.data_offset;
  dut->s_dat_offset = steer_port.data_offset;
  dut->g_dat_last = gather_port.data_last;
  dut->s_dat_last = steer_port.data_last;
  dut->w_req_ready = chance(75);
  dut->w_dat_ready = chance(75);
  dut->w_rsp_valid = 0;
  dut->w_rsp_err = 0;
  if (!write_responses.empty() && write_responses.front().first <= cycle && chance(80)) {
    dut->w_rsp_valid = 1;
    dut->w_rsp_tag = write_responses.front().second;
    Frame *f = frame_by_number(dut->w_rsp_tag & 0xFFFF);
    if (f != nullptr && f->write_error && !f->aborted) {
      dut->w_rsp_err = 1;
      f->aborted = true;
      f->late_abort = true;
      f->abort_reason = kReasonAxiResp;
    }
    write_responses.pop_front();
  }
  dut->link_stall = chance(30) || cycle < link_hold_until;
  drive_injection();
  dut->ring_tail = ring_tail_rtl;
  dut->mark_valid = mark_valid;
  dut->mark_frame = mark_frame;
  dut->mark_bin = mark_bin;
  dut->abort_valid = 0;
  if (!aborts.empty() && aborts.front().first <= cycle) {
    dut->abort_valid = 1;
    dut->abort_frame = aborts.front().second.first;
    dut->abort_reason = aborts.front().second.second;
    // a frame aborted before it is queued has taken the half of the frame aborted before it
    Frame *aborted = frame_by_number(aborts.front().second.first);
    if (aborted != nullptr && aborted->early_abort_after >= 0 && !aborted->started) take_half(*aborted);
    mark_half(aborts.front().second.first, aborts.front().second.second);
    if (aborted != nullptr && aborted->release_after >= 0)
      releases.push_back({cycle + unsigned(aborted->release_after), aborted->frame});
    aborts.pop_front();
  }
  if (!takes.empty() && takes.front().first <= cycle) {
    Frame *taker = frame_by_number(takes.front().second);
    if (taker != nullptr && !taker->started) take_half(*taker);
    takes.pop_front();
  }
  if (!releases.empty() && releases.front().first <= cycle) {
    for (Half &h : halves)
      if (h.owned && h.frame == releases.front().second) h.owned = false;
    releases.pop_front();
  }
  dut->half_owned = unsigned(halves[0].owned) | (unsigned(halves[1].owned) << 1);
  dut->half_aborted = unsigned(halves[0].aborted) | (unsigned(halves[1].aborted) << 1);
  dut->half_frames = (halves[0].frame & 0xFFFFu) | ((halves[1].frame & 0xFFFFu) << 16);
  dut->half_reasons = (halves[0].reason & 0x1Fu) | ((halves[1].reason & 0x1Fu) << 5);

  // a start marker held at the input: its frame is aborted, then the frame that takes its half
  if (det_presenting && items.front().kind == kKindSof) {
    Frame &f = frames[items.front().frame_index];
    if (f.offer_abort_after >= 0 && !f.offer_abort_done) {
      f.offer_abort_done = true;
      aborts.push_back({cycle + unsigned(f.offer_abort_after), {f.frame, f.early_reason}});
      f.aborted = true;
      f.abort_reason = f.early_reason;
      for (Frame &later : frames) {
        if (later.early_abort_after < 0 || later.early_abort_of != 0 || later.frame != f.frame + 1) continue;
        aborts.push_back({cycle + unsigned(later.early_abort_after), {later.frame, later.early_reason}});
        later.aborted = true;
        later.abort_reason = later.early_reason;
      }
    }
  }

  dut->clk = 0;
  dut->eval();

  // handshakes seen before the edge
  if (dut->det_valid && dut->det_ready) {
    Item it = items.front();
    items.pop_front();
    det_presenting = false;
    Frame &f = frames[it.frame_index];
    if (it.kind == kKindSof && f.offer_abort_after >= 0) {
      const Half &h = halves[half_of(f)];
      check(h.owned && h.frame != f.frame,
            "start marker of frame " + std::to_string(f.frame) + " taken only after its half passed on");
    }
    if (it.kind == kKindSof && it.frame_index > 0 && frames[it.frame_index - 1].next_sof_abort >= 0) {
      Frame &previous = frames[it.frame_index - 1];
      aborts.push_back({cycle + unsigned(previous.next_sof_abort), {previous.frame, previous.early_reason}});
      previous.aborted = true;
      previous.late_abort = true;
      previous.abort_reason = previous.early_reason;
    }
    if (it.kind == kKindEof && f.abort_before_post) {
      aborts.push_back({cycle + 5, {f.frame, kReasonEccData}});
      link_hold_until = cycle + 100;
      f.aborted = true;
      f.late_abort = true;
      f.abort_reason = kReasonEccData;
    }
    if (it.kind == kKindData && !f.first_det) {
      f.first_det = true;
      f.first_det_cycle = cycle;
      // later frames aborted while this one runs, before their start markers are offered
      for (Frame &later : frames) {
        if (later.take_after >= 0 && later.frame == f.frame + later.early_abort_of) {
          check(!later.started, "frame " + std::to_string(later.frame) + " takes its half before it is queued");
          takes.push_back({cycle + unsigned(later.take_after), later.frame});
        }
        if (later.early_abort_after < 0 || later.frame != f.frame + later.early_abort_of) continue;
        check(!later.started, "frame " + std::to_string(later.frame) + " aborted before it is queued");
        aborts.push_back({cycle + unsigned(later.early_abort_after), {later.frame, later.early_reason}});
        later.aborted = true;
        later.abort_reason = later.early_reason;
      }
      if (f.abort_after >= 0) {
        aborts.push_back({cycle + unsigned(f.abort_after), {f.frame, kReasonEccData}});
        f.aborted = true;
        f.abort_reason = kReasonEccData;
      }
    }
  }
  if (dut->g_req_valid && dut->g_req_ready) {
    unsigned frame = dut->g_req_tag & 0xFFFF;
    unsigned slot = (dut->g_req_tag >> 16) & 3;
    Frame *f = frame_by_number(frame);
    check(f != nullptr && f->slot == slot, "gather tag");
    if (f != nullptr) {
      const prs::Profile &p = slots[f->slot].profile;
      uint64_t offset = dut->g_req_addr - kCubeBase[frame & 1] - p.rd_base;
      unsigned r = unsigned(offset / (uint64_t(p.N_d) * p.C * 4));
      bool allowed = mark_valid && (int16_t(mark_frame - frame) > 0 || (mark_frame == frame && r <= mark_bin));
      check(allowed, "gather of range bin " + std::to_string(r) + " above the watermark");
    }
    if (std::getenv("ANGLE_DEBUG"))
      std::printf("gather cycle %llu frame %u addr %llx len %u offset %x\n", (unsigned long long)cycle, frame,
                  (unsigned long long)dut->g_req_addr, unsigned(dut->g_req_len), unsigned(dut->g_req_offset));
    read_request(gather_port, dut->g_req_addr, dut->g_req_len, dut->g_req_offset, frame, "gather");
    if (!gather_running && f != nullptr) {
      gather_running = true;
      gather_start = cycle;
      gather_mode = slots[f->slot].profile.mimo;
    }
  }
  if (dut->s_req_valid && dut->s_req_ready) {
    unsigned slot = (dut->s_req_tag >> 16) & 3;
    uint64_t base = slots[slot].profile.steer_base;
    uint64_t end = base + uint64_t(slots[slot].steer.size()) * 4;
    check(dut->s_req_addr >= base && dut->s_req_addr + (dut->s_req_len + 1ull) * 32 <= end,
          "steering read outside the matrix");
    read_request(steer_port, dut->s_req_addr, dut->s_req_len, dut->s_req_offset, dut->s_req_tag & 0xFFFF,
                 "steering");
  }
  if (dut->w_req_valid && dut->w_req_ready) {
    check(dut->w_req_last_byte == 31, "ring write strobes");
    write_requests.push_back({dut->w_req_addr, unsigned(dut->w_req_len) + 1, unsigned(dut->w_req_tag)});
  }
  if (dut->w_dat_valid && dut->w_dat_ready) {
    Beat b;
    for (unsigned k = 0; k < 8; ++k) b[k] = dut->w_dat_data[k];
    write_beats.emplace_back(b, bool(dut->w_dat_last));
  }
  if (dut->beam_fire) on_beam();
  if (dut->close_valid) on_close();
  if (dut->abort_req) {
    unsigned frame = dut->abort_tag & 0xFFFF;
    Frame *f = frame_by_number(frame);
    check(f != nullptr && f->expect_crc_abort, "steering abort request of frame " + std::to_string(frame));
    if (f != nullptr && !f->aborted) {
      f->aborted = true;
      f->abort_reason = kReasonSteerCrc;
      aborts.push_back({cycle + 4, {frame, kReasonSteerCrc}});
    }
  }
  if (dut->angle_err_valid)
    check(dut->angle_err_reason == kReasonSteerCrc && frame_by_number(dut->angle_err_frame) != nullptr &&
              frame_by_number(dut->angle_err_frame)->expect_crc_abort,
          "angle error event");
  if (dut->post_err_valid) {
    Frame *f = frame_by_number(dut->post_err_frame);
    check(f != nullptr && (dut->post_err_reason == kReasonRingFull || dut->post_err_reason == kReasonNoRecord),
          "post error event");
    if (f != nullptr && dut->post_err_reason == kReasonRingFull) f->ring_full_logged = true;
    std::printf("post error %u for frame %u\n", unsigned(dut->post_err_reason), unsigned(dut->post_err_frame));
  }
  check(!dut->ecc_event, "unexpected ecc event of prs_post");
  angle_ecc_events();
  if (dut->engine_busy && !engine_was_busy) {
    engine_start = cycle;
    engine_slot = dut->engine_slot;
  } else if (!dut->engine_busy && engine_was_busy) {
    const prs::Profile &p = slots[engine_slot].profile;
    if (!slots[engine_slot].corrupt && !dut->engine_aborted) {
      uint64_t overhead = cycle - engine_start - uint64_t(p.beams) * p.V;
      overhead_max = std::max(overhead_max, overhead);
      ++batches;
    }
  }
  engine_was_busy = dut->engine_busy;
  if (gather_running && (dut->batch_handover || dut->batch_discard)) {
    if (dut->batch_handover) gather_max[gather_mode] = std::max(gather_max[gather_mode], cycle - gather_start);
    gather_running = false;
  }

  dut->clk = 1;
  dut->eval();
  ++cycle;

  read_port_after(gather_port);
  read_port_after(steer_port);
  write_match();
  if (mark_valid && cycle >= mark_next && mark_bin < mark_limit) {
    ++mark_bin;
    mark_next = cycle + mark_step;
  }
}

// fast targets sit at signed Doppler bins of at least N_d / 4 in magnitude
std::vector<prs::Detection> make_dets(const prs::Profile &p, unsigned count, bool fast = false) {
  std::vector<std::pair<unsigned, unsigned>> cells;
  while (cells.size() < count) {
    unsigned d = fast ? uniform(p.N_d / 4, 3 * p.N_d / 4 - 1) : uniform(0, p.N_d - 1);
    auto cell = std::make_pair(uniform(0, p.R - 1), d);
    if (std::find(cells.begin(), cells.end(), cell) == cells.end()) cells.push_back(cell);
  }
  std::sort(cells.begin(), cells.end());
  std::vector<prs::Detection> dets;
  for (auto &cell : cells) {
    prs::Detection d;
    d.r = cell.first;
    d.d = cell.second;
    if (p.mimo == 1) {
      d.u = d.d % p.W;
      d.band_shift = d.d / p.W;
    } else {
      d.u = d.d;
    }
    auto power = [&]() -> uint32_t {
      switch (uniform(0, 4)) {
        case 0: return 0;
        case 1: return uint32_t(rng());
        case 2: return uniform(0, 1000);
        default: return uniform(1u << 20, 1u << 28);
      }
    };
    d.m = uniform(0, 3) == 0 ? uint32_t(rng()) : uniform(1u << 28, 0xF0000000u);
    d.z = uint32_t(rng());
    d.range_lo = power();
    d.range_hi = power();
    d.dop_lo = power();
    d.dop_hi = power();
    dets.push_back(d);
  }
  return dets;
}

// steering matrix in memory, then the profile, calibration and band tables over the configuration bus
void program_slot(unsigned s, const prs::Profile &profile, bool corrupt) {
  Slot &slot = slots[s];
  slot.profile = profile;
  slot.corrupt = corrupt;
  prs::Profile &p = slot.profile;
  slot.steer.resize(size_t(p.beams) * p.V);
  for (uint32_t &w : slot.steer) {
    int ci = int(uniform(0, 40000)) - 20000, cq = int(uniform(0, 40000)) - 20000;
    w = uint32_t(uint16_t(ci)) | (uint32_t(uint16_t(cq)) << 16);
  }
  p.steer_crc = prs::crc32_words(slot.steer);
  for (size_t k = 0; k < slot.steer.size(); ++k) put_word(p.steer_base + 4 * k, slot.steer[k]);
  if (corrupt) put_word(p.steer_base + 4 * 7, slot.steer[7] ^ 0x00010000u);

  dut->prof_we = 1;
  dut->prof_slot = s;
  dut->prof_range_log2 = p.range_log2;
  dut->prof_mimo = p.mimo;
  dut->prof_bands_log2 = p.bands_log2;
  dut->prof_n_tx = p.n_tx;
  dut->prof_loops = p.loops;
  dut->prof_dop_log2 = p.dop_log2;
  dut->prof_n_az = p.n_az;
  dut->prof_n_el = p.n_el;
  dut->prof_beam_shift = p.beam_shift;
  dut->prof_steer_base = p.steer_base;
  dut->prof_steer_crc = p.steer_crc;
  tick();
  dut->prof_we = 0;
  dut->cfg_valid = 1;
  dut->cfg_slot = s;
  for (unsigned v = 0; v < 192; ++v) {
    dut->cfg_table = kTableCal;
    dut->cfg_addr = v;
    dut->cfg_data = prs::unpack_sample(p.calibration[v]);
    tick();
  }
  for (unsigned t = 0; t < 16; ++t) {
    dut->cfg_table = kTableBand;
    dut->cfg_addr = t;
    // bits 31:9, words of absent transmitters and every word in TDM are not checked, so they carry noise
    const bool used = p.mimo == 1 && t < p.n_tx;
    dut->cfg_data = used ? (p.band_shift[t] | (uint32_t(rng()) << 9)) : uint32_t(rng());
    tick();
  }
  dut->cfg_valid = 0;
}

// frames in list order; a frame starts when the one before has closed, or has only been queued
void run_frames(size_t next) {
  while (cycle < watchdog_cycles) {
    bool all_closed = true;
    for (const Frame &f : frames) all_closed = all_closed && f.closed;
    if (all_closed && items.empty()) break;
    if (next < frames.size()) {
      bool previous_closed = next == 0 || frames[next - 1].closed;
      bool previous_queued = items.empty();
      if ((frames[next].wait_before && previous_closed && previous_queued) ||
          (!frames[next].wait_before && previous_queued)) {
        if (frames[next].keep_unread < 0 && frames[next].wait_before) set_unread(0);
        queue_frame(next);
        ++next;
      }
    }
    tick();
  }
  for (int k = 0; k < 500; ++k) tick();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  unsigned seed = 1;
  for (int k = 1; k < argc; ++k)
    if (std::string(argv[k]).rfind("+seed=", 0) == 0) seed = unsigned(std::stoul(argv[k] + 6));
  rng.seed(seed);
  dut = std::make_unique<Vprs_angle_tb>();
  const bool ecc_cases = Verilated::commandArgsPlusMatch("ecc")[0] != 0;
  const bool beam_sweep = Verilated::commandArgsPlusMatch("beam_sweep")[0] != 0;

  // reset
  dut->rst_n = 0;
  dut->clk = 0;
  dut->det_valid = 0;
  dut->prof_we = 0;
  dut->cfg_valid = 0;
  dut->cube_base0 = kCubeBase[0];
  dut->cube_base1 = kCubeBase[1];
  dut->ring_base = kRingBase;
  dut->ring_size = kRingSize;
  dut->ring_tail = 0;
  for (int k = 0; k < 5; ++k) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->inj_arm = 0;
  dut->inj_double = 0;
  dut->inj_ram = 0;
  dut->inj_inst = 0;
  dut->eval();
  mac_lanes = dut->size_lanes;
  max_beams = dut->size_beams;
  watchdog_cycles = kWatchdogCycles * (32 / mac_lanes);
  std::printf("angle: %u MAC lanes, at most %u beams\n", mac_lanes, max_beams);

  // slots: 0 C 32 with 32 beams, 1 C 16 with 256 beams, 2 C 192 with 8 beams, 3 a corrupt matrix
  const uint64_t steer_base[4] = {0x300000000ull, 0x300100000ull, 0x300200000ull, 0x300300000ull};
  program_slot(0, make_profile(7, 2, 32, 5, 8, 4, 2, steer_base[0]), false);
  program_slot(1, make_profile(8, 1, 64, 6, 16, 16, 3, steer_base[1]), false);
  program_slot(2, make_profile(7, 12, 32, 5, 4, 2, 5, steer_base[2]), false);
  program_slot(3, make_profile(7, 2, 32, 5, 8, 4, 2, steer_base[3]), true);
  for (int k = 0; k < 10; ++k) tick();

  // frame list
  auto add = [&](unsigned slot, unsigned dets, bool fast = false) -> Frame & {
    Frame f;
    f.frame = uint16_t(frames.size());
    f.slot = slot;
    f.fast = fast;
    f.dets = make_dets(slots[slot].profile, dets, fast);
    frames.push_back(f);
    return frames.back();
  };
  add(0, 1);                                   // batch of one
  { Frame &f = add(0, 40); f.mark_step = 40; }  // two batches behind a slow watermark
  { Frame &f = add(1, 6); f.wait_before = false; f.eof_status = prs::kTruncated; f.drop_count = 3;
    f.drop_fifo = true; f.sat = 1234; f.blank = 77; f.max_exp = 5; }   // 256 beams
  add(2, 34);                                  // 192 channels, gathers split at 4 KB
  { Frame &f = add(3, 5); f.expect_crc_abort = true; }   // corrupt steering word
  { Frame &f = add(0, 0); f.dropped = true; f.eof_status = prs::kDropped; f.eof_reason = kReasonNoHalf; }
  { Frame &f = add(0, 12); f.abort_after = 150; }        // aborted by the sequencer
  { Frame &f = add(0, 10); f.keep_unread = 59; }         // ring overflow
  { Frame &f = add(1, 3); f.keep_unread = 64; }          // ring full, no frame record
  { Frame &f = add(0, 4); f.keep_unread = 0; }           // record counts the frame without one
  add(0, 33);
  { Frame &f = add(2, 2); f.wait_before = false; }
  { Frame &f = add(0, 20); f.full_scale = true; }
  { Frame &f = add(0, 12); f.race_close = true; }
  { Frame &f = add(1, 9); f.full_scale = true; }
  // aborts that reach prs_post after prs_angle has passed the frame
  { Frame &f = add(0, 12); f.post_abort_after = 3; }     // while detection records are written
  add(0, 5);
  { Frame &f = add(0, 6); f.post_abort_at_eof = true; }  // after the frame record
  add(1, 4);
  { Frame &f = add(0, 0); f.post_abort_at_eof = true; }  // a frame without detections
  { Frame &f = add(0, 7); f.write_error = true; }        // ring write error response
  { Frame &f = add(0, 8); f.abort_before_post = true; }  // abort before prs_post sees the start marker
  add(0, 3);
  // while a frame of 256 beams runs, the next frame is aborted after some of its detections have left
  // prs_cfar, its half passes to the frame after it, and that one is aborted by a framing error; the
  // first of the two must still be skipped
  add(1, 40);
  { Frame &f = add(0, 12); f.early_abort_after = 300; f.early_abort_of = 1; f.early_reason = kReasonAxiResp;
    f.eof_status = prs::kAborted; f.eof_reason = kReasonAxiResp; }
  { Frame &f = add(0, 0); f.half = int(frames[frames.size() - 2].frame & 1); f.early_abort_after = 600;
    f.early_abort_of = 2; f.early_reason = kReasonChirpEnd; f.eof_status = prs::kAborted;
    f.eof_reason = kReasonChirpEnd; }
  add(0, 6);
  // the next frame is aborted after its end marker has left prs_cfar, so that marker is good, and its
  // half is released before prs_angle sees its start marker; the frame must close with its own reason
  add(1, 40);
  { Frame &f = add(0, 12); f.early_abort_after = 300; f.early_abort_of = 1; f.early_reason = kReasonChirpEnd;
    f.release_after = 20; }
  add(0, 5);
  // with the link to prs_post held, a frame of one detection fills the output queue and two dropped
  // frames the token queue, so the start marker of the next frame waits at the input. That frame is
  // aborted, its half passes to the frame after it, which is aborted too, and the first keeps the
  // reason seen while its start marker waited.
  { Frame &f = add(0, 1); f.hold_link = 4000; }
  for (int k = 0; k < 2; ++k) {
    Frame &f = add(0, 0);
    f.dropped = true;
    f.eof_status = prs::kDropped;
    f.eof_reason = kReasonNoHalf;
    f.wait_before = false;
  }
  { Frame &f = add(0, 5); f.wait_before = false; f.offer_abort_after = 50; f.early_reason = kReasonAxiResp; }
  { Frame &f = add(0, 0); f.half = int(frames[frames.size() - 2].frame & 1); f.early_abort_after = 120;
    f.early_abort_of = 0; f.early_reason = kReasonChirpEnd; f.eof_status = prs::kAborted;
    f.eof_reason = kReasonChirpEnd; }
  add(0, 4);
  // a frame whose start marker has passed is aborted after the next frame's start marker is taken, and its
  // half is released; the frame after them takes the half and is aborted and released before its start
  // marker arrives, and must close with its own reason
  { Frame &f = add(0, 3); f.hold_link = 3000; f.next_sof_abort = 2; f.early_reason = kReasonEccData;
    f.release_after = 10; }
  { Frame &f = add(0, 4); f.wait_before = false; }
  { Frame &f = add(0, 0); f.early_abort_after = 60; f.early_abort_of = 1; f.early_reason = kReasonAxiResp;
    f.release_after = 10; }
  add(0, 4);

  // while a frame of 256 beams runs, the 62 frames after it take the other half one after another and are
  // aborted and released before their start markers arrive, and then the frame after them takes the half
  // and stays good; prs_angle holds the reasons of all 62 at once, and each closes with its own
  {
    const unsigned reasons[4] = {kReasonAxiResp, kReasonChirpEnd, kReasonEccData, kReasonWatchdog};
    const size_t busy = frames.size();
    add(1, 40);
    for (unsigned k = 1; k <= 62; ++k) {
      Frame &f = add(0, 0);
      f.half = int((frames[busy].frame + 1) & 1);
      f.early_abort_after = int(200 + 30 * k);
      f.early_abort_of = k;
      f.early_reason = reasons[k % 4];
      f.release_after = 12;
    }
    Frame &f = add(0, 3);
    f.take_after = 200 + 30 * 62 + 6;
    f.early_abort_of = 63;
  }
  add(0, 4);

  run_frames(0);

  // MIMO profiles: 12-transmitter TDM with fast targets, 4 and 8 transmitters on zero-padded loops,
  // 12-transmitter DDM on 16 bands
  size_t first = frames.size();
  program_slot(0, make_profile(7, 12, 17, 5, 8, 2, 5, steer_base[0]), false);
  program_slot(1, make_profile(7, 4, 40, 6, 4, 4, 4, steer_base[1]), false);
  program_slot(2, make_profile(8, 8, 20, 5, 8, 1, 5, steer_base[2]), false);
  program_slot(3, make_profile(7, 12, 64, 6, 4, 2, 5, steer_base[3], 4), false);
  add(0, 40, true);
  add(1, 20);
  add(2, 25);
  add(3, 40);
  { Frame &f = add(0, 10, true); f.wait_before = false; }
  { Frame &f = add(3, 7); f.wait_before = false; }
  { Frame &f = add(3, 30); f.abort_after = 40; }          // aborted while DDM blocks are in flight
  { Frame &f = add(0, 12, true); f.race_close = true; }
  run_frames(first);

  // 4-transmitter DDM on 8 bands, 12 transmitters on 16 bands of a 128-point line, and TDM on the
  // longest Doppler lines its channel count allows
  first = frames.size();
  program_slot(0, make_profile(8, 4, 32, 5, 8, 4, 3, steer_base[0], 3), false);
  program_slot(1, make_profile(7, 12, 128, 7, 2, 2, 5, steer_base[1], 4), false);
  program_slot(2, make_profile(7, 2, 200, 8, 4, 4, 3, steer_base[2]), false);
  program_slot(3, make_profile(7, 3, 100, 7, 4, 2, 4, steer_base[3]), false);
  add(2, 33, true);
  add(3, 20, true);
  add(0, 36);
  add(1, 12);
  { Frame &f = add(0, 5); f.wait_before = false; }
  { Frame &f = add(1, 20); f.mark_step = 30; }            // DDM blocks behind a slow watermark
  run_frames(first);

  // every beam count of the build as a row, a column or a grid of two rows, on TDM profiles of 1 to 12
  // transmitters and DDM profiles of 1 to 3, each frame two or more full batches
  if (beam_sweep) {
    unsigned tdm_profiles = 0;
    for (unsigned low = 1; low <= max_beams; low += 4) {
      first = frames.size();
      for (unsigned s = 0; s < 4 && low + s <= max_beams; ++s) {
        const unsigned beams = low + s;
        unsigned n_az = beams, n_el = 1;
        if (beams % 3 == 1) {
          n_az = 1;
          n_el = beams;
        } else if (beams % 4 == 0) {
          n_az = beams / 2;
          n_el = 2;
        }
        const unsigned shift = 2 + beams % 4;
        if (s == 3) {
          program_slot(s, make_profile(7, 1 + beams % 3, 32, 5, n_az, n_el, shift, steer_base[s], 2), false);
        } else {
          const unsigned n_tx = 1 + tdm_profiles++ % 12;
          program_slot(s, make_profile(7, n_tx, 20 + beams % 12, 5, n_az, n_el, shift, steer_base[s]), false);
        }
        const prs::Profile &p = slots[s].profile;
        check(p.n_az * p.n_el == beams, "sweep profile of " + std::to_string(beams) + " beams");
      }
      for (unsigned s = 0; s < 4 && low + s <= max_beams; ++s) {
        Frame &f = add(s, 2 * mac_lanes + 1 + s);
        f.wait_before = s == 0;
      }
      run_frames(first);
    }
    std::printf("angle: beam counts 1 to %u run\n", max_beams);
  }

  // ecc: one-bit errors in the last lane's vectors, the steering buffer, the descriptors and a calibration
  // bank, a two-bit error in lane 0's vectors, which aborts its frame, and an arm of the first lane that
  // the unit lacks, which must never be taken
  if (ecc_cases) {
    first = frames.size();
    auto inject = [&](Frame &f, unsigned ram, unsigned inst, bool double_bit) {
      Injection inj;
      inj.ram = ram;
      inj.inst = inst;
      inj.double_bit = double_bit;
      inj.present = !(ram == kRamVec && inst >= mac_lanes);
      f.injection = int(injections.size());
      injections.push_back(inj);
    };
    // the last lane takes a detection only in a full batch
    inject(add(2, std::max(9u, mac_lanes + 1)), kRamVec, mac_lanes - 1, false);
    inject(add(2, 7), kRamStr, 0, false);
    inject(add(2, 5), kRamDsc, 0, false);
    inject(add(2, 6), kRamVec, 0, true);
    add(2, 4);
    { Frame &f = add(2, 3); f.wait_before = false; }
    inject(add(2, 8), kRamVec, mac_lanes, false);
    add(2, 3);
    run_frames(first);
    check(armed_injection < 0 || !injections[armed_injection].present, "injection left armed");
    armed_injection = -1;
    drive_injection();

    // the calibration table of slot 2 is written again with bank 3 armed, so the error lands in its first word
    first = frames.size();
    Injection cal;
    cal.ram = kRamCal;
    cal.inst = 3;
    cal.any_frame = true;
    cal.expect_addr = (2 << 9) | 3;   // slot 2, channel 3
    cal.armed = true;
    injections.push_back(cal);
    armed_injection = int(injections.size()) - 1;
    program_slot(2, slots[2].profile, false);
    for (int k = 0; k < 10; ++k) tick();
    add(2, 6);
    add(2, 4);
    run_frames(first);

    for (const Injection &inj : injections) {
      char what[120];
      std::snprintf(what, sizeof what, "injection into ram %u instance %u%s: stored %u, corrected %u, uncorrectable %u",
                    inj.ram, inj.inst, inj.double_bit ? " (two bits)" : "", inj.done, inj.corr, inj.uncorr);
      std::printf("angle: %s\n", what);
      if (!inj.present) {
        check(inj.done == 0 && inj.corr == 0 && inj.uncorr == 0, std::string("absent instance: ") + what);
      } else {
        check(inj.done == 1, std::string("stored once: ") + what);
        check(inj.double_bit ? (inj.uncorr > 0 && inj.corr == 0) : (inj.corr > 0 && inj.uncorr == 0),
              std::string("reported: ") + what);
      }
    }
    for (const Frame &f : frames)
      if (f.injection >= 0 && injections[size_t(f.injection)].double_bit)
        check(f.aborted, "frame " + std::to_string(f.frame) + " aborted by its uncorrectable read");
  }

  check(cycle < watchdog_cycles, "cycle watchdog");
  for (const Frame &f : frames) {
    check(f.closed, "frame " + std::to_string(f.frame) + " never closed");
    if (f.keep_unread == 59) check(f.ring_full_logged, "ring overflow logged for frame " + std::to_string(f.frame));
    if (f.fast) {
      // the case is sensitive: most model results change when the compensation is left out
      std::printf("angle: frame %u, %u of %zu detections change without TDM compensation\n", unsigned(f.frame),
                  f.sensitive, f.dets.size());
      check(f.sensitive * 4 >= f.dets.size() * 3, "compensation sensitivity of frame " + std::to_string(f.frame));
    }
  }
  check(gather_port.bursts.empty() && steer_port.bursts.empty(), "reads still outstanding at the end");
  check(write_requests.empty() && write_beats.empty() && write_responses.empty(), "writes left at the end");
  std::printf("angle: %u gather bursts, %u steering bursts, %u ring bursts, %llu cycles\n", gather_port.requests,
              steer_port.requests, write_bursts, (unsigned long long)cycle);
  std::printf("angle: %u batches, engine time from vectors ready above beams x V at most %llu cycles\n", batches,
              (unsigned long long)overhead_max);
  std::printf("angle: gather of a batch at most %llu cycles in TDM and %llu in DDM\n",
              (unsigned long long)gather_max[0], (unsigned long long)gather_max[1]);
  std::printf("angle: %d checks, %d failures\n", checks, failures);
  dut->final();
  prs_tb::write_coverage(Verilated::threadContextp());
  dut.reset();
  return failures == 0 ? 0 : 1;
}
