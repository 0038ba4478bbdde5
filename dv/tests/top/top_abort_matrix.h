#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

enum class Traffic { Capture, DopplerRead, DopplerWrite, Gather, Steer, Commit, Ring, Other };

const char *traffic_name(Traffic kind);

struct PortBurst {
  uint64_t addr = 0;
  unsigned beats = 0;
  bool write = false;
  Traffic kind = Traffic::Other;
  uint64_t issued = 0;     // cycle of the address handshake
  uint64_t answered = 0;   // cycle of the write response or last read beat, 0 while in flight
  uint8_t resp = 0;
  unsigned id = 0;
};

// AXI bursts of every frame tag as the port sees them, with one error response placed on a chosen
// burst and the responses of one frame and class held back
class PortLog {
 public:
  PortLog(Bench &bench, const prs::Profile &geometry);
  ~PortLog();
  Bench &bench;
  prs::Profile geometry;    // every slot of a case uses the same sizes
  int commit_slot = -1;     // steering reads of this slot's matrix are commit-check reads

  std::map<uint16_t, std::vector<PortBurst>> bursts;
  Traffic classify(uint64_t addr, bool write) const;
  unsigned count(uint16_t frame, Traffic kind) const;
  uint64_t first(uint16_t frame, Traffic kind) const;
  unsigned in_flight(uint16_t frame) const;

  // error response on the nth burst of a frame and class; any_frame ignores the tag
  struct Fault {
    bool armed = false;
    bool any_frame = false;
    uint16_t frame = 0;
    Traffic kind = Traffic::Other;
    unsigned nth = 1;
    uint8_t resp = 2;
    uint64_t delay = 0;     // write response held this long after the data
    bool frame_record = false;   // ring: the record just before the frame's first ring write
    uint64_t record_addr = 0;
    unsigned seen = 0;
    uint64_t cycle = 0;     // address handshake of the faulted burst
    uint64_t addr = 0;
    uint16_t tag = 0;
  } fault;
  void place(uint16_t frame, Traffic kind, unsigned nth, uint8_t resp, uint64_t delay = 0);

  // responses of one frame and class held for `length` cycles from its first burst, or from the
  // last response of its capture with after_capture
  struct Hold {
    bool on = false;
    bool after_capture = false;
    uint16_t frame = 0;
    Traffic kind = Traffic::Other;
    uint64_t length = 0;
    uint64_t until = 0;
  } hold;
  void hold_from_first(uint16_t frame, Traffic kind, uint64_t length);
  uint64_t capture_end(uint16_t frame) const;

  // write bursts of the Doppler and ring ports in flight, and the most seen
  unsigned other_writes = 0, other_writes_peak = 0;
  uint64_t other_writes_peak_cycle = 0;

  // ingress cycles with s_axis_tready low after it first rose, and the frame being fed at the first
  uint64_t ready_low_cycles = 0, ready_low_first = 0;
  uint64_t frame_starts = 0;
  int ready_low_frame = -1;

  uint64_t major_rise = 0, minor_rise = 0;
  void clear_errors();

 private:
  std::map<unsigned, std::pair<uint16_t, size_t>> reads_by_id_;
  std::map<unsigned, bool> other_by_id_;
  bool placed_ = false;
  bool major_ = false, minor_ = false;
  size_t hook_ = 0;
  void record_write(uint64_t addr, unsigned beats, uint32_t user);
  void on_cycle();
  uint64_t held(uint64_t addr, uint32_t user, bool write);
};

}  // namespace prs_tb
