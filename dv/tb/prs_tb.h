// top-level harness: clocks, AXI4-Stream source, AXI4 memory model, APB host
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vprs_top.h"
#include "prs_strobes.h"
#include "verilated.h"

namespace prs_tb {

constexpr uint64_t CORE_PERIOD_PS = 1739;  // 575 MHz
constexpr uint64_t ING_PERIOD_PS = 6250;   // 160 MHz

struct Beat {
  uint32_t data[8];
  uint8_t user;
};

// byte-addressed sparse memory in 4 KB pages
class Memory {
 public:
  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  uint32_t read32(uint64_t addr) const;
  void write32(uint64_t addr, uint32_t value);
  void read_beat(uint64_t addr, uint32_t out[8]) const;
  void write_beat(uint64_t addr, const uint32_t in[8], uint32_t strb);
  void fill(uint64_t addr, uint64_t bytes, uint8_t value);

 private:
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

struct MemConfig {
  unsigned min_latency = 4;
  unsigned max_latency = 40;
  double ready_stall = 0.0;    // chance that AWREADY, WREADY, ARREADY is low
  double valid_stall = 0.0;    // chance that an R or B beat is held back a cycle
  bool reorder = true;         // responses across IDs in random order
  bool interleave = true;      // R beats of different IDs interleaved
  uint64_t hold_from = 0;      // AWREADY and WREADY low from this core cycle ...
  uint64_t hold_until = 0;     // ... up to this one
  uint64_t resp_hold_until = 0;  // no B or R beat presented before this core cycle
  // the reference system: 300 ns latency, 20 % stall on every channel
  static MemConfig reference_system() {
    MemConfig c;
    c.min_latency = 173;
    c.max_latency = 173;
    c.ready_stall = 0.2;
    c.valid_stall = 0.2;
    return c;
  }
};

struct ErrorRange {
  uint64_t base;
  uint64_t bytes;
  bool on_read;
  bool on_write;
  uint8_t resp;  // 2 SLVERR, 3 DECERR
};

struct AxiStats {
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  unsigned max_reads_out = 0;
  unsigned max_writes_out = 0;
  uint64_t protocol_errors = 0;
  uint64_t strobe_errors = 0;   // W beats whose WSTRB breaks the rule of the AXI4 master
};

class AxiMemory {
 public:
  AxiMemory(Memory& mem, std::mt19937_64& rng) : mem_(mem), rng_(rng) {}
  MemConfig cfg;
  std::vector<ErrorRange> errors;
  AxiStats stats;
  // called with write bursts as they complete (address, beats), for scoreboards
  std::function<void(uint64_t addr, unsigned beats, uint32_t user)> on_write;
  // address handshakes and write responses as the ports see them
  std::function<void(uint64_t addr, unsigned beats, uint32_t user)> on_write_addr;
  std::function<void(uint64_t addr, unsigned beats, uint32_t user)> on_read_addr;
  std::function<void(uint64_t addr, unsigned beats, uint32_t user, uint8_t resp)> on_write_resp;
  // Sets the response cycle of a write burst whose data is complete; 0 keeps the drawn latency. A
  // burst given a cycle here is answered ahead of the others once due, so a test can reorder
  // responses or place one on an exact cycle.
  std::function<uint64_t(uint64_t addr, unsigned beats, uint32_t user, uint64_t due)> write_due;
  // Gives the response of a write burst when its address is taken; 0 keeps the one of the error ranges.
  std::function<uint8_t(uint64_t addr, unsigned beats, uint32_t user)> write_error;
  // the same for the first data beat of a read burst, set when its address is taken
  std::function<uint64_t(uint64_t addr, unsigned beats, uint32_t user, uint64_t due)> read_due;
  // Chooses, when its address is taken, a write burst whose response is held back until release_writes.
  // A held burst without an error response of its own is answered with hold_resp.
  std::function<bool(uint64_t addr, unsigned beats, uint32_t user)> hold_write;
  uint8_t hold_resp = 2;
  // strobes of every W beat, with the layout followed from the APB writes
  StrobeRule strobes;

  void reset();
  // moves the response of a write burst pinned by write_due; false when none is waiting at that address
  bool repin_write(uint64_t addr, uint64_t due);
  // held bursts whose data is complete, so that their response waits only for the release
  unsigned writes_held() const;
  // presents the held responses from the next cycle, ahead of the others; returns how many were held
  unsigned release_writes();
  // sample the DUT outputs before the rising edge
  void sample(Vprs_top* top, uint64_t cycle);
  // drive the DUT inputs after the rising edge
  void drive(Vprs_top* top, uint64_t cycle);
  unsigned reads_outstanding() const;
  unsigned writes_outstanding() const;

 private:
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned len;
    uint32_t user;
    unsigned beat = 0;
    uint64_t due = 0;
    uint8_t resp = 0;
    bool pinned = false;
    bool held = false;
  };
  uint8_t error_for(uint64_t addr, unsigned beats, bool write) const;
  bool chance(double p);
  void protocol_error(const std::string& what);

  Memory& mem_;
  std::mt19937_64& rng_;
  struct WBeat {
    uint32_t data[8];
    uint32_t strb;
    bool last;
  };
  std::deque<Burst> aw_pending_;            // addresses waiting for data
  std::deque<WBeat> w_queue_;               // data waiting for its address
  std::vector<Burst> b_pending_;            // waiting to respond
  std::vector<Burst> r_pending_;            // waiting to return data
  std::map<unsigned, bool> read_ids_, write_ids_;
  int r_current_ = -1;                      // index of the burst being returned
  bool awready_ = false, wready_ = false, arready_ = false;
  bool bvalid_ = false, rvalid_ = false;
  Burst b_out_{};
  Burst* r_out_ = nullptr;
  uint32_t r_data_[8] = {};
  bool r_last_ = false;
  uint8_t r_resp_ = 0;
};

class AxisSource {
 public:
  std::deque<Beat> queue;
  double gap = 0.0;              // chance of an idle cycle between beats
  bool check_ready = true;       // TREADY must never fall once it rose
  uint64_t accepted = 0;
  uint64_t ready_drops = 0;      // cycles with TREADY low after it first rose
  // called with every accepted beat, in the ingress clock
  std::function<void(const Beat&)> on_accept;
  void reset_seen() { seen_ready_ = false; }
  // drop every queued beat, including the one being offered
  void flush() {
    queue.clear();
    valid_ = false;
  }
  void sample(Vprs_top* top);
  void drive(Vprs_top* top, std::mt19937_64& rng);

 private:
  bool seen_ready_ = false;
  bool valid_ = false;
};

class Env;

class ApbHost {
 public:
  explicit ApbHost(Env& env) : env_(env) {}
  // blocking accesses; return PSLVERR
  bool write(uint32_t addr, uint32_t data);
  bool read(uint32_t addr, uint32_t& data);
  uint32_t read(uint32_t addr);
  unsigned max_wait = 100000;
  uint8_t strobe = 0xF;           // PSTRB of writes
  uint64_t last_wait = 0;         // wait states of the last access

  // Shadow words as last written since power-up, -1 where unknown, so that a reload of a slot can skip the
  // words it already holds. Reset leaves the shadow RAMs as they are. Tracking stops at the first ECC_INJECT
  // arm, because an armed injection corrupts a later write that the host cannot see.
  std::vector<int64_t> shadow_held = std::vector<int64_t>(4 * 2048, -1);
  bool shadow_tracked = true;

 private:
  Env& env_;
};

class Env {
 public:
  explicit Env(uint64_t seed, int argc = 0, char** argv = nullptr);
  ~Env();
  Vprs_top* top;
  std::unique_ptr<VerilatedContext> ctx;
  std::mt19937_64 rng;
  Memory mem;
  AxiMemory axi;
  AxisSource src;
  ApbHost apb;
  uint64_t time_ps = 0;
  uint64_t core_cycle = 0;
  uint64_t ing_cycle = 0;
  uint64_t watchdog_cycles = 20000000;
  bool failed = false;
  // added to every failure line, for example the seed that reruns the case
  std::string failure_note;
  // called once per core cycle after the rising edge
  std::vector<std::function<void()>> core_hooks;
  // called before every rising edge of the ingress clock, where the stream source samples TREADY
  std::vector<std::function<void()>> ing_hooks;

  void core_reset(bool assert_reset);
  void ing_reset(bool assert_reset);
  void reset_all(unsigned cycles = 20);
  // advance to the next rising edge of the core clock
  void step_core();
  void run_core(uint64_t cycles);
  // run until cond() or the limit; false on time-out
  bool run_until(const std::function<bool()>& cond, uint64_t limit);
  // times of the next rising edge of each clock
  uint64_t next_core_edge_ps() const { return core_level_ ? next_core_ps_ + CORE_PERIOD_PS / 2 : next_core_ps_; }
  uint64_t next_ing_edge_ps() const { return ing_level_ ? next_ing_ps_ + ING_PERIOD_PS / 2 : next_ing_ps_; }
  // Takes every clock edge before the given time and stops there, so that a reset or input set next changes
  // at that phase of both clocks. An edge at exactly that time comes after the change.
  void run_to_ps(uint64_t ps);
  void check(bool ok, const std::string& what);
  unsigned checks = 0;
  unsigned failures = 0;
  unsigned checks_printed = 0;
  int finish(const std::string& name);
  // run the final blocks once, echo and return what they print
  std::string finalize();

 private:
  void half_step();
  uint64_t next_core_ps_ = CORE_PERIOD_PS / 2;
  uint64_t next_ing_ps_ = ING_PERIOD_PS / 2;
  bool core_level_ = false;
  bool ing_level_ = false;
  bool finalized_ = false;
};

// frame of samples: chirps x receivers x instants
struct FrameSamples {
  unsigned chirps = 0;
  unsigned instants = 0;  // range size times decimation
  std::vector<int16_t> i, q;  // index (chirp * 16 + rx) * instants + n
  int16_t& si(unsigned c, unsigned rx, unsigned n) { return i[(size_t(c) * 16 + rx) * instants + n]; }
  int16_t& sq(unsigned c, unsigned rx, unsigned n) { return q[(size_t(c) * 16 + rx) * instants + n]; }
  int16_t si(unsigned c, unsigned rx, unsigned n) const { return i[(size_t(c) * 16 + rx) * instants + n]; }
  int16_t sq(unsigned c, unsigned rx, unsigned n) const { return q[(size_t(c) * 16 + rx) * instants + n]; }
  void resize(unsigned c, unsigned n) {
    chirps = c;
    instants = n;
    i.assign(size_t(c) * 16 * n, 0);
    q.assign(size_t(c) * 16 * n, 0);
  }
};

// a frame's beats with the specified TUSER marks
std::vector<Beat> frame_beats(const FrameSamples& frame);
// append a frame's beats to the source queue
void push_frame(AxisSource& src, const FrameSamples& frame);
void push_beats(AxisSource& src, const std::vector<Beat>& beats);

constexpr uint8_t TUSER_FRAME_START = 1u << 0;
constexpr uint8_t TUSER_CHIRP_START = 1u << 1;
constexpr uint8_t TUSER_CHIRP_END = 1u << 2;
constexpr uint8_t TUSER_GROUP = 1u << 3;

}  // namespace prs_tb
