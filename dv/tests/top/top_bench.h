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

namespace prs_tb {

// writes seen by the memory model for one frame tag
struct FrameWrites {
  Memory data;                                        // copy of every burst as written
  Memory capture;                                     // bursts shorter than 16 beats, as the capture path writes
  std::vector<std::pair<uint64_t, unsigned>> bursts;  // address and beats
  int half = -1;
  bool mixed_half = false;
  uint64_t outside = 0;                               // bursts outside both halves and the ring
  unsigned slot = 0;
  bool any = false;
  bool mixed_slot = false;
  uint64_t last_cycle = 0;
};

struct Expect {
  uint16_t frame = 0;
  unsigned slot = 0;
  unsigned status = prs::kGood;   // good means the data is checked against the model
  unsigned reason = 0;
  const SlotSetup *setup = nullptr;
  std::shared_ptr<FrameSamples> samples;
  std::string label;
};

class Bench {
 public:
  Bench(Env &env, const Layout &layout);
  Env &env;
  Host host;
  bool full = false;              // also check the range-Doppler cube and the detection records
  uint16_t next_frame = 0;        // number the next accepted frame start will get
  std::map<uint16_t, FrameWrites> writes;
  std::deque<Expect> expected;
  unsigned records_seen = 0;
  unsigned frames_checked = 0;

  // reset, registers, slot and enable
  bool bring_up(unsigned slot, const SlotSetup &setup);
  // reset, registers and enable with no slot loaded, so that the first commit can take an injection
  void bring_up_empty();
  // push a frame of the scene for the slot and expect it good
  uint16_t push_good(unsigned slot, const SlotSetup &setup, const Scene &scene, const std::string &label);
  void expect_closed(uint16_t frame, unsigned slot, unsigned status, unsigned reason, const std::string &label);
  // run until every expected frame is recorded, false on time-out
  bool wait_frames(uint64_t limit, unsigned poll = 1500);
  void service();
  void forget();   // after a core reset: no frame of before is recorded
  // check the range cube of an expected frame from its writes, without waiting for its record
  bool capture_complete(uint16_t frame) const;
  void check_capture_only(uint16_t frame);
  void check_src_ready(const std::string &what);

  uint32_t reg(uint32_t addr) { return env.apb.read(addr); }
  void check_reg(uint32_t addr, uint32_t value, const std::string &name);

 private:
  void check_frame(const Expect &e, const RingFrame &f);
  void check_good(const Expect &e, const RingFrame &f);
  void check_cube(const Expect &e, const std::string &who, const prs::RangeCube &cube);
  prs::RangeCube model_capture(const Expect &e, prs::DfeStats &stats);
};

std::string hex(uint64_t value);

using CaseFunction = std::function<void(Bench &)>;
struct CaseInfo {
  const char *name;
  CaseFunction run;
  Layout layout;
  uint64_t watchdog;
};
std::vector<CaseInfo> &case_table();
// --opt key=value from the command line
std::map<std::string, std::string> &case_options();
unsigned case_option(const std::string &key, unsigned fallback);
struct CaseRegistration {
  CaseRegistration(const char *name, CaseFunction run, Layout layout = Layout(), uint64_t watchdog = 3000000);
};

// small profile: 128 points, one transmitter, 17 loops, 32 Doppler points
prs::Profile small_profile(unsigned range_log2 = 7, unsigned dec = 0);

}  // namespace prs_tb
