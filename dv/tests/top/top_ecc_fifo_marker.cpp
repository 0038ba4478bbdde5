#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>

#include "top_safety_inject.h"

namespace prs_tb {

namespace {

constexpr unsigned kFifoSlots = 64;

// rectangular windows and the narrowest CFAR window, so that targets on exact bins three cells apart are
// each detected once
prs::Profile marker_profile() {
  prs::Profile p = base_profile(7, 0, 1, 32, 5);
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  p.rg_guard = 0;
  p.rg_train_log2 = 1;
  p.dp_guard = 0;
  p.dp_train_log2 = 1;
  p.alpha = 8 * 256;
  return p;
}

// targets on exact bins (range, Doppler)
Scene cell_scene(uint64_t seed, const std::vector<std::pair<unsigned, int>> &cells) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (size_t k = 0; k < cells.size(); ++k) {
    Target t;
    t.range_bin = cells[k].first;
    t.doppler_bin = cells[k].second;
    t.sine_angle = -0.4 + 0.1 * double(k % 9);
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

// range-Doppler write-back beats by frame tag
class WritebackWatch {
 public:
  WritebackWatch(Bench &bench, const prs::Profile &profile) : bench_(bench), profile_(profile) {
    cube_beats = uint64_t(profile.R) * profile.N_d * profile.C * 4 / 32;
    bench.env.axi.on_write_addr = [this](uint64_t addr, unsigned beats, uint32_t user) {
      if (in_rd_cube(addr)) issued[uint16_t(user)] += beats;
    };
  }
  ~WritebackWatch() { bench_.env.axi.on_write_addr = nullptr; }

  bool in_rd_cube(uint64_t addr) const {
    const Layout &l = bench_.host.layout;
    for (int h = 0; h < 2; ++h)
      if (addr >= l.half[h] + profile_.rd_base && addr < l.half[h] + profile_.footprint) return true;
    return false;
  }

  uint64_t cube_beats = 0;
  std::map<uint16_t, uint64_t> issued;

 private:
  Bench &bench_;
  const prs::Profile &profile_;
};

class MarkerRun {
 public:
  MarkerRun(Bench &bench, const SlotSetup &setup) : b(bench), env(bench.env), setup(setup), watch(bench, setup.profile) {}

  Bench &b;
  Env &env;
  const SlotSetup &setup;
  WritebackWatch watch;
  uint64_t seed = 700;

  // model detections of a scene; every one must be kept, none over max_dets
  std::vector<prs::Detection> model_detections(const FrameSamples &samples, const std::string &who) {
    const prs::FrameOutput out = prs::run_frame(setup.profile, setup.steer, frame_chirps(samples), 0, 0);
    env.check(out.cfar.over_max == 0, who + ": no model detection over max_dets");
    return out.cfar.detections;
  }

  Expect good_frame(const Scene &scene, const std::string &label) {
    Expect e;
    e.frame = b.next_frame++;
    e.setup = &setup;
    e.samples = std::make_shared<FrameSamples>(make_frame(setup.profile, scene));
    e.label = label;
    return e;
  }

  void push(const Expect &e) {
    push_frame(env.src, *e.samples);
    b.expected.push_back(e);
  }

  // clear the log and arm one injection into the FIFO while nothing is in flight
  void arm(bool two_bits, const std::string &who) {
    uint32_t status = b.reg(PRS_STATUS);
    env.check(!(status & (PRS_STATUS_CAPTURE | PRS_STATUS_PROCESS)), who + ": armed with no frame in flight (STATUS " +
                                                                         hex(status) + ")");
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_DET, 0, two_bits));
  }

  // A single-bit injection into the first FIFO write after an idle arm lands on the start marker of the
  // next frame. Its corrected read gives that marker's slot, and the frame goes on untouched.
  unsigned anchor(uint16_t frame, const std::string &who) {
    const bool taken = wait_taken(b, 200000);
    env.check(taken, who + ": single-bit injection stored");
    const uint64_t start = env.core_cycle;
    while (b.reg(PRS_ECC_CORR_COUNT) == 0 && env.core_cycle - start < 100000) {
    }
    const uint32_t corrected = b.reg(PRS_ECC_CORR_COUNT);
    env.check(corrected == 1, who + ": ECC_CORR_COUNT 1 after the start marker is read (" + std::to_string(corrected) + ")");
    uint32_t last = 0;
    env.check(ecc_last_is(b, PRS_RAM_CFAR_DET, 0, false, last), who + ": ECC_LAST names CFAR_DET instance 0, corrected (" +
                                                                  hex(last) + ")");
    const uint32_t minor = b.reg(PRS_ERR_LAST_MINOR);
    env.check(minor == log_word(PRS_RSN_ECC_CORR, frame),
              who + ": ERR_LAST_MINOR " + error_word(PRS_RSN_ECC_CORR, frame) + " (" + hex(minor) + ")");
    env.check(!env.top->err_major, who + ": err_major low after the corrected read");
    const unsigned slot = last >> PRS_ECC_ADDR_SHIFT;
    std::printf("  %s: start marker of frame %u in slot %u at cycle %llu\n", who.c_str(), frame, slot,
                (unsigned long long)env.core_cycle);
    return slot;
  }

  // the double-bit injection must be stored, then the hit frame and the frame behind it are recorded
  void finish_hit(uint16_t hit, unsigned slot, const std::string &who, uint32_t aborted_before, uint32_t done_before,
                  unsigned done_frames) {
    const uint64_t armed = env.core_cycle;
    const bool taken = wait_taken(b, 400000);
    env.check(taken, who + ": double-bit injection stored");
    if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
    const uint64_t stored = env.core_cycle;
    const bool recorded = b.wait_frames(600000);
    env.check(recorded, who + ": hit frame and the frames behind it recorded");

    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr == 1 && major == 1, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) + " and ERR_MAJOR_COUNT " +
                                             std::to_string(major) + ", 1 each");
    uint32_t last = 0;
    const bool named = ecc_last_is(b, PRS_RAM_CFAR_DET, 0, true, last);
    env.check(named, who + ": ECC_LAST names CFAR_DET instance 0, uncorrectable (" + hex(last) + ")");
    const unsigned seen = last >> PRS_ECC_ADDR_SHIFT;
    env.check(seen == slot % kFifoSlots, who + ": ECC_LAST slot " + std::to_string(slot % kFifoSlots) + " (seen " +
                                             std::to_string(seen) + ")");
    const uint32_t first_major = b.reg(PRS_ERR_FIRST_MAJOR), last_major = b.reg(PRS_ERR_LAST_MAJOR);
    env.check(first_major == log_word(PRS_RSN_ECC_DATA, hit),
              who + ": ERR_FIRST_MAJOR " + error_word(PRS_RSN_ECC_DATA, hit) + " (" + hex(first_major) + ")");
    env.check(last_major == log_word(PRS_RSN_ECC_DATA, hit),
              who + ": ERR_LAST_MAJOR " + error_word(PRS_RSN_ECC_DATA, hit) + " (" + hex(last_major) + ")");
    b.check_reg(PRS_FRAMES_ABORTED, aborted_before + 1, who + ": FRAMES_ABORTED");
    b.check_reg(PRS_FRAMES_DONE, done_before + done_frames, who + ": FRAMES_DONE");
    std::printf("  %s: frame %u, slot %u, armed %llu, stored %llu, recorded by %llu\n", who.c_str(), hit, slot % kFifoSlots,
                (unsigned long long)armed, (unsigned long long)stored, (unsigned long long)env.core_cycle);
  }

  bool wait_writeback(uint16_t frame, uint64_t beats, uint64_t limit) {
    return env.run_until([&] { return watch.issued[frame] >= beats; }, limit);
  }
};

const std::vector<std::pair<unsigned, int>> kPairCells = {{20, -6}, {26, 6}};
const std::vector<std::pair<unsigned, int>> kNearCells = {{8, -9}, {8, 3}, {11, -3}, {14, 9}, {17, 0}};
const std::vector<std::pair<unsigned, int>> kFarCells = {{60, -6}, {63, 3}, {66, 9}};

std::vector<std::pair<unsigned, int>> near_far_cells() {
  std::vector<std::pair<unsigned, int>> cells = kNearCells;
  cells.push_back({110, -3});
  return cells;
}

// One frame whose FIFO entry at its index takes the double-bit injection. Every placement arms while no
// frame is in flight. A start-marker hit is the first write after the arm, and its slot comes from the
// caller. Any other hit is armed once a single-bit injection has marked the frame's start marker, after
// the given share of the cube has been written back, and its slot is that of the start marker plus the
// index. The hit frame is followed by the given frames, which must be exact.
struct Hit {
  std::string who;
  Scene scene;
  bool start_marker = false;
  unsigned start_slot = 0;
  unsigned writeback_tenths = 0;
  std::vector<Scene> behind;
};

// slot of the hit and the detections that the model gives the hit frame
struct HitResult {
  unsigned slot = 0;
  std::vector<prs::Detection> detections;
};

class HitRunner {
 public:
  explicit HitRunner(MarkerRun &run) : run(run), b(run.b), env(run.env) {}
  MarkerRun &run;
  Bench &b;
  Env &env;

  void start_step(const std::string &who) {
    env.check(b.expected.empty(), who + ": earlier frames recorded");
    clear_errors(b);
  }

  // a good frame alone, whose start marker is marked; returns the slot that the next start marker takes
  unsigned marked_frame(const Scene &scene, const std::string &who) {
    start_step(who);
    Expect frame = run.good_frame(scene, who);
    const unsigned detections = run.model_detections(*frame.samples, who).size();
    run.arm(false, who);
    run.push(frame);
    const unsigned slot = run.anchor(frame.frame, who);
    env.check(b.wait_frames(400000), who + ": recorded");
    return slot + detections + 2;
  }

  // index of the hit entry in its frame: 0 for the start marker, the detections from 1, then the end marker
  HitResult hit(const Hit &h, const std::function<unsigned(const std::vector<prs::Detection> &)> &index) {
    start_step(h.who);
    const uint32_t aborted = b.reg(PRS_FRAMES_ABORTED), done = b.reg(PRS_FRAMES_DONE);
    Expect victim = run.good_frame(h.scene, h.who);
    HitResult result;
    result.detections = run.model_detections(*victim.samples, h.who);
    victim.status = prs::kAborted;
    victim.reason = PRS_RSN_ECC_DATA;
    std::vector<Expect> behind;
    for (size_t k = 0; k < h.behind.size(); ++k)
      behind.push_back(run.good_frame(h.behind[k], h.who + ", frame " + std::to_string(k + 1) + " behind"));
    const unsigned entry = index(result.detections);

    run.arm(h.start_marker, h.who);
    run.push(victim);
    for (const Expect &e : behind) run.push(e);
    if (h.start_marker) {
      result.slot = h.start_slot;
    } else {
      result.slot = run.anchor(victim.frame, h.who) + entry;
      const uint64_t cube = run.watch.cube_beats;
      if (h.writeback_tenths)
        env.check(run.wait_writeback(victim.frame, cube * h.writeback_tenths / 10, 400000),
                  h.who + ": " + std::to_string(h.writeback_tenths * 10) + " % of the cube written back");
      else
        env.check(run.watch.issued[victim.frame] < cube / 4, h.who + ": armed before a quarter of the cube was written back");
      std::printf("  %s: double-bit armed at %llu with %llu of %llu write-back beats issued\n", h.who.c_str(),
                  (unsigned long long)env.core_cycle, (unsigned long long)run.watch.issued[victim.frame],
                  (unsigned long long)cube);
      env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_DET, 0, true));
    }
    run.finish_hit(victim.frame, result.slot, h.who, aborted, done, unsigned(behind.size()));
    return result;
  }
};

// start and end markers, of a frame with detections and of one without
void ecc_fifo_marker_case(Bench &b) {
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(marker_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  Env &env = b.env;
  MarkerRun run(b, setup);
  HitRunner runner(run);

  const unsigned first_slot = runner.marked_frame(cell_scene(701, kPairCells), "leading frame");

  Hit start;
  start.who = "start marker hit";
  start.scene = cell_scene(702, kFarCells);
  start.start_marker = true;
  start.start_slot = first_slot;
  start.behind = {cell_scene(703, kPairCells)};
  const HitResult start_result = runner.hit(start, [](const std::vector<prs::Detection> &) { return 0u; });
  env.check(!start_result.detections.empty(), "start marker hit: model detections in the hit frame");

  // Every entry of a frame hit at its end marker is written, so the slot of the next start marker is known.
  Hit end;
  end.who = "end marker hit";
  end.scene = cell_scene(704, kNearCells);
  end.writeback_tenths = 6;
  const Scene behind_end = cell_scene(705, kPairCells);
  end.behind = {behind_end};
  const HitResult end_result = runner.hit(end, [](const std::vector<prs::Detection> &d) { return unsigned(d.size()) + 1; });
  env.check(!end_result.detections.empty() && end_result.detections.back().r <= 30,
            "end marker hit: model detections only up to range bin 30");
  const unsigned behind_detections = run.model_detections(make_frame(setup.profile, behind_end), "frame behind the end marker hit").size();

  Hit empty_start;
  empty_start.who = "empty frame, start marker hit";
  empty_start.scene = cell_scene(706, {});
  empty_start.start_marker = true;
  empty_start.start_slot = end_result.slot + 1 + behind_detections + 2;
  empty_start.behind = {cell_scene(707, kPairCells)};
  const HitResult empty_start_result = runner.hit(empty_start, [](const std::vector<prs::Detection> &) { return 0u; });
  env.check(empty_start_result.detections.empty(), "empty frame, start marker hit: no model detection");

  Hit empty_end;
  empty_end.who = "empty frame, end marker hit";
  empty_end.scene = cell_scene(708, {});
  empty_end.behind = {cell_scene(709, kPairCells), cell_scene(710, near_far_cells())};
  const HitResult empty_end_result = runner.hit(empty_end, [](const std::vector<prs::Detection> &) { return 1u; });
  env.check(empty_end_result.detections.empty(), "empty frame, end marker hit: no model detection");

  b.check_src_ready("detection FIFO markers");
  std::printf("  %u frame records checked, %llu core cycles\n", b.frames_checked, (unsigned long long)env.core_cycle);
}

// the first and the last detection of a frame
void ecc_fifo_detection_case(Bench &b) {
  b.full = true;
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(marker_profile(), b.host.layout.steer(0)));
  const SlotSetup &setup = setups.back();
  if (!b.bring_up(0, setup)) return;
  Env &env = b.env;
  MarkerRun run(b, setup);
  HitRunner runner(run);

  // frame 0 first, so that no hit frame carries the number that a read of no frame is logged with
  runner.marked_frame(cell_scene(720, kPairCells), "leading frame");

  // armed right after the start marker's corrected read, long before range bin 50 reaches the CFAR
  Hit first;
  first.who = "first detection hit";
  first.scene = cell_scene(721, kFarCells);
  first.behind = {cell_scene(722, kPairCells)};
  const HitResult first_result = runner.hit(first, [](const std::vector<prs::Detection> &) { return 1u; });
  env.check(!first_result.detections.empty() && first_result.detections.front().r >= 50,
            "first detection hit: model detections only from range bin 50");

  // a near group, then one detection far out, armed once 70 % of the cube has been written back
  Hit last;
  last.who = "last detection hit";
  last.scene = cell_scene(723, near_far_cells());
  last.writeback_tenths = 7;
  last.behind = {cell_scene(724, kPairCells), cell_scene(725, kFarCells)};
  const HitResult last_result = runner.hit(last, [](const std::vector<prs::Detection> &d) { return unsigned(d.size()); });
  const std::vector<prs::Detection> &dets = last_result.detections;
  const unsigned far = std::count_if(dets.begin(), dets.end(), [](const prs::Detection &d) { return d.r >= 90; });
  const unsigned between = std::count_if(dets.begin(), dets.end(), [](const prs::Detection &d) { return d.r > 30 && d.r < 90; });
  env.check(dets.size() >= 2 && far == 1 && between == 0 && dets.back().r >= 90,
            "last detection hit: model gives a near group and one last detection from range bin 90 (" +
                std::to_string(dets.size()) + " detections, " + std::to_string(far) + " far, " + std::to_string(between) +
                " between)");

  b.check_src_ready("detection FIFO detections");
  std::printf("  %u frame records checked, %llu core cycles\n", b.frames_checked, (unsigned long long)env.core_cycle);
}

CaseRegistration marker_registration("ecc_fifo_marker", named_case("ecc_fifo_marker", ecc_fifo_marker_case), Layout(),
                                     3000000);
CaseRegistration detection_registration("ecc_fifo_detection",
                                        named_case("ecc_fifo_detection", ecc_fifo_detection_case), Layout(), 3000000);

}  // namespace

}  // namespace prs_tb
