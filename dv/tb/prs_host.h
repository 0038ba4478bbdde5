#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "prs_model.h"
#include "prs_tb.h"

namespace prs_tb {

struct Layout {
  uint64_t half[2] = {0x1200000000ull, 0x1210000000ull};
  uint64_t half_size = 0x01000000ull;   // 16 MB
  uint64_t ring_base = 0x1300000000ull;
  uint32_t ring_size = 256;
  uint64_t steer_base = 0x1400000000ull;
  uint64_t steer(unsigned slot) const { return steer_base + uint64_t(slot) * 0x100000ull; }
};

// a slot's profile with its image, steering matrix and seal
struct SlotSetup {
  prs::Profile profile;
  prs::Image image;
  std::vector<uint32_t> steer;
  uint32_t seal = 0;
};

// profile with Hann windows, unit gains and identity i/q correction; scalars are set by the caller
prs::Profile base_profile(unsigned range_log2, unsigned dec, unsigned n_tx, unsigned loops, unsigned dop_log2);
prs::Image encode_image(const prs::Profile &profile);
std::vector<uint32_t> steering_matrix(const prs::Profile &profile);
// derived values, steering matrix and its CRC, image and seal
SlotSetup prepare_slot(const prs::Profile &profile, uint64_t steer_base);
// the same with a given steering matrix of beams x V words
SlotSetup prepare_slot(const prs::Profile &profile, uint64_t steer_base, const std::vector<uint32_t> &steer);

struct RingFrame {
  prs::Record record{};
  std::vector<prs::Record> detections;
  uint32_t index = 0;
};

class Host {
 public:
  Host(Env &env, const Layout &layout) : env_(env), layout(layout) {}
  Env &env_;
  Layout layout;

  // registers; each returns the number of accesses answered with PSLVERR
  unsigned configure();
  unsigned enable(bool on);
  // writes word 0 and the words of the image that the slot does not hold already
  unsigned write_image(unsigned slot, const prs::Image &image);
  void place_steer(const SlotSetup &setup);
  bool commit(unsigned slot, uint32_t seal, bool at_frame = false, uint16_t frame = 0);
  // poll COMMIT_STATUS until it leaves busy or none; 0 on time-out
  uint32_t wait_commit(uint64_t limit = 40000);
  // image, steering matrix, commit and wait for armed; returns COMMIT_STATUS
  uint32_t load_slot(unsigned slot, const SlotSetup &setup, bool at_frame = false, uint16_t frame = 0);

  // ring: records between the tail and the published head, then the tail moves up to the head
  std::vector<RingFrame> poll_ring();
  void ring_restarted() { tail_ = 0; }
  uint32_t ring_tail() const { return tail_; }

 private:
  uint32_t tail_ = 0;   // modulo 2 x size
};

const char *reason_name(unsigned reason);

}  // namespace prs_tb
