#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <set>

#include "top_abort_matrix.h"

namespace prs_tb {

namespace {

enum class Source { Framing, Timeout, Overrun, Ecc, Axi, SteerCrc, Watchdog };

const char *source_name(Source source) {
  switch (source) {
    case Source::Framing: return "framing error";
    case Source::Timeout: return "chirp timeout";
    case Source::Overrun: return "capture overrun";
    case Source::Ecc: return "uncorrectable ECC";
    case Source::Axi: return "AXI error response";
    case Source::SteerCrc: return "steering CRC";
    default: return "frame watchdog";
  }
}

bool is_major(Source source) {
  return source == Source::Ecc || source == Source::Axi || source == Source::SteerCrc || source == Source::Watchdog;
}

struct Cell {
  Source source;
  Traffic state;          // class of the traffic that marks the state
  bool previous = false;  // the state is the previous frame's, the victim is being captured
  std::string note;       // variant within the source
};

std::string state_name(const Cell &cell) {
  std::string text = cell.previous ? "capture while the previous frame is in " : "";
  switch (cell.state) {
    case Traffic::Capture: return "mid-chirp";
    case Traffic::DopplerRead: return text + "corner turn";
    case Traffic::DopplerWrite: return text + "Doppler write-back";
    case Traffic::Gather: return text + "gather";
    case Traffic::Steer: return text + "beamforming";
    case Traffic::Ring: return text + "ring write";
    case Traffic::Commit: return "commit check";
    default: return text + "other";
  }
}

// the --seed of the run, which failure lines must name
uint64_t run_seed() {
  std::ifstream file("/proc/self/cmdline", std::ios::binary);
  std::vector<std::string> args;
  std::string arg;
  while (std::getline(file, arg, '\0')) args.push_back(arg);
  for (size_t k = 0; k + 1 < args.size(); ++k)
    if (args[k] == "--seed") return std::strtoull(args[k + 1].c_str(), nullptr, 0);
  return 1;
}

struct Outcome {
  std::string cell;
  uint16_t frame = 0;
  unsigned failures = 0;
};

// one matrix run: the frames, the port log and the outcome of every cell
class Matrix {
 public:
  Matrix(Bench &bench, const std::string &name, const prs::Profile &profile)
      : b(bench), env(bench.env), name(name), seed(run_seed()) {
    setups.push_back(prepare_slot(profile, b.host.layout.steer(0)));
    log = std::make_unique<PortLog>(b, setups.front().profile);
    env.failure_note = "case " + name + ", seed " + std::to_string(seed);
  }
  Bench &b;
  Env &env;
  std::string name;
  uint64_t seed;
  std::deque<SlotSetup> setups;
  std::unique_ptr<PortLog> log;
  std::vector<Outcome> outcomes;
  std::vector<uint16_t> victims;
  std::map<uint16_t, uint64_t> abort_cycle;
  std::map<uint16_t, uint64_t> released;   // end of a hold on the frame's responses
  std::map<uint16_t, uint64_t> port_open;  // end of a hold on AWREADY and WREADY
  unsigned good = 0;
  unsigned axi_errors = 0;
  uint64_t next_scene = 0;
  unsigned slot = 0;          // slot of the good frames, setups[slot] its setup

  const SlotSetup &setup() const { return setups[slot]; }

  // keeps the ring drained while waiting
  bool run(const std::function<bool()> &cond, uint64_t limit) {
    const uint64_t start = env.core_cycle;
    while (!cond()) {
      if (env.core_cycle - start >= limit) return false;
      env.run_core(256);
      if ((env.core_cycle & 1023) < 256) b.service();
    }
    return true;
  }

  bool pending(uint16_t frame) const {
    for (const Expect &e : b.expected)
      if (e.frame == frame) return true;
    return false;
  }

  // a scene whose frame gives the model at least `least` detections
  Scene scene(unsigned least) {
    Scene s;
    for (unsigned attempt = 0; attempt < 12; ++attempt) {
      s = simple_scene(40000 + seed * 1000 + next_scene++, 3);
      const FrameSamples samples = make_frame(setup().profile, s);
      const prs::FrameOutput out = prs::run_frame(setup().profile, setup().steer, frame_chirps(samples), 0, 0);
      if (out.detection_records.size() >= least) return s;
    }
    env.check(false, name + ": no scene found with the detections the case needs (seed " + std::to_string(seed) + ")");
    return s;
  }

  uint16_t push_good(const std::string &label, unsigned least = 2) {
    good++;
    return b.push_good(slot, setup(), scene(least), label);
  }

  void begin(const Cell &cell, uint16_t victim) {
    env.failure_note = "case " + name + ", " + source_name(cell.source) + (cell.note.empty() ? "" : " (" + cell.note + ")") +
                       " during " + state_name(cell) + ", frame " + std::to_string(victim) + ", seed " + std::to_string(seed);
    outcomes.push_back(Outcome{std::string(source_name(cell.source)) + (cell.note.empty() ? "" : " (" + cell.note + ")") +
                                   " x " + state_name(cell),
                               victim, env.failures});
    victims.push_back(victim);
  }

  void end() {
    outcomes.back().failures = env.failures - outcomes.back().failures;
    env.failure_note = "case " + name + ", seed " + std::to_string(seed);
  }

  std::string who(const Cell &cell, uint16_t frame) const {
    return std::string(source_name(cell.source)) + " during " + state_name(cell) + ", frame " + std::to_string(frame);
  }

  // the abort shows on the error pair; its log entry names the frame and the reason
  bool wait_abort(const Cell &cell, uint16_t victim, unsigned reason, uint64_t limit) {
    const bool major = is_major(cell.source);
    const bool seen = run([&] { return major ? log->major_rise != 0 : log->minor_rise != 0; }, limit);
    env.check(seen, who(cell, victim) + ": " + (major ? "err_major" : "err_minor") + " raised within " +
                        std::to_string(limit) + " cycles");
    if (!seen) return false;
    abort_cycle[victim] = major ? log->major_rise : log->minor_rise;
    const uint32_t last = b.reg(major ? PRS_ERR_LAST_MAJOR : PRS_ERR_LAST_MINOR);
    env.check((last & PRS_ERR_REASON_MASK) == reason && uint16_t(last >> PRS_ERR_FRAME_SHIFT) == victim,
              who(cell, victim) + ": ERR_LAST_" + (major ? "MAJOR " : "MINOR ") + reason_name(reason) + " of frame " +
                  std::to_string(victim) + " (" + hex(last) + ")");
    return true;
  }

  // the frame record rewritten after an abort that found it written but not published
  void check_rewrite(const Cell &cell, uint16_t victim) {
    const Layout &l = b.host.layout;
    auto it = log->bursts.find(victim);
    if (it == log->bursts.end()) {
      env.check(false, who(cell, victim) + ": ring writes of the frame seen");
      return;
    }
    std::set<uint32_t> indices;
    for (const PortBurst &burst : it->second)
      if (burst.kind == Traffic::Ring)
        for (unsigned k = 0; k < burst.beats; ++k) indices.insert(uint32_t((burst.addr - l.ring_base) / 32 + k) % l.ring_size);
    uint32_t record = 0;
    unsigned starts = 0;
    for (uint32_t index : indices)
      if (!indices.count((index + l.ring_size - 1) % l.ring_size)) {
        record = index;
        starts++;
      }
    if (starts != 1) {
      env.check(false, who(cell, victim) + ": the frame's ring writes form one run of records (" + std::to_string(starts) + " runs)");
      return;
    }
    std::vector<const PortBurst *> writes;
    for (const PortBurst &burst : it->second)
      if (burst.kind == Traffic::Ring && burst.addr == l.ring_base + 32ull * record) writes.push_back(&burst);
    const uint64_t abort = abort_cycle.count(victim) ? abort_cycle[victim] : 0;
    if (writes.empty() || !abort) {
      env.check(false, who(cell, victim) + ": frame record write and abort cycle seen");
      return;
    }
    // the error pair rises a few cycles after the abort report
    if (writes[0]->issued + 4 >= abort) {
      std::printf("  %s: frame record %u first written at cycle %llu, after the abort at %llu, no rewrite needed\n",
                  who(cell, victim).c_str(), record, (unsigned long long)writes[0]->issued, (unsigned long long)abort);
      return;
    }
    const bool twice = writes.size() == 2;
    env.check(twice, who(cell, victim) + ": frame record " + std::to_string(record) + " written at cycle " +
                         std::to_string(writes[0]->issued) + " before the abort at " + std::to_string(abort) +
                         " is written again, exactly once (" + std::to_string(writes.size()) + " writes)");
    if (writes.size() < 2) return;
    env.check(writes[0]->answered && writes[1]->issued > writes[0]->answered,
              who(cell, victim) + ": second frame record write at cycle " + std::to_string(writes[1]->issued) +
                  " after the first one's response at " + std::to_string(writes[0]->answered));
    std::printf("  %s: pending abort, frame record %u written at %llu, abort at %llu, rewritten at %llu\n",
                who(cell, victim).c_str(), record, (unsigned long long)writes[0]->issued, (unsigned long long)abort,
                (unsigned long long)writes[1]->issued);
  }

  // While a frame is captured, the Doppler port holds at most 6 write IDs and 8 of the 16 stay free
  // for capture (reset value of AXI_CAPTURE). A burst granted before the capture began may still
  // be in flight, so only bursts issued 1,000 cycles or more into a capture are counted.
  void check_capture_reserve() {
    std::vector<uint64_t> doppler_issued, doppler_answered, other_issued, other_answered;
    std::vector<std::pair<uint64_t, uint64_t>> captures;
    for (const auto &entry : log->bursts) {
      uint64_t first = 0, last = 0;
      for (const PortBurst &burst : entry.second) {
        if (!burst.write) continue;
        if (burst.kind == Traffic::Capture) {
          if (!first) first = burst.issued;
          last = std::max(last, burst.issued);
          continue;
        }
        const uint64_t answered = burst.answered ? burst.answered : UINT64_MAX;
        other_issued.push_back(burst.issued);
        other_answered.push_back(answered);
        if (burst.kind == Traffic::DopplerWrite) {
          doppler_issued.push_back(burst.issued);
          doppler_answered.push_back(answered);
        }
      }
      if (first) captures.emplace_back(first + 1000, last);
    }
    for (auto *v : {&doppler_issued, &doppler_answered, &other_issued, &other_answered}) std::sort(v->begin(), v->end());
    auto in_flight = [](const std::vector<uint64_t> &issued, const std::vector<uint64_t> &answered, uint64_t t) {
      return size_t(std::upper_bound(issued.begin(), issued.end(), t) - issued.begin()) -
             size_t(std::upper_bound(answered.begin(), answered.end(), t) - answered.begin());
    };
    size_t doppler_peak = 0, other_peak = 0;
    uint64_t doppler_at = 0, other_at = 0;
    for (uint64_t t : other_issued) {
      bool capturing = false;
      for (const auto &window : captures) capturing |= t >= window.first && t <= window.second;
      if (!capturing) continue;
      const size_t doppler = in_flight(doppler_issued, doppler_answered, t);
      const size_t other = in_flight(other_issued, other_answered, t);
      if (doppler > doppler_peak) {
        doppler_peak = doppler;
        doppler_at = t;
      }
      if (other > other_peak) {
        other_peak = other;
        other_at = t;
      }
    }
    env.check(doppler_peak <= 6, name + ": at most 6 Doppler write bursts in flight during a capture (peak " +
                                     std::to_string(doppler_peak) + " at cycle " + std::to_string(doppler_at) + ")");
    env.check(other_peak <= 8, name + ": at most 8 Doppler and ring write bursts in flight during a capture (peak " +
                                   std::to_string(other_peak) + " at cycle " + std::to_string(other_at) + ")");
  }

  // after the last frame: counters, no unit busy, no burst of an aborted frame left or issued late
  void finish(unsigned extra_aborted = 0) {
    env.failure_note = "case " + name + ", seed " + std::to_string(seed);
    push_good("first frame after the matrix");
    push_good("second frame after the matrix");
    b.wait_frames(1500000);
    env.run_core(2000);
    b.check_reg(PRS_FRAMES_ABORTED, uint32_t(victims.size() + extra_aborted), name + ": FRAMES_ABORTED");
    b.check_reg(PRS_FRAMES_DONE, good, name + ": FRAMES_DONE");
    b.check_reg(PRS_FRAMES_DROPPED, 0, name + ": FRAMES_DROPPED");
    b.check_reg(PRS_AXI_ERRORS, axi_errors, name + ": AXI_ERRORS");
    const uint32_t status = b.reg(PRS_STATUS);
    env.check(!(status & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)), name + ": no capture or processing busy when idle (STATUS " +
                                                                         hex(status) + ")");
    for (uint16_t victim : victims) {
      env.check(log->in_flight(victim) == 0, name + ": no burst of aborted frame " + std::to_string(victim) + " in flight (" +
                                                 std::to_string(log->in_flight(victim)) + ")");
      if (!abort_cycle.count(victim)) continue;
      // requests offered before the abort may wait for IDs that held responses keep, and bursts that prs_axi
      // took before the abort leave only when AWREADY returns
      const uint64_t from = std::max({abort_cycle[victim], released[victim], port_open[victim]});
      uint64_t late = 0;
      std::string detail;
      for (const PortBurst &burst : log->bursts[victim])
        if (burst.kind != Traffic::Ring && burst.issued > from + 2000 && ++late <= 3)
          detail += std::string(", ") + traffic_name(burst.kind) + " " + hex(burst.addr) + " at " + std::to_string(burst.issued);
      env.check(late == 0, name + ": no burst of aborted frame " + std::to_string(victim) +
                               " other than ring writes issued more than 2,000 cycles after its abort at " +
                               std::to_string(abort_cycle[victim]) + ", the release of held responses at " +
                               std::to_string(released[victim]) + " or the end of the write-port hold at " +
                               std::to_string(port_open[victim]) + " (" + std::to_string(late) + detail + ")");
    }
    uint64_t slowest = 0;
    for (const auto &entry : log->bursts) {
      if (std::find(victims.begin(), victims.end(), entry.first) != victims.end()) continue;
      uint64_t ring = 0;
      for (const PortBurst &burst : entry.second)
        if (burst.kind == Traffic::Ring) ring = std::max(ring, burst.answered);
      const uint64_t end = log->capture_end(entry.first);
      if (ring > end && end) slowest = std::max(slowest, ring - end);
    }
    std::printf("  %s: good frames take at most %llu cycles from their last capture response to their last ring response\n",
                name.c_str(), (unsigned long long)slowest);
    check_capture_reserve();
    std::printf("  %s: at most %u Doppler and ring write bursts in flight, at cycle %llu\n", name.c_str(), log->other_writes_peak,
                (unsigned long long)log->other_writes_peak_cycle);
    if (log->ready_low_cycles)
      std::printf("  %s: s_axis_tready low for %llu ingress cycles, the first at core cycle %llu while frame %d was fed\n", name.c_str(),
                  (unsigned long long)log->ready_low_cycles, (unsigned long long)log->ready_low_first, log->ready_low_frame);
    b.check_src_ready(name);
    std::printf("  %s matrix, seed %llu:\n", name.c_str(), (unsigned long long)seed);
    for (const Outcome &o : outcomes)
      std::printf("    %-72s frame %5u  %s\n", o.cell.c_str(), o.frame, o.failures ? "FAIL" : "pass");
  }
};

uint8_t pick_resp(uint64_t seed, unsigned k) { return ((seed + k) & 1) ? 2 : 3; }

prs::Profile matrix_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  p.n_az = 8;
  p.n_el = 4;
  return p;
}

// Sources that abort the frame being captured, each while the frame before it is held in one
// processing state. The previous frame's responses of that state are held, so the abort arrives
// inside the state whatever the memory timing. Without --opt all=1 each source runs in one state,
// which the seed picks.
void capture_matrix(Bench &b, const std::string &name, const std::vector<Source> &sources) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = matrix_profile();
  p.chirp_timeout = 4000;
  Matrix m(b, name, p);
  if (!b.bring_up(0, m.setup())) return;
  const prs::Profile &q = m.setup().profile;
  const unsigned per_chirp = 2 * q.R * q.D;
  const uint64_t stretch = 25000;

  std::vector<Cell> cells;
  const Traffic states[] = {Traffic::DopplerRead, Traffic::Steer, Traffic::Ring};
  for (unsigned s = 0; s < 3; ++s)
    for (unsigned n = 0; n < sources.size(); ++n)
      if (case_option("all", 0) || (n + m.seed) % 3 == s) cells.push_back(Cell{sources[n], states[s], true, ""});
  // without --opt all=1 a matrix of several sources runs one cell, chosen by the seed
  if (!case_option("all", 0) && cells.size() > 2) cells = {cells[m.seed % cells.size()]};
  const unsigned only = case_option("cell", 0);
  std::map<Source, unsigned> uses;

  for (unsigned k = 0; k < cells.size(); ++k) {
    // variants of a source rotate over its cells and the seed
    const unsigned use = unsigned(m.seed) + uses[cells[k].source]++;
    if (only && k + 1 != only) continue;
    Cell cell = cells[k];
    const uint16_t previous = m.push_good("frame before " + std::string(source_name(cell.source)) + " during " +
                                          state_name(cell));
    m.log->hold_from_first(previous, cell.state, stretch);
    const std::string state = state_name(cell);
    env.failure_note = "case " + m.name + ", " + source_name(cell.source) + " during " + state + ", frame " +
                       std::to_string(b.next_frame) + ", seed " + std::to_string(m.seed);
    env.check(m.run([&] { return m.log->count(previous, cell.state) > 0; }, 600000),
              m.name + ": frame " + std::to_string(previous) + " reached its " + traffic_name(cell.state) + " (" + state + ")");
    m.log->clear_errors();

    // the victim
    const uint16_t victim = b.next_frame++;
    FrameSamples frame = make_frame(q, m.scene(2));
    std::vector<Beat> beats = frame_beats(frame);
    unsigned reason = 0;
    unsigned ecc_ram = 0;
    switch (cell.source) {
      case Source::Framing: {
        const unsigned variant = use % 4;
        if (variant == 0) {
          beats[2 * per_chirp + 21].user ^= TUSER_GROUP;
          reason = PRS_RSN_GROUP_ORDER;
          cell.note = "group bit";
        } else if (variant == 1) {
          beats[2 * per_chirp + 20].user |= TUSER_CHIRP_START;
          reason = PRS_RSN_CHIRP_START;
          cell.note = "chirp start mid-chirp";
        } else if (variant == 2) {
          beats[3 * per_chirp - 1].user &= uint8_t(~TUSER_CHIRP_END);
          reason = PRS_RSN_CHIRP_END;
          cell.note = "chirp end missing";
        } else {
          beats[2 * per_chirp + 101].user |= TUSER_CHIRP_END;
          beats.erase(beats.begin() + 2 * per_chirp + 102, beats.begin() + 3 * per_chirp);
          reason = PRS_RSN_SAMPLE_COUNT;
          cell.note = "short chirp";
        }
        break;
      }
      case Source::Timeout:
        beats.resize(2 * per_chirp + 2 * 40);
        reason = PRS_RSN_CHIRP_TIMEOUT;
        break;
      case Source::Overrun:
        reason = PRS_RSN_CAPTURE_OVR;
        break;
      case Source::Ecc:
        reason = PRS_RSN_ECC_DATA;
        // A delay-line word can hold no sample and then aborts no frame, so the delay lines are
        // left to the ECC cases, which expect that.
        ecc_ram = (use & 1) ? PRS_RAM_CUBE_BUF : PRS_RAM_RFFT_REO;
        cell.note = ecc_ram == PRS_RAM_CUBE_BUF ? "cube writer buffer" : "range FFT reorder buffer";
        break;
      case Source::Axi:
        reason = PRS_RSN_AXI_RESP;
        cell.note = pick_resp(use, 0) == 2 ? "SLVERR on a cube write" : "DECERR on a cube write";
        m.log->place(victim, Traffic::Capture, 8 + unsigned(env.rng() % 400), pick_resp(use, 0));
        m.axi_errors++;
        break;
      default:
        break;
    }
    m.begin(cell, victim);
    push_beats(env.src, beats);
    b.expect_closed(victim, 0, prs::kAborted, reason, m.who(cell, victim));
    if (cell.source == Source::Overrun) {
      env.axi.cfg.hold_from = env.core_cycle + 2500;
      env.axi.cfg.hold_until = env.core_cycle + 9500;
      m.port_open[victim] = env.axi.cfg.hold_until;
    }
    if (cell.source == Source::Ecc) {
      env.check(m.run([&] { return m.log->count(victim, Traffic::Capture) > 0; }, 100000),
                m.who(cell, victim) + ": capture of the frame started");
      env.apb.write(PRS_ECC_INJECT, PRS_ECC_ARM | PRS_ECC_DOUBLE | ecc_ram);
    }
    if (m.wait_abort(cell, victim, reason, 120000)) {
      const uint64_t at = m.abort_cycle[victim];
      const bool inside = m.log->hold.until && at < m.log->hold.until;
      env.check(inside, m.who(cell, victim) + ": abort at cycle " + std::to_string(at) + " while frame " +
                            std::to_string(previous) + " is held in its " + traffic_name(cell.state) + " up to " +
                            std::to_string(m.log->hold.until));
    }
    if (cell.source == Source::Axi)
      env.check(m.log->fault.cycle != 0, m.who(cell, victim) + ": error response given to cube write " +
                                              std::to_string(m.log->fault.nth) + " of the frame");
    // the frame after the abort, pushed while the previous frame is still held
    env.run_until([&] { return env.src.queue.empty(); }, 200000);
    uint64_t last_answer = 0;
    for (const PortBurst &burst : m.log->bursts[victim]) last_answer = std::max(last_answer, burst.answered);
    std::printf("  %s: frame %u has %u bursts in flight, last answered at cycle %llu; next frame starts at %llu\n",
                m.who(cell, victim).c_str(), victim, m.log->in_flight(victim), (unsigned long long)last_answer,
                (unsigned long long)env.core_cycle);
    m.push_good("frame after " + m.who(cell, victim));
    b.wait_frames(800000);
    m.log->hold = PortLog::Hold();
    m.end();
  }
  m.finish();
}

// AXI error responses on each traffic class and a steering-matrix CRC mismatch, each in the victim's
// own processing state, with a good frame captured behind it
void process_matrix(Bench &b) {
  Env &env = b.env;
  b.full = true;
  Matrix m(b, "abort_process", matrix_profile());
  if (!b.bring_up(0, m.setup())) return;
  const prs::Profile &q = m.setup().profile;
  const unsigned only = case_option("cell", 0);

  struct Step {
    Cell cell;
    unsigned least;   // detections the victim needs
    uint64_t delay;   // response delay of the faulted write
  };
  const std::vector<Step> steps = {
      {{Source::Axi, Traffic::DopplerRead, false, ""}, 1, 0},
      {{Source::Axi, Traffic::DopplerWrite, false, ""}, 1, 0},
      {{Source::Axi, Traffic::Gather, false, ""}, 2, 0},
      {{Source::Axi, Traffic::Steer, false, ""}, 2, 0},
      {{Source::SteerCrc, Traffic::Steer, false, ""}, 2, 0},
      {{Source::Axi, Traffic::Ring, false, "detection record, response after the frame record"}, 3, 3000},
      {{Source::Axi, Traffic::Ring, false, "frame record, after the detection records"}, 2, 0},
  };
  // without --opt all=1 every third step runs, the third chosen by the seed
  const bool all = case_option("all", 0) != 0;
  for (unsigned k = 0; k < steps.size(); ++k) {
    if (only && k + 1 != only) continue;
    if (!only && !all && (k + m.seed) % 3) continue;
    Cell cell = steps[k].cell;
    m.log->clear_errors();
    const uint16_t victim = b.next_frame;
    unsigned reason = PRS_RSN_AXI_RESP;
    if (cell.source == Source::Axi) {
      unsigned nth = 1;
      if (cell.state == Traffic::DopplerRead || cell.state == Traffic::DopplerWrite) nth = 1 + unsigned(env.rng() % 24);
      if (cell.state == Traffic::Gather) nth = 1 + unsigned(env.rng() % 2);
      if (cell.state == Traffic::Steer) nth = 1 + unsigned(env.rng() % 4);
      const uint8_t resp = pick_resp(m.seed, k);
      m.log->place(victim, cell.state, nth, resp, steps[k].delay);
      m.log->fault.frame_record = cell.state == Traffic::Ring && !steps[k].delay;
      if (cell.note.empty()) cell.note = std::string(resp == 2 ? "SLVERR" : "DECERR") + " on " + traffic_name(cell.state) + " " +
                                         std::to_string(nth);
      m.axi_errors++;
    } else {
      reason = PRS_RSN_STEER_CRC;
    }
    m.begin(cell, victim);
    b.next_frame++;
    FrameSamples frame = make_frame(q, m.scene(steps[k].least));
    push_frame(env.src, frame);
    b.expect_closed(victim, 0, prs::kAborted, reason, m.who(cell, victim));
    m.push_good("frame after " + m.who(cell, victim));

    // the matrix word is corrupted for the victim's stream only
    const uint64_t word_addr = q.steer_base + 4ull * (m.setup().steer.size() - 3);
    const uint32_t word = m.setup().steer[m.setup().steer.size() - 3];
    if (cell.source == Source::SteerCrc) {
      env.check(env.run_until([&] { return m.log->count(victim, Traffic::Steer) > 0; }, 400000),
                m.who(cell, victim) + ": steering matrix read for the frame");
      env.mem.write32(word_addr, word ^ 0x00000100u);
      const bool done = env.run_until([&] {
        for (const PortBurst &burst : m.log->bursts[victim])
          if (burst.kind == Traffic::Steer && burst.addr <= word_addr && word_addr < burst.addr + 32ull * burst.beats &&
              burst.answered)
            return true;
        return false;
      }, 200000);
      env.check(done, m.who(cell, victim) + ": corrupted matrix word read by the frame");
      env.mem.write32(word_addr, word);
    }
    if (m.wait_abort(cell, victim, reason, 300000) && cell.source == Source::Axi)
      env.check(m.log->fault.cycle != 0 && m.log->fault.tag == victim,
                m.who(cell, victim) + ": error response placed on " + traffic_name(cell.state) + " " +
                    std::to_string(m.log->fault.nth) + " at cycle " + std::to_string(m.log->fault.cycle));
    b.wait_frames(800000);
    if (cell.state == Traffic::Ring) m.check_rewrite(cell, victim);
    m.end();
  }

  // an error response to the commit check's steering read rejects the commit and aborts no frame
  if (!only || only == steps.size() + 1) {
    m.setups.push_back(prepare_slot(matrix_profile(), b.host.layout.steer(1)));
    const SlotSetup &next = m.setups.back();
    m.log->commit_slot = 1;
    const Cell cell{Source::Axi, Traffic::Commit, false, "commit of slot 1"};
    m.log->clear_errors();
    env.failure_note = "case abort_process, AXI error response during the commit check, seed " + std::to_string(m.seed);
    const unsigned before = env.failures;
    const uint16_t running = m.push_good("frame captured during the failing commit");
    b.host.place_steer(next);
    env.check(b.host.write_image(1, next.image) == 0, "commit check: slot 1 image written");
    m.log->place(0, Traffic::Commit, 1 + unsigned(env.rng() % 4), pick_resp(m.seed, 9));
    m.log->fault.any_frame = true;
    m.axi_errors++;
    b.host.commit(1, next.seal);
    const uint32_t status = b.host.wait_commit(100000);
    env.check(m.log->fault.cycle != 0, "commit check: error response placed on commit steering read " +
                                           std::to_string(m.log->fault.nth));
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED &&
                  ((status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT) == PRS_RSN_COMMIT_STEER,
              "commit check: commit of slot 1 rejected with COMMIT_STEER after an error response (" + hex(status) + ")");
    const uint32_t slots = b.reg(PRS_SLOT_STATE);
    env.check(PRS_SLOT_STATE_OF(slots, 1) == PRS_SLOT_IDLE && PRS_SLOT_STATE_OF(slots, 0) == PRS_SLOT_ACTIVE,
              "commit check: slot 1 IDLE and slot 0 still running (" + hex(slots) + ")");
    b.wait_frames(800000);
    m.log->commit_slot = -1;
    const uint32_t again = b.host.load_slot(1, next);
    env.check((again & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "commit check: slot 1 armed by a commit without errors (" +
                                                               hex(again) + ")");
    m.slot = 1;
    m.outcomes.push_back(Outcome{std::string(source_name(cell.source)) + " (" + cell.note + ") x " + state_name(cell), running,
                                 env.failures - before});
  }

  // the frames after the matrix run on slot 1 when the commit check ran
  m.finish();
}

// frames whose responses in one state are held past the frame watchdog
void watchdog_matrix(Bench &b) {
  Env &env = b.env;
  b.full = true;
  prs::Profile p = matrix_profile();
  p.frame_watchdog = 40000;
  Matrix m(b, "abort_watchdog", p);
  if (!b.bring_up(0, m.setup())) return;
  const prs::Profile &q = m.setup().profile;
  const unsigned only = case_option("cell", 0);
  const std::vector<Cell> cells = {{Source::Watchdog, Traffic::DopplerRead, false, ""},
                                   {Source::Watchdog, Traffic::DopplerWrite, false, ""},
                                   {Source::Watchdog, Traffic::Steer, false, ""},
                                   {Source::Watchdog, Traffic::Ring, false, "responses held after the frame record"}};
  // without --opt all=1 one cell runs, chosen by the seed
  const bool all = case_option("all", 0) != 0;
  for (unsigned k = 0; k < cells.size(); ++k) {
    if (only && k + 1 != only) continue;
    if (!only && !all && (k + m.seed) % cells.size()) continue;
    const Cell &cell = cells[k];
    m.log->clear_errors();
    const uint16_t victim = b.next_frame++;
    m.begin(cell, victim);
    m.log->hold_from_first(victim, cell.state, q.frame_watchdog + 3000);
    m.log->hold.after_capture = true;
    FrameSamples frame = make_frame(q, m.scene(2));
    push_frame(env.src, frame);
    b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_WATCHDOG, m.who(cell, victim));
    if (m.wait_abort(cell, victim, PRS_RSN_WATCHDOG, q.frame_watchdog + 200000)) {
      const uint64_t at = m.abort_cycle[victim];
      const uint64_t end = m.log->capture_end(victim);
      env.check(m.log->hold.until && at < m.log->hold.until && at > m.log->first(victim, cell.state),
                m.who(cell, victim) + ": watchdog at cycle " + std::to_string(at) + ", " + std::to_string(at - end) +
                    " cycles after the last capture response, while the frame's " + traffic_name(cell.state) +
                    " responses are held from " + std::to_string(m.log->first(victim, cell.state)) + " to " +
                    std::to_string(m.log->hold.until));
    }
    // the next frame follows once the held responses are given
    m.released[victim] = m.log->hold.until;
    env.run_until([&] { return env.core_cycle > m.log->hold.until + 200; }, 100000);
    m.push_good("frame after " + m.who(cell, victim));
    b.wait_frames(800000);
    m.log->hold = PortLog::Hold();
    if (cell.state == Traffic::Ring) m.check_rewrite(cell, victim);
    m.end();
  }
  m.finish();
}

CaseRegistration capture_registration(
    "abort_capture",
    [](Bench &b) { capture_matrix(b, "abort_capture", {Source::Framing, Source::Timeout, Source::Ecc, Source::Axi}); },
    Layout(), 6000000);
CaseRegistration overrun_registration("abort_overrun", [](Bench &b) { capture_matrix(b, "abort_overrun", {Source::Overrun}); },
                                      Layout(), 6000000);
CaseRegistration process_registration("abort_process", process_matrix, Layout(), 6000000);
CaseRegistration watchdog_registration("abort_watchdog", watchdog_matrix, Layout(), 6000000);

}  // namespace

}  // namespace prs_tb
