#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace prs_tb {

// WSTRB of every W beat against the AXI4 master rule. The cube halves and each slot's capture word are
// followed from the accepted APB writes, so the rule needs nothing from the case.
class StrobeRule {
 public:
  void reset_registers();
  void apb_write(uint32_t addr, uint32_t data);
  // true when the strobes of beat `beat` of the burst are legal; `expected` describes the legal values
  bool legal(uint64_t burst_addr, unsigned beats, uint32_t user, unsigned beat, uint32_t strobes,
             std::string &expected) const;

 private:
  uint32_t cube_lo_[2] = {};
  uint32_t cube_hi_[2] = {};
  uint32_t half_size_ = 0;
  uint32_t shadow_capture_[4] = {};
  bool shadow_written_[4] = {};
  // capture words of every commit request of a slot since the start of the run
  std::vector<uint32_t> committed_[4];
};

}  // namespace prs_tb
