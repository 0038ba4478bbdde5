#pragma once

#include <cstdint>
#include <string>

#include "top_safety.h"

namespace prs_tb {

// identifier of the steering reorder buffer of the commit check, not yet in the register header
constexpr unsigned kRamSteerReo = 25;

inline uint32_t arm_word(unsigned ram, unsigned inst, bool two_bits) {
  return PRS_ECC_ARM | (two_bits ? PRS_ECC_DOUBLE : 0) | PRS_ECC_INJECT_INST(inst) | ram;
}

inline void clear_errors(Bench &b) {
  b.env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  b.env.apb.write(PRS_ECC_CORR_COUNT, 0);
  b.env.apb.write(PRS_ECC_UNCORR_COUNT, 0);
  b.env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_ERROR);
  b.env.run_core(4);
}

// two counts that belong together: the second read between two equal reads of the first
inline void read_counts(Bench &b, uint32_t first_addr, uint32_t second_addr, uint32_t &first, uint32_t &second) {
  for (unsigned k = 0; k < 50; ++k) {
    first = b.reg(first_addr);
    second = b.reg(second_addr);
    if (b.reg(first_addr) == first) return;
  }
}

inline bool wait_taken(Bench &b, uint64_t limit) {
  const uint64_t start = b.env.core_cycle;
  while (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM)
    if (b.env.core_cycle - start > limit) return false;
  return true;
}

inline bool ecc_last_is(Bench &b, unsigned ram, unsigned inst, bool two_bits, uint32_t &last) {
  last = b.reg(PRS_ECC_LAST);
  return (last & PRS_ECC_RAM_MASK) == ram && ((last & PRS_ECC_LAST_INST_MASK) >> PRS_ECC_LAST_INST_SHIFT) == inst &&
         ((last & PRS_ECC_DOUBLE) != 0) == two_bits;
}

inline std::string error_word(unsigned reason, uint16_t frame) {
  return std::string(reason_name(reason)) + " of frame " + std::to_string(frame);
}

inline uint32_t log_word(unsigned reason, uint16_t frame) { return reason | uint32_t(frame) << PRS_ERR_FRAME_SHIFT; }

}  // namespace prs_tb
