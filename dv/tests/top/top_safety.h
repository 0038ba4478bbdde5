#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

// ram identifiers of the specification that the register header does not name yet
constexpr unsigned kRamDfftWbuf = 20;
constexpr unsigned kRamAngleStr = 21;
constexpr unsigned kRamAngleDsc = 22;

// what the ports show of each frame, by tag
struct FramePorts {
  uint64_t first_doppler_read = 0;   // range cube and exponent reads
  uint64_t first_gather = 0;         // range-Doppler cube reads
  uint64_t first_steer_read = 0;
  unsigned steer_streams = 0;        // reads of the first steering-matrix word, one per batch
  uint64_t second_steer_stream = 0;
  uint64_t first_ring_write = 0;
};

// follows accepted beats and AXI handshakes for the safety cases
class PortWatch {
 public:
  PortWatch(Bench &bench, const SlotSetup &setup);
  ~PortWatch();
  Bench &bench;
  const SlotSetup *setup;
  unsigned slot = 0;
  uint64_t frame_starts = 0;        // frame-start beats accepted since the watch began
  uint64_t beats_in_frame = 0;      // beats accepted since the last frame start
  std::map<uint16_t, FramePorts> frames;
  bool in_range_cube(uint64_t addr, int &half) const;
  bool in_rd_cube(uint64_t addr, int &half) const;
  bool in_steer(uint64_t addr) const;
  bool in_ring(uint64_t addr) const;
};

// Steer is the second batch of a frame, the first one that can fill every lane
enum class Phase { Capture, Doppler, Gather, Steer };

struct RamSite {
  unsigned ram;
  unsigned inst;
  Phase phase;
  bool table;
};

std::string site_name(const RamSite &site);

// the model must keep at least count detections of every scene and drop none by max_dets
void check_crowded(Bench &bench, const SlotSetup &setup, const std::vector<Scene> &scenes, unsigned count);

// every site with --opt all=1, otherwise only those at the given positions
inline std::vector<RamSite> sample_sites(const std::vector<RamSite> &sites, std::initializer_list<size_t> positions) {
  if (case_option("all", 0)) return sites;
  std::vector<RamSite> picked;
  for (size_t k : positions)
    if (k < sites.size()) picked.push_back(sites[k]);
  return picked;
}

// the case name goes into every failure line beside the seed
inline CaseFunction named_case(const char *name, CaseFunction run) {
  return [name, run](Bench &b) {
    b.env.failure_note = std::string("case ") + name + ", " + b.env.failure_note;
    run(b);
  };
}

// single-bit injections one after another while good frames run; every frame exact
void inject_single_chain(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites,
                         const std::vector<Scene> &scenes, uint64_t site_limit);
// one double-bit injection per victim frame, each followed by a frame that must be exact
void inject_double_each(Bench &b, PortWatch &watch, const std::vector<RamSite> &sites,
                        const std::vector<Scene> &scenes, uint64_t site_limit);
// table rams: single-bit and double-bit on the next load of an idle slot, frames on that slot; the
// double-bit injections go into double_sites where it is given, and slots 1 and 0 take turns from first_slot
void inject_tables(Bench &b, const std::vector<RamSite> &sites, const prs::Profile &profile,
                   const std::vector<Scene> &scenes, const std::vector<RamSite> *double_sites = nullptr,
                   unsigned first_slot = 1);

}  // namespace prs_tb
