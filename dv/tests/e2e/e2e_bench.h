#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "prs_host.h"
#include "prs_model.h"
#include "prs_regs.h"
#include "prs_scene.h"
#include "prs_tb.h"

namespace e2e {

using prs_tb::Env;
using prs_tb::FrameSamples;
using prs_tb::Layout;
using prs_tb::Scene;
using prs_tb::SlotSetup;
using prs_tb::Target;

// beam b of the steering matrix looks at sine (b - (beams - 1) / 2) x 2 / C
double beam_sine(const prs::Profile &profile, unsigned beam);
unsigned nearest_beam(const prs::Profile &profile, double sine);
std::vector<uint32_t> sine_grid_matrix(const prs::Profile &profile);
SlotSetup make_slot(const prs::Profile &profile, uint64_t steer_base);

// steering matrix of an array geometry over a beam grid
SlotSetup make_grid_slot(const prs::Profile &profile, uint64_t steer_base, const prs_tb::ArrayGeometry &geometry,
                         const prs_tb::BeamGrid &grid);

// memory with random latency, backpressure and reordered, interleaved responses
void busy_memory(Env &env);

// 128 range bins, one transmitter, 32 loops of 32 Doppler points, CA-CFAR, STALL, 4 x 2 beams
prs::Profile main_profile(unsigned range_log2 = 7, unsigned loops = 32);

// processing time bound of the frame timing rule, in core cycles
uint64_t frame_time_bound(const prs::Profile &profile, unsigned detections, bool capture_running);

std::string hex(uint64_t value);

// writes of one frame tag as the memory model took them
struct TagWrites {
  prs_tb::Memory data;
  std::vector<std::pair<uint64_t, unsigned>> bursts;
  int half = -1;
  bool mixed_half = false;
  unsigned outside = 0;
  unsigned slot = 0;
  bool mixed_slot = false;
  bool any = false;
};

struct FrameJob {
  uint16_t frame = 0;
  unsigned slot = 0;
  const SlotSetup *setup = nullptr;
  std::shared_ptr<FrameSamples> samples;
  unsigned status = prs::kGood;   // good: the model gives the frame
  unsigned reason = 0;
  std::string label;
  uint64_t gap = 0;               // idle core cycles before the first beat
  uint64_t beats = 0;

  // filled while the case runs
  bool model_ready = false;
  prs::FrameOutput out;
  bool ring_done = false;
  bool recorded = false;
  uint64_t first_beat_cycle = 0;
  uint64_t last_beat_cycle = 0;
  uint64_t publish_cycle = 0;     // poll that saw the head move past its record
  uint64_t last_response_cycle = 0;
  uint64_t last_detection_response_cycle = 0;
  int half = -1;
};

class Bench {
 public:
  Bench(Env &env, const Layout &layout);
  Env &env;
  prs_tb::Host host;
  prs::Ring ring;

  bool host_reads = true;         // the host consumes records as they are published
  bool check_cubes = false;       // compare range and range-Doppler cubes with the model
  bool check_publish = true;      // records and responses in place when the head is seen
  unsigned poll_interval = 8;
  uint16_t next_frame = 0;
  std::deque<FrameJob> jobs;      // every numbered frame, oldest first
  size_t fed = 0;                 // jobs whose beats went to the source
  size_t modelled = 0;            // jobs already written into the ring model
  uint32_t head_seen = 0;
  std::map<uint16_t, TagWrites> writes;
  std::map<uint16_t, prs_tb::RingFrame> seen;   // the design's records by frame number, as published
  unsigned published_frames = 0;

  // reset, layout, one slot, interrupts and enable; false when the slot is not armed
  bool bring_up(unsigned slot, const SlotSetup &setup, uint32_t ring_size = 256, uint64_t commit_limit = 40000);
  // queue a frame after gap idle core cycles; the number it will get is returned
  uint16_t add_frame(unsigned slot, const SlotSetup &setup, const Scene &scene, const std::string &label,
                     uint64_t gap = 0);
  uint16_t add_samples(unsigned slot, const SlotSetup &setup, std::shared_ptr<FrameSamples> samples,
                       const std::string &label, uint64_t gap = 0);
  FrameJob &job(uint16_t frame);
  void expect_closed(uint16_t frame, unsigned status, unsigned reason);

  // read the head and check every newly published frame
  void poll();
  // poll until every queued frame is in the ring model and the design is idle
  bool run_to_idle(uint64_t limit);
  // poll until the head has moved past frame's record or the limit
  bool run_until_recorded(uint16_t frame, uint64_t limit);
  bool design_idle();
  uint32_t frames_closed();
  // the host reads every unread record and moves the tail
  void drain();

  const prs::FrameOutput &model(FrameJob &job);
  void check_tag_writes(FrameJob &job);
  void check_reg(uint32_t addr, uint32_t value, const std::string &name);
  void check_reg_mask(uint32_t addr, uint32_t mask, uint32_t value, const std::string &name);

  // per-cycle hooks a case can add
  std::vector<std::function<void()>> hooks;

 private:
  void hook();
  void feed();
  void read_published(uint32_t from, uint32_t to);
  void model_frame(FrameJob &job, uint64_t poll_cycle);
  void compare_frame(FrameJob &job, const prs::Ring::Outcome &outcome, uint64_t poll_cycle);

  struct AwEntry {
    uint64_t addr = 0;
    unsigned beats = 0;
    uint32_t user = 0;
  };
  std::map<unsigned, AwEntry> aw_by_id_;
  std::vector<uint64_t> ring_response_;   // cycle of the last write response per ring index
  std::vector<uint64_t> ring_written_;    // cycle of the last data beat per ring index
  std::vector<uint32_t> ring_user_;       // AxUSER of the last write per ring index
  uint64_t accepted_beats_ = 0;
  uint64_t feed_end_ = 0;                 // beats of fed jobs
  uint64_t idle_since_ = 0;
  size_t accept_job_ = 0;
  uint64_t accept_job_end_ = 0;
};

// case registry
struct CaseInfo {
  const char *name;
  std::function<void(Env &)> run;
  uint64_t watchdog;
};
std::vector<CaseInfo> &case_table();
struct CaseRegistration {
  CaseRegistration(const char *name, std::function<void(Env &)> run, uint64_t watchdog);
};

}  // namespace e2e
