#include "prs_strobes.h"

#include <algorithm>
#include <cstdio>

#include "prs_regs.h"

namespace prs_tb {

namespace {

constexpr uint32_t kAllOnes = 0xFFFFFFFFu;

uint32_t prefix(unsigned bytes) { return bytes >= 32 ? kAllOnes : (1u << bytes) - 1; }

}  // namespace

void StrobeRule::reset_registers() {
  for (unsigned h = 0; h < 2; ++h) cube_lo_[h] = cube_hi_[h] = 0;
  half_size_ = 0;
}

void StrobeRule::apb_write(uint32_t addr, uint32_t data) {
  addr &= ~3u;
  switch (addr) {
    case PRS_CUBE0_LO: cube_lo_[0] = data & 0xFFFFF000u; return;
    case PRS_CUBE0_HI: cube_hi_[0] = data & 0xFFu; return;
    case PRS_CUBE1_LO: cube_lo_[1] = data & 0xFFFFF000u; return;
    case PRS_CUBE1_HI: cube_hi_[1] = data & 0xFFu; return;
    case PRS_HALF_SIZE: half_size_ = data & 0xFFFFF000u; return;
    case PRS_COMMIT: {
      const unsigned slot = data & 3;
      std::vector<uint32_t> &words = committed_[slot];
      if (shadow_written_[slot] && std::find(words.begin(), words.end(), shadow_capture_[slot]) == words.end())
        words.push_back(shadow_capture_[slot]);
      return;
    }
    default: break;
  }
  for (unsigned slot = 0; slot < 4; ++slot)
    if (addr == PRS_SHADOW(slot, PRS_IMG_CAPTURE)) {
      shadow_capture_[slot] = data;
      shadow_written_[slot] = true;
    }
}

bool StrobeRule::legal(uint64_t burst_addr, unsigned beats, uint32_t user, unsigned beat, uint32_t strobes,
                       std::string &expected) const {
  expected = "0xffffffff";
  if (beats != 1) return strobes == kAllOnes;

  // the half that holds the beat
  const uint64_t addr = burst_addr + 32ull * beat;
  int half = -1;
  uint64_t base = 0;
  for (int h = 0; h < 2 && half_size_; ++h) {
    const uint64_t start = (uint64_t(cube_hi_[h]) << 32) | cube_lo_[h];
    if (addr >= start && addr < start + half_size_) {
      half = h;
      base = start;
    }
  }
  if (half < 0) return strobes == kAllOnes;

  // the exponent table of each profile committed to the burst's slot
  const uint64_t offset = addr - base;
  const unsigned slot = (user >> 16) & 3;
  bool plain = committed_[slot].empty();
  unsigned most = 0;
  for (uint32_t capture : committed_[slot]) {
    const unsigned range_log2 = capture & 0xF;
    const unsigned mimo = (capture >> 8) & 1;
    const unsigned n_tx = (capture >> 12) & 0xF;
    const unsigned loops = (capture >> 16) & 0x3FF;
    if (range_log2 < 7 || range_log2 > 10 || n_tx == 0 || loops == 0) continue;
    const uint64_t chirps = mimo ? loops : uint64_t(n_tx) * loops;
    const uint64_t table = (uint64_t(1) << range_log2) * chirps * 64;
    if (offset >= table && offset < table + chirps && (offset - table) % 32 == 0)
      most = std::max(most, unsigned(std::min<uint64_t>(32, table + chirps - offset)));
    else
      plain = true;
  }

  // Bursts of an aborted frame may end the table early, so any smaller count of chirps is legal.
  char text[96];
  if (most) {
    std::snprintf(text, sizeof text, "0x%08x (%u chirps)%s%s", prefix(most), most, most > 1 ? " or fewer" : "",
                  plain ? " or 0xffffffff" : "");
    expected = text;
  }
  if (strobes == kAllOnes && plain) return true;
  for (unsigned n = 1; n <= most; ++n)
    if (strobes == prefix(n)) return true;
  return false;
}

}  // namespace prs_tb
