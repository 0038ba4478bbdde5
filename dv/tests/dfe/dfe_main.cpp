// smoke test of prs_ingress and prs_dfe: an AXI4-Stream source with both
// clocks, a sequencer stand-in, framing errors, aborts and resets of each
// domain alone; whole chirps are checked against the team's reference model
// and against an own per-channel reference, cut chirps of aborted frames
// against the own reference only, because the model takes whole chirps
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vprs_dfe_tb.h"
#include "prs_dfe_coef.h"
#include "prs_model.h"
#include "verilated.h"
#include "../../tb/prs_coverage.h"

namespace {

constexpr uint64_t kCoreHalfPs = 870;   // 575 MHz
constexpr uint64_t kIngHalfPs = 3125;   // 160 MHz
constexpr uint64_t kWatchdogCycles = 2000000;
constexpr unsigned kReadyGraceCycles = 12;

enum Kind { kData = 0, kSof = 1, kEof = 2 };
enum Status { kGood = 0, kAborted = 1 };
enum Reason {
  kNone = 0,
  kGroupOrder = 1,
  kChirpStart = 2,
  kChirpEnd = 3,
  kSampleCount = 4,
  kChirpCount = 5,
  kFrameStart = 6,
  kChirpTimeout = 7,
  kIngressReset = 16
};

struct Smp {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Smp &o) const { return i == o.i && q == o.q; }
};

struct Vec {
  unsigned kind = kData, slot = 0, frame = 0, status = 0, reason = 0, half = 0, chan = 0;
  bool first = false, last = false;
  Smp smp[4];
};

struct Beat {
  uint32_t word[8] = {};
  unsigned user = 0;  // bit 0 frame start, 1 chirp start, 2 chirp end, 3 group
  unsigned gap = 0;   // idle ingress cycles before the beat is offered
  int frame = -1;     // index into plan
};

enum Action { kActNone, kActSeqAbort, kActIngReset, kActCoreReset };

struct Profile {
  unsigned range_log2, dec, n_tx, loops, dc_shift, blank_len, blank_thresh;
  unsigned D() const { return 1u << dec; }
  unsigned R() const { return 1u << range_log2; }
  unsigned Nc() const { return n_tx * loops; }
};

// one frame start sent by the source
struct Plan {
  std::string name;
  unsigned slot = 0;
  bool accept = true;
  bool exact = true;          // the number of forwarded beats is known
  size_t forwarded = 0;       // beats forwarded when exact
  unsigned status = kGood;
  unsigned reason = kNone;
  bool log = false;           // framing reason logged as minor
  Action action = kActNone;   // taken when beat action_beat of the frame is accepted
  size_t action_beat = 0;
  std::vector<size_t> beats;  // indices into the beat stream
  bool killed = false;        // lost to a core reset
  bool stray = false;         // followed by beats without frame start
};

Profile profiles[4] = {
    {7, 0, 2, 2, 5, 3, 20000},
    {7, 1, 1, 3, 7, 5, 18000},
    {7, 2, 1, 2, 4, 7, 22000},
    {8, 1, 1, 2, 0, 0, 0},
};
int16_t iq_a[4][16], iq_b[4][16];

std::unique_ptr<Vprs_dfe_tb> dut;
std::mt19937 rng(20261220);
int failures = 0;
uint64_t checks = 0;
uint64_t core_cycle = 0, ing_cycle = 0;

void check(bool ok, const std::string &what) {
  ++checks;
  if (!ok) {
    ++failures;
    if (failures <= 30) std::printf("FAIL core cycle %llu: %s\n", (unsigned long long)core_cycle, what.c_str());
  }
}

// reference arithmetic from the specification's notation
int64_t sat16(int64_t x) { return x < -32768 ? -32768 : (x > 32767 ? 32767 : x); }
int64_t rnd(int64_t x, unsigned s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }

struct Stats {
  uint64_t sat = 0, blanked = 0;
};

std::vector<Smp> decimate(const int32_t *h, unsigned taps, const std::vector<Smp> &x) {
  std::vector<Smp> y(x.size() / 2);
  for (size_t m = 0; m < y.size(); ++m) {
    int64_t si = 0, sq = 0;
    for (unsigned k = 0; k < taps; ++k) {
      int64_t n = int64_t(2 * m + 1) - int64_t(k);
      if (n < 0) continue;
      si += int64_t(h[k]) * x[n].i;
      sq += int64_t(h[k]) * x[n].q;
    }
    y[m].i = int32_t(sat16(rnd(si, 15)));
    y[m].q = int32_t(sat16(rnd(sq, 15)));
  }
  return y;
}

// one receiver over one chirp of one frame, notch state carried by the caller
std::vector<Smp> reference_chirp(const Profile &p, unsigned slot, unsigned rx, const std::vector<Smp> &x,
                                 int64_t notch[2], Stats &stats) {
  const size_t n = x.size();
  std::vector<Smp> y(x);
  std::vector<bool> hit(n, false);
  for (size_t k = 0; k < n; ++k) {
    if (x[k].i == -32768 || x[k].i == 32767 || x[k].q == -32768 || x[k].q == 32767) ++stats.sat;
    if (p.blank_thresh != 0)
      hit[k] = unsigned(std::abs(x[k].i)) >= p.blank_thresh || unsigned(std::abs(x[k].q)) >= p.blank_thresh;
  }
  for (size_t k = 0; k < n; ++k) {
    int64_t nearest = -1;
    for (size_t j = 0; j < n; ++j) {
      if (!hit[j]) continue;
      int64_t d = std::llabs(int64_t(k) - int64_t(j));
      if (nearest < 0 || d < nearest) nearest = d;
    }
    if (nearest >= 0 && nearest <= int64_t(p.blank_len)) {
      y[k].i = int32_t(rnd(int64_t(x[k].i) * 4096 * nearest, 15));
      y[k].q = int32_t(rnd(int64_t(x[k].q) * 4096 * nearest, 15));
      ++stats.blanked;
    }
  }
  if (p.dc_shift != 0) {
    for (size_t k = 0; k < n; ++k) {
      int64_t xv[2] = {y[k].i, y[k].q};
      int64_t out[2];
      for (int c = 0; c < 2; ++c) {
        out[c] = sat16(xv[c] - rnd(notch[c], 16));
        notch[c] = notch[c] + ((xv[c] * 65536 - notch[c]) >> p.dc_shift);
      }
      y[k].i = int32_t(out[0]);
      y[k].q = int32_t(out[1]);
    }
  }
  for (size_t k = 0; k < n; ++k) {
    int64_t v = int64_t(iq_a[slot][rx]) * y[k].q + int64_t(iq_b[slot][rx]) * y[k].i;
    y[k].q = int32_t(sat16(rnd(v, 14)));
  }
  if (p.D() == 4) y = decimate(kDfeHalfband, kDfeHalfbandTaps, y);
  if (p.D() >= 2) y = decimate(kDfePolyphase, kDfePolyphaseTaps, y);
  return y;
}

// stimulus
std::vector<Beat> beats;
std::vector<Plan> plans;

Smp make_sample(unsigned rx, uint64_t t, std::vector<std::pair<uint64_t, Smp>> &bursts) {
  for (auto &b : bursts)
    if (b.first == t) return b.second;
  double phase = 0.7 * rx + 0.013 * double(t) * (1 + rx % 5);
  double amp = 6000 + 300 * rx;
  int dc_i = int(rx * 97) - 700, dc_q = 500 - int(rx * 61);
  std::uniform_int_distribution<int> noise(-150, 150);
  Smp s;
  s.i = int32_t(sat16(dc_i + int64_t(std::lround(amp * std::cos(phase))) + noise(rng)));
  s.q = int32_t(sat16(dc_q + int64_t(std::lround(0.9 * amp * std::sin(phase + 0.05))) + noise(rng)));
  return s;
}

unsigned beat_index_of_instant(unsigned chirp, unsigned instant, unsigned group, const Profile &p) {
  return (chirp * p.R() * p.D() + instant) * 2 + group;
}

// beats of one frame, chirps x instants, with interference bursts
std::vector<Beat> frame_beats(const Profile &p, unsigned chirps, unsigned plan_index) {
  std::vector<Beat> out;
  const unsigned instants = p.R() * p.D();
  std::uniform_int_distribution<int> coin(0, 99);
  for (unsigned c = 0; c < chirps; ++c) {
    // per receiver bursts, one across the chirp start and one at its end in some chirps
    std::vector<std::vector<std::pair<uint64_t, Smp>>> bursts(16);
    for (unsigned rx = 0; rx < 16; ++rx) {
      std::vector<uint64_t> at;
      if (coin(rng) < 40) at.push_back(std::uniform_int_distribution<unsigned>(0, instants - 1)(rng));
      if (coin(rng) < 15) at.push_back(0);
      if (coin(rng) < 15) at.push_back(instants - 1);
      for (uint64_t a : at) {
        unsigned len = 1 + coin(rng) % 3;
        for (unsigned k = 0; k < len && a + k < instants; ++k) {
          Smp s;
          int pick = coin(rng) % 4;
          s.i = pick == 0 ? 32767 : (pick == 1 ? -32768 : 26000 - coin(rng) * 10);
          s.q = pick == 2 ? -32768 : -25000 + coin(rng) * 7;
          bursts[rx].push_back({a + k, s});
        }
      }
    }
    for (unsigned n = 0; n < instants; ++n) {
      uint64_t t = uint64_t(c) * instants + n;
      for (unsigned g = 0; g < 2; ++g) {
        Beat b;
        b.frame = int(plan_index);
        b.user = g << 3;
        if (g == 0 && n == 0) b.user |= 2;
        if (g == 0 && n == 0 && c == 0) b.user |= 1;
        if (g == 1 && n == instants - 1) b.user |= 4;
        for (unsigned k = 0; k < 8; ++k) {
          unsigned rx = 8 * g + k;
          Smp s = make_sample(rx, t, bursts[rx]);
          b.word[k] = (uint32_t(uint16_t(s.q)) << 16) | uint16_t(s.i);
        }
        out.push_back(b);
      }
    }
    // idle cycles before the next chirp now and then
    if (c > 0) out[beat_index_of_instant(c, 0, 0, p)].gap = coin(rng) % 4;
  }
  return out;
}

void add_plan(Plan plan, std::vector<Beat> fb, unsigned gap) {
  unsigned index = unsigned(plans.size());
  for (auto &b : fb) b.frame = int(index);
  if (!fb.empty()) fb.front().gap = gap;
  for (auto &b : fb) {
    plan.beats.push_back(beats.size());
    beats.push_back(b);
  }
  if (plan.exact && plan.forwarded == 0 && plan.status == kGood) plan.forwarded = plan.beats.size();
  plans.push_back(plan);
}

void build_plan() {
  std::uniform_int_distribution<unsigned> gap(0, 24);
  auto good = [&](unsigned slot, unsigned g) {
    Plan p;
    p.name = "good slot " + std::to_string(slot);
    p.slot = slot;
    add_plan(p, frame_beats(profiles[slot], profiles[slot].Nc(), unsigned(plans.size())), g);
  };
  auto broken = [&](const std::string &name, unsigned slot, unsigned reason, unsigned chirp, unsigned instant,
                    unsigned group, unsigned set, unsigned clear) {
    const Profile &pr = profiles[slot];
    std::vector<Beat> fb = frame_beats(pr, pr.Nc(), unsigned(plans.size()));
    size_t at = beat_index_of_instant(chirp, instant, group, pr);
    fb[at].user = (fb[at].user | set) & ~clear;
    Plan p;
    p.name = name;
    p.slot = slot;
    p.forwarded = at;
    p.status = kAborted;
    p.reason = reason;
    p.log = true;
    add_plan(p, fb, gap(rng));
  };

  // every mode, with blanking and the notch on in slots 0 to 2
  good(0, 5);
  good(1, gap(rng));
  good(2, gap(rng));
  good(3, gap(rng));
  good(2, 0);
  good(1, 0);

  // each framing check, each followed by a good frame
  const Profile &p0 = profiles[0];
  broken("group order", 0, kGroupOrder, 1, 5, 0, 8, 0);
  good(1, gap(rng));
  broken("chirp start inside a chirp", 2, kChirpStart, 0, 7, 0, 2, 0);
  good(0, gap(rng));
  broken("chirp start missing", 1, kChirpStart, 1, 0, 0, 0, 2);
  good(2, gap(rng));
  broken("chirp end missing", 0, kChirpEnd, 0, p0.R() * p0.D() - 1, 1, 0, 4);
  good(1, gap(rng));
  broken("chirp end on group 0", 2, kChirpEnd, 0, 20, 0, 4, 0);
  good(0, gap(rng));
  broken("sample count", 1, kSampleCount, 1, 10, 1, 4, 0);
  good(2, gap(rng));

  // a short frame found by the next frame start, which opens a good frame
  {
    Plan p;
    p.name = "chirp count";
    p.slot = 0;
    p.status = kAborted;
    p.reason = kChirpCount;
    p.log = true;
    std::vector<Beat> fb = frame_beats(profiles[0], profiles[0].Nc() - 1, unsigned(plans.size()));
    p.forwarded = fb.size();
    add_plan(p, fb, gap(rng));
    good(1, 0);
  }
  {
    Plan p;
    p.name = "frame start inside a chirp";
    p.slot = 2;
    p.status = kAborted;
    p.reason = kFrameStart;
    p.log = true;
    std::vector<Beat> fb = frame_beats(profiles[2], 1, unsigned(plans.size()));
    fb.resize(fb.size() / 2 + 7);
    p.forwarded = fb.size();
    add_plan(p, fb, gap(rng));
    good(0, 0);
  }

  // stray beats after a good frame are logged against it and change nothing
  {
    good(1, gap(rng));
    plans.back().stray = true;
    std::vector<Beat> stray = frame_beats(profiles[1], 1, 0);
    stray.resize(40);
    for (auto &b : stray) {
      b.user &= ~1u;
      b.frame = int(plans.size() - 1);
      beats.push_back(b);
    }
  }

  // a frame start on a beat that fails its own checks opens a frame that aborts at once
  {
    Plan p;
    p.name = "first beat without chirp start";
    p.slot = 1;
    p.status = kAborted;
    p.reason = kChirpStart;
    p.log = true;
    std::vector<Beat> fb = frame_beats(profiles[1], profiles[1].Nc(), unsigned(plans.size()));
    fb[0].user &= ~2u;
    p.forwarded = 0;
    add_plan(p, fb, gap(rng));
    good(2, gap(rng));
  }

  // dropped by the sequencer
  {
    Plan p;
    p.name = "dropped";
    p.slot = 0;
    p.accept = false;
    p.exact = true;
    add_plan(p, frame_beats(profiles[0], profiles[0].Nc(), unsigned(plans.size())), gap(rng));
    plans.back().forwarded = 0;
    good(2, gap(rng));
  }

  // sequencer abort in mid-chirp
  {
    Plan p;
    p.name = "sequencer abort";
    p.slot = 0;
    p.status = kAborted;
    p.reason = kChirpTimeout;
    p.exact = false;
    p.action = kActSeqAbort;
    p.action_beat = 700;
    add_plan(p, frame_beats(profiles[0], profiles[0].Nc(), unsigned(plans.size())), gap(rng));
    good(1, gap(rng));
  }

  // ingress reset alone in mid-frame, the next frame start is offered right after it
  {
    Plan p;
    p.name = "ingress reset";
    p.slot = 2;
    p.status = kAborted;
    p.reason = kIngressReset;
    p.log = true;
    p.exact = false;
    p.action = kActIngReset;
    p.action_beat = 900;
    add_plan(p, frame_beats(profiles[2], profiles[2].Nc(), unsigned(plans.size())), gap(rng));
    good(0, 0);
    good(2, gap(rng));
  }

  // core reset alone in mid-frame, the rest of the frame is discarded
  {
    Plan p;
    p.name = "core reset";
    p.slot = 1;
    p.exact = false;
    p.action = kActCoreReset;
    p.action_beat = 300;
    add_plan(p, frame_beats(profiles[1], profiles[1].Nc(), unsigned(plans.size())), gap(rng));
    good(2, 40);
    good(0, gap(rng));
    good(1, 0);
  }
}

// ingress output expected per frame
struct IngressCheck {
  std::deque<size_t> started;  // plans that got a start request and were accepted
  size_t open = SIZE_MAX;
  size_t seen_beats = 0;
  bool half_beat = false;
  std::vector<std::pair<unsigned, unsigned>> seen_log;
} ingress;

// dfe reference fed with the observed capture stream
struct DfeCheck {
  bool open = false;
  Vec sof;
  std::vector<std::vector<std::vector<Smp>>> chirps;  // chirp, receiver, samples
  std::vector<bool> complete;
  std::deque<Vec> expected, seen;
  std::deque<std::pair<Vec, Stats>> expected_stats;
  uint64_t vectors = 0, frames = 0, data_vectors = 0, discarded = 0;
} dfe;

unsigned dfe_frames_by_mode[3] = {};
unsigned aborted_by_reason[32] = {};
uint64_t total_sat = 0, total_blanked = 0;

uint64_t model_chirps = 0, own_chirps = 0;

prs::Profile model_profile(unsigned slot) {
  const Profile &p = profiles[slot];
  prs::Profile m;
  m.range_log2 = p.range_log2;
  m.dec = p.dec;
  m.n_tx = p.n_tx;
  m.loops = p.loops;
  m.dc_shift = p.dc_shift;
  m.blank_len = p.blank_len;
  m.blank_thresh = p.blank_thresh;
  m.R = p.R();
  m.D = p.D();
  m.L = p.loops;
  m.Nc = p.Nc();
  for (unsigned rx = 0; rx < 16; ++rx) {
    m.iq_a[rx] = iq_a[slot][rx];
    m.iq_b[rx] = iq_b[slot][rx];
  }
  return m;
}

void dfe_frame_done(const Vec &eof) {
  const unsigned slot = dfe.sof.slot;
  const Profile &p = profiles[slot];
  const prs::Profile mp = model_profile(slot);
  Stats stats;
  int64_t notch[16][2] = {};
  prs::DfeState state;
  prs::dfe_frame_start(state);
  dfe.expected.push_back(dfe.sof);
  for (size_t c = 0; c < dfe.chirps.size(); ++c) {
    std::vector<Smp> out[16];
    Stats own;
    for (unsigned rx = 0; rx < 16; ++rx) out[rx] = reference_chirp(p, slot, rx, dfe.chirps[c][rx], notch[rx], own);
    bool whole = dfe.complete[c];
    for (unsigned rx = 0; rx < 16; ++rx) whole = whole && dfe.chirps[c][rx].size() == size_t(p.R()) * p.D();
    if (whole) {
      prs::Channels in, model_out;
      for (unsigned rx = 0; rx < 16; ++rx)
        for (const Smp &x : dfe.chirps[c][rx]) in[rx].push_back(prs::Sample{int16_t(x.i), int16_t(x.q)});
      prs::DfeStats model_stats;
      prs::dfe_chirp(mp, state, in, model_out, model_stats);
      bool agree = model_stats.full_scale == own.sat && model_stats.blanked == own.blanked;
      for (unsigned rx = 0; rx < 16; ++rx) {
        agree = agree && model_out[rx].size() == out[rx].size();
        for (size_t m = 0; agree && m < out[rx].size(); ++m)
          agree = model_out[rx][m].i == out[rx][m].i && model_out[rx][m].q == out[rx][m].q;
        out[rx].resize(model_out[rx].size());
        for (size_t m = 0; m < out[rx].size(); ++m) out[rx][m] = Smp{model_out[rx][m].i, model_out[rx][m].q};
        notch[rx][0] = state.notch[rx][0];
        notch[rx][1] = state.notch[rx][1];
      }
      check(agree, "own reference agrees with the model on frame " + std::to_string(dfe.sof.frame) + " chirp " +
                       std::to_string(c));
      stats.sat += model_stats.full_scale;
      stats.blanked += model_stats.blanked;
      ++model_chirps;
    } else {
      for (unsigned rx = 0; rx < 16; ++rx) {
        state.notch[rx][0] = notch[rx][0];
        state.notch[rx][1] = notch[rx][1];
      }
      stats.sat += own.sat;
      stats.blanked += own.blanked;
      ++own_chirps;
    }
    size_t longest = 0;
    for (auto &o : out) longest = std::max(longest, o.size());
    for (size_t m = 0; m < longest; ++m) {
      for (unsigned chan = 0; chan < 4; ++chan) {
        if (out[4 * chan].size() <= m) continue;
        Vec v;
        v.kind = kData;
        v.slot = dfe.sof.slot;
        v.frame = dfe.sof.frame;
        v.half = dfe.sof.half;
        v.chan = chan;
        v.first = m == 0 && chan == 0;
        v.last = dfe.complete[c] && chan == 3 && m + 1 == out[4 * chan].size();
        for (unsigned l = 0; l < 4; ++l) v.smp[l] = out[4 * chan + l][m];
        dfe.expected.push_back(v);
      }
    }
  }
  dfe.expected.push_back(eof);
  dfe.expected_stats.push_back({eof, stats});
  ++dfe.frames;
  if (eof.status == kGood) ++dfe_frames_by_mode[p.dec];
  else ++aborted_by_reason[eof.reason & 31];
  total_sat += stats.sat;
  total_blanked += stats.blanked;
}

void dfe_input(const Vec &v) {
  if (v.kind == kSof) {
    check(!dfe.open, "capture SOF inside an open frame");
    dfe.open = true;
    dfe.sof = v;
    dfe.chirps.clear();
    dfe.complete.clear();
  } else if (v.kind == kEof) {
    check(dfe.open, "capture EOF outside a frame");
    dfe.open = false;
    dfe_frame_done(v);
  } else {
    check(dfe.open, "capture data outside a frame");
    if (v.first || dfe.chirps.empty()) {
      dfe.chirps.emplace_back(16);
      dfe.complete.push_back(false);
    }
    for (unsigned l = 0; l < 4; ++l) dfe.chirps.back()[4 * v.chan + l].push_back(v.smp[l]);
    if (v.last) dfe.complete.back() = true;
  }
}

std::string describe(const Vec &v) {
  char text[240];
  std::snprintf(text, sizeof text, "kind %u slot %u frame %u status %u reason %u half %u chan %u first %d last %d "
                "(%d,%d) (%d,%d) (%d,%d) (%d,%d)", v.kind, v.slot, v.frame, v.status, v.reason, v.half, v.chan,
                v.first, v.last, v.smp[0].i, v.smp[0].q, v.smp[1].i, v.smp[1].q, v.smp[2].i, v.smp[2].q, v.smp[3].i,
                v.smp[3].q);
  return text;
}

bool same(const Vec &a, const Vec &b) {
  if (a.kind != b.kind || a.slot != b.slot || a.frame != b.frame || a.half != b.half) return false;
  if (a.kind != kData) return a.status == b.status && a.reason == b.reason;
  if (a.chan != b.chan || a.first != b.first || a.last != b.last) return false;
  for (unsigned l = 0; l < 4; ++l)
    if (!(a.smp[l] == b.smp[l])) return false;
  return true;
}

void dfe_compare() {
  while (!dfe.expected.empty() && !dfe.seen.empty()) {
    const Vec e = dfe.expected.front(), s = dfe.seen.front();
    dfe.expected.pop_front();
    dfe.seen.pop_front();
    bool ok = same(e, s);
    check(ok, "dfe output vector " + std::to_string(dfe.vectors));
    if (!ok && failures <= 30) std::printf("  expected %s\n  seen     %s\n", describe(e).c_str(), describe(s).c_str());
    ++dfe.vectors;
    if (s.kind == kData) ++dfe.data_vectors;
  }
}

// sequencer stand-in
struct Seq {
  size_t next_plan = 0;
  size_t plans_at_reset = 0;
  int countdown = -1;
  size_t pending = 0;
  unsigned half = 0;
  bool abort_now = false;
  unsigned abort_frame = 0;
} seq;

std::vector<unsigned> plan_frame;  // frame number given to each plan

// source state
size_t beat_pos = 0;
unsigned gap_left = 0;
bool offering = false;
bool ing_reset_active = false;
unsigned ing_reset_left = 0;
bool core_reset_active = false;
unsigned core_reset_left = 0;
uint64_t ready_grace = kReadyGraceCycles;
unsigned cfg_pos = 64;

Vec read_cap() {
  Vec v;
  v.kind = dut->cap_kind;
  v.slot = dut->cap_slot;
  v.frame = dut->cap_frame;
  v.status = dut->cap_status;
  v.reason = dut->cap_reason;
  v.half = dut->cap_half;
  v.first = dut->cap_first;
  v.last = dut->cap_last;
  v.chan = dut->cap_chan;
  for (unsigned l = 0; l < 4; ++l) {
    uint32_t w = dut->cap_smp[l];
    v.smp[l].i = int16_t(w & 0xffff);
    v.smp[l].q = int16_t(w >> 16);
  }
  return v;
}

Vec read_out() {
  Vec v;
  v.kind = dut->out_kind;
  v.slot = dut->out_slot;
  v.frame = dut->out_frame;
  v.status = dut->out_status;
  v.reason = dut->out_reason;
  v.half = dut->out_half;
  v.first = dut->out_first;
  v.last = dut->out_last;
  v.chan = dut->out_chan;
  for (unsigned l = 0; l < 4; ++l) {
    uint32_t w = dut->out_smp[l];
    v.smp[l].i = int16_t(w & 0xffff);
    v.smp[l].q = int16_t(w >> 16);
  }
  return v;
}

void ingress_output(const Vec &v) {
  if (v.kind == kSof) {
    check(ingress.open == SIZE_MAX, "ingress SOF while a frame is open");
    check(!ingress.started.empty(), "ingress SOF without an accepted start");
    if (ingress.started.empty()) return;
    ingress.open = ingress.started.front();
    ingress.started.pop_front();
    const Plan &p = plans[ingress.open];
    check(v.slot == p.slot && v.frame == plan_frame[ingress.open], "ingress SOF tag of " + p.name);
    ingress.seen_beats = 0;
    ingress.half_beat = false;
  } else if (ingress.open == SIZE_MAX) {
    check(false, "ingress vector outside a frame");
  } else if (v.kind == kData) {
    const Plan &p = plans[ingress.open];
    size_t index = ingress.seen_beats;
    check(index < p.beats.size(), "ingress data past the frame end of " + p.name);
    if (index >= p.beats.size()) return;
    const Beat &b = beats[p.beats[index]];
    unsigned group = (b.user >> 3) & 1;
    unsigned chan = 2 * group + (ingress.half_beat ? 1 : 0);
    bool ok = v.chan == chan && v.slot == p.slot && v.frame == plan_frame[ingress.open];
    for (unsigned l = 0; l < 4; ++l) {
      uint32_t w = b.word[(ingress.half_beat ? 4 : 0) + l];
      ok = ok && v.smp[l].i == int16_t(w & 0xffff) && v.smp[l].q == int16_t(w >> 16);
    }
    ok = ok && v.first == (!ingress.half_beat && (b.user & 2)) && v.last == (ingress.half_beat && (b.user & 4));
    check(ok, "ingress data of " + p.name + " beat " + std::to_string(index));
    if (ingress.half_beat) ++ingress.seen_beats;
    ingress.half_beat = !ingress.half_beat;
  } else {
    const Plan &p = plans[ingress.open];
    check(v.status == p.status && v.reason == p.reason,
          "ingress EOF of " + p.name + " status " + std::to_string(v.status) + " reason " + std::to_string(v.reason));
    check(!ingress.half_beat, "ingress EOF after half a beat of " + p.name);
    if (p.exact)
      check(ingress.seen_beats == p.forwarded, "ingress beats of " + p.name + ": " +
                                                   std::to_string(ingress.seen_beats) + " of " +
                                                   std::to_string(p.forwarded));
    else
      check(ingress.seen_beats <= p.beats.size(), "ingress beats of " + p.name);
    ingress.open = SIZE_MAX;
  }
}

void set_profiles() {
  uint64_t loops = 0, thresh = 0;
  unsigned rl = 0, dec = 0, ntx = 0, dc = 0, bl = 0;
  for (unsigned s = 0; s < 4; ++s) {
    rl |= profiles[s].range_log2 << (4 * s);
    dec |= profiles[s].dec << (2 * s);
    ntx |= profiles[s].n_tx << (4 * s);
    dc |= profiles[s].dc_shift << (4 * s);
    bl |= profiles[s].blank_len << (4 * s);
    loops |= uint64_t(profiles[s].loops) << (10 * s);
    thresh |= uint64_t(profiles[s].blank_thresh) << (16 * s);
  }
  dut->prof_range_log2 = rl;
  dut->prof_dec = dec;
  dut->prof_n_tx = ntx;
  dut->prof_loops = loops;
  dut->prof_dc_shift = dc;
  dut->prof_blank_len = bl;
  dut->prof_blank_thresh = thresh;
}

void drive_beat() {
  if (beat_pos < beats.size() && gap_left == 0) {
    const Beat &b = beats[beat_pos];
    dut->s_axis_tvalid = 1;
    for (unsigned w = 0; w < 8; ++w) dut->s_axis_tdata[w] = b.word[w];
    dut->s_axis_tuser = b.user;
    offering = true;
  } else {
    dut->s_axis_tvalid = 0;
    offering = false;
  }
}

void core_rise() {
  // sample the core-domain outputs of the cycle that ends
  if (dut->core_rst_n) {
    if (dut->cap_valid) {
      Vec v = read_cap();
      ingress_output(v);
      dfe_input(v);
    }
    if (dut->out_valid) {
      dfe.seen.push_back(read_out());
      dfe_compare();
    }
    if (dut->stats_valid) {
      check(!dfe.expected_stats.empty(), "stats without an expected frame");
      if (!dfe.expected_stats.empty()) {
        auto e = dfe.expected_stats.front();
        dfe.expected_stats.pop_front();
        check(dut->stats_slot == e.first.slot && dut->stats_frame == e.first.frame && dut->stats_sat == e.second.sat &&
                  dut->stats_blank == e.second.blanked,
              "stats of frame " + std::to_string(e.first.frame) + ": sat " + std::to_string(dut->stats_sat) + "/" +
                  std::to_string(e.second.sat) + " blanked " + std::to_string(dut->stats_blank) + "/" +
                  std::to_string(e.second.blanked));
      }
    }
    if (dut->err_valid) ingress.seen_log.push_back({dut->err_reason, dut->err_frame});
    check(!dut->ecc_event, "no ecc event expected");
  }
  dut->core_clk = 1;
  dut->eval();
  ++core_cycle;

  // sequencer stand-in, answers in the cycle of the request or up to two later
  dut->start_done = 0;
  dut->abort_valid = 0;
  if (dut->core_rst_n && dut->start_req) {
    check(seq.countdown < 0, "start request while one is open");
    size_t index = seq.next_plan++;
    check(index < plans.size(), "start request without a frame");
    if (index >= plans.size()) index = plans.size() - 1;
    seq.pending = index;
    unsigned expected_frame = unsigned(index - seq.plans_at_reset);
    check(dut->start_frame == expected_frame, "start request frame " + std::to_string(dut->start_frame) +
                                                  " expected " + std::to_string(expected_frame));
    plan_frame[index] = dut->start_frame;
    seq.countdown = int(rng() % 3);
  } else if (seq.countdown > 0) {
    --seq.countdown;
  }
  if (seq.countdown == 0 && dut->core_rst_n) {
    const Plan &p = plans[seq.pending];
    dut->start_done = 1;
    dut->start_accept = p.accept;
    dut->start_slot = p.slot;
    dut->start_half = seq.half;
    if (p.accept) {
      seq.half ^= 1;
      ingress.started.push_back(seq.pending);
    }
    seq.countdown = -1;
  }
  if (seq.abort_now) {
    dut->abort_valid = 1;
    dut->abort_frame = seq.abort_frame;
    dut->abort_reason = kChirpTimeout;
    seq.abort_now = false;
  }

  // i/q table writes after each core reset
  dut->cfg_valid = 0;
  if (dut->core_rst_n && cfg_pos < 64) {
    unsigned slot = cfg_pos / 16, word = cfg_pos % 16;
    dut->cfg_valid = 1;
    dut->cfg_slot = slot;
    dut->cfg_addr = word;
    dut->cfg_data = (uint32_t(uint16_t(iq_b[slot][word])) << 16) | uint16_t(iq_a[slot][word]);
    ++cfg_pos;
  }

  if (core_reset_active) {
    if (core_reset_left == 0) {
      dut->core_rst_n = 1;
      dut->enable = 1;
      core_reset_active = false;
      cfg_pos = 0;
      ready_grace = 0;
    } else {
      --core_reset_left;
    }
  }
  dut->eval();
}

void start_core_reset(size_t current) {
  dut->core_rst_n = 0;
  dut->enable = 0;
  core_reset_active = true;
  core_reset_left = 5;
  // the open frame and everything queued in the core domain is gone
  plans[current].killed = true;
  seq.countdown = -1;
  seq.plans_at_reset = current + 1;
  seq.next_plan = current + 1;
  ingress.started.clear();
  ingress.open = SIZE_MAX;
  dfe.open = false;
  dfe.discarded += dfe.expected.size() + dfe.seen.size();
  dfe.expected.clear();
  dfe.seen.clear();
  dfe.expected_stats.clear();
}

void ing_rise() {
  bool handshake = offering && dut->s_axis_tready;
  if (dut->ing_rst_n && dut->core_rst_n && !dut->s_axis_tready && !ing_reset_active && !core_reset_active)
    check(ready_grace < kReadyGraceCycles, "s_axis_tready low outside reset and handshake");
  if (offering && dut->ing_rst_n) ++checks;

  dut->ing_clk = 1;
  dut->eval();
  ++ing_cycle;
  ++ready_grace;

  if (ing_reset_active) {
    if (ing_reset_left == 0) {
      dut->ing_rst_n = 1;
      ing_reset_active = false;
      ready_grace = 0;
    } else {
      --ing_reset_left;
    }
  }

  if (handshake) {
    const Beat &b = beats[beat_pos];
    const Plan &p = plans[b.frame];
    size_t within = beat_pos - p.beats.front();
    ++beat_pos;
    if (p.action != kActNone && within == p.action_beat) {
      if (p.action == kActSeqAbort) {
        seq.abort_now = true;
        seq.abort_frame = plan_frame[b.frame];
      } else if (p.action == kActIngReset) {
        dut->ing_rst_n = 0;
        ing_reset_active = true;
        ing_reset_left = 4;
        // the rest of the frame is never sent, the next frame start waits for the release
        while (beat_pos < beats.size() && beats[beat_pos].frame == b.frame) ++beat_pos;
        if (beat_pos < beats.size()) beats[beat_pos].gap = 0;
      } else if (p.action == kActCoreReset) {
        start_core_reset(size_t(b.frame));
      }
    }
    if (beat_pos < beats.size()) gap_left = beats[beat_pos].gap;
  } else if (!offering && gap_left > 0) {
    --gap_left;
  }
  drive_beat();
  if (ing_reset_active) {
    // the source keeps offering the next frame start through the reset
    dut->s_axis_tvalid = beat_pos < beats.size();
  }
  dut->eval();
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  dut = std::make_unique<Vprs_dfe_tb>();

  for (unsigned s = 0; s < 4; ++s)
    for (unsigned rx = 0; rx < 16; ++rx) {
      iq_a[s][rx] = int16_t(16384 + int(rng() % 4001) - 2000);
      iq_b[s][rx] = int16_t(int(rng() % 3001) - 1500);
    }
  build_plan();
  plan_frame.assign(plans.size(), 0);

  set_profiles();
  dut->ing_clk = 0;
  dut->core_clk = 0;
  dut->ing_rst_n = 0;
  dut->core_rst_n = 0;
  dut->enable = 0;
  dut->s_axis_tvalid = 0;
  dut->eval();

  uint64_t t_core = kCoreHalfPs, t_ing = kIngHalfPs;
  bool core_level = false, ing_level = false;
  unsigned reset_cycles = 0;
  bool source_on = false;
  uint64_t idle_core = 0;
  cfg_pos = 64;
  while (true) {
    if (core_cycle > kWatchdogCycles) {
      check(false, "cycle watchdog");
      break;
    }
    if (t_core <= t_ing) {
      core_level = !core_level;
      if (core_level) {
        core_rise();
        if (reset_cycles < 10 && ++reset_cycles == 10) {
          dut->core_rst_n = 1;
          dut->ing_rst_n = 1;
          dut->enable = 1;
          cfg_pos = 0;
          ready_grace = 0;
        }
      } else {
        dut->core_clk = 0;
        dut->eval();
      }
      t_core += kCoreHalfPs;
    } else {
      ing_level = !ing_level;
      if (ing_level) {
        if (reset_cycles >= 10 && cfg_pos >= 64) source_on = true;
        if (source_on) ing_rise();
        else {
          dut->ing_clk = 1;
          dut->eval();
          ++ing_cycle;
          ++ready_grace;
        }
      } else {
        dut->ing_clk = 0;
        dut->eval();
      }
      t_ing += kIngHalfPs;
    }
    if (beat_pos < beats.size() || offering || dut->out_valid || dut->cap_valid) idle_core = core_cycle;
    if (beat_pos >= beats.size() && !offering) {
      if (core_cycle > idle_core + 4000) break;
    }
  }

  // error log: the framing reasons in plan order with their frame numbers, plus the stray beats
  {
    std::vector<std::pair<unsigned, unsigned>> expected;
    for (size_t k = 0; k < plans.size(); ++k) {
      const Plan &p = plans[k];
      if (p.killed || !p.accept) continue;
      if (p.log) expected.push_back({p.reason, plan_frame[k]});
      if (p.stray) expected.push_back({kChirpCount, plan_frame[k]});
    }
    check(expected == ingress.seen_log, "ingress error log (" + std::to_string(ingress.seen_log.size()) + " entries, " +
                                            std::to_string(expected.size()) + " expected)");
    for (size_t k = 0; k < std::max(expected.size(), ingress.seen_log.size()); ++k) {
      if (k < expected.size() && k < ingress.seen_log.size() && expected[k] == ingress.seen_log[k]) continue;
      std::printf("  log %zu expected %s seen %s\n", k,
                  k < expected.size() ? (std::to_string(expected[k].first) + "/" + std::to_string(expected[k].second)).c_str() : "-",
                  k < ingress.seen_log.size() ? (std::to_string(ingress.seen_log[k].first) + "/" + std::to_string(ingress.seen_log[k].second)).c_str() : "-");
    }
  }
  check(dfe.expected.empty() && dfe.seen.empty(), "dfe output drained (" + std::to_string(dfe.expected.size()) +
                                                      " expected and " + std::to_string(dfe.seen.size()) +
                                                      " seen left)");
  check(dfe.expected_stats.empty(), "every frame's stats seen");
  check(ingress.open == SIZE_MAX && ingress.started.empty(), "every accepted frame closed at the ingress");
  if (ingress.open != SIZE_MAX)
    std::printf("  open at the ingress: plan %zu (%s), %zu of %zu beats\n", ingress.open, plans[ingress.open].name.c_str(),
                ingress.seen_beats, plans[ingress.open].beats.size());
  check(beat_pos == beats.size(), "every beat sent");
  for (unsigned d = 0; d < 3; ++d)
    check(dfe_frames_by_mode[d] >= 3, "good frames with D = " + std::to_string(1u << d));

  std::printf("dfe smoke: %zu frames planned, %llu DFE frames checked (D=1 %u, D=2 %u, D=4 %u good), %llu vectors "
              "(%llu data) compared, %llu dropped at the core reset\n",
              plans.size(), (unsigned long long)dfe.frames, dfe_frames_by_mode[0], dfe_frames_by_mode[1],
              dfe_frames_by_mode[2], (unsigned long long)dfe.vectors, (unsigned long long)dfe.data_vectors,
              (unsigned long long)dfe.discarded);
  std::printf("dfe smoke: %llu whole chirps from the model, %llu cut chirps from the own reference\n",
              (unsigned long long)model_chirps, (unsigned long long)own_chirps);
  check(prs::dfe_filters_available(), "model coefficient table present");
  std::printf("dfe smoke: aborted frames by reason:");
  for (unsigned r = 0; r < 32; ++r)
    if (aborted_by_reason[r]) std::printf(" %u:%u", r, aborted_by_reason[r]);
  std::printf(", %zu minor errors logged, %llu full-scale and %llu blanked samples\n", ingress.seen_log.size(),
              (unsigned long long)total_sat, (unsigned long long)total_blanked);
  for (unsigned r : {kGroupOrder, kChirpStart, kChirpEnd, kSampleCount, kChirpCount, kFrameStart, kChirpTimeout,
                     kIngressReset})
    check(aborted_by_reason[r] > 0, "an aborted frame with reason " + std::to_string(r));
  check(total_sat > 0 && total_blanked > 0, "blanking and full-scale counts exercised");
  std::printf("dfe smoke: %llu checks, %d failures, %llu core cycles, %llu ingress cycles\n",
              (unsigned long long)checks, failures, (unsigned long long)core_cycle, (unsigned long long)ing_cycle);
  dut->final();
  prs_tb::write_coverage(Verilated::threadContextp());
  dut.reset();
  std::printf(failures == 0 ? "PASS test-dfe\n" : "FAIL test-dfe\n");
  return failures == 0 ? 0 : 1;
}
