#include "prs_host.h"

#include <cmath>
#include <cstdio>

#include "prs_regs.h"

namespace prs_tb {

namespace {

const double pi = std::acos(-1.0);

int16_t clamp16(double v) { return int16_t(std::lround(std::fmin(32767.0, std::fmax(-32768.0, v)))); }

int16_t hann(unsigned n, unsigned length) {
  return clamp16(32767.0 * 0.5 * (1.0 - std::cos(2.0 * pi * (n + 0.5) / length)));
}

void put_half(prs::Image &words, unsigned base, unsigned n, int16_t value) {
  uint32_t &w = words[base + n / 2];
  if (n & 1)
    w = (w & 0xFFFFu) | (uint32_t(uint16_t(value)) << 16);
  else
    w = (w & 0xFFFF0000u) | uint16_t(value);
}

}  // namespace

prs::Profile base_profile(unsigned range_log2, unsigned dec, unsigned n_tx, unsigned loops, unsigned dop_log2) {
  prs::Profile p;
  p.range_log2 = range_log2;
  p.dec = dec;
  p.n_tx = n_tx;
  p.loops = loops;
  p.dop_log2 = dop_log2;
  p.dop_shift = dop_log2;
  p.cfar_mode = 0;
  p.cfar_comb = 0;
  p.rg_guard = 2;
  p.rg_train_log2 = 2;
  p.dp_guard = 1;
  p.dp_train_log2 = 2;
  p.alpha = 16 * 256;
  p.int_shift = 4;
  p.max_dets = 64;
  p.n_az = 4;
  p.n_el = 1;
  p.beam_shift = 2;
  const unsigned R = 1u << range_log2;
  for (unsigned n = 0; n < 1024; ++n) p.range_window[n] = n < R ? hann(n, R) : 0;
  for (unsigned l = 0; l < 512; ++l) p.doppler_window[l] = l < loops ? hann(l, loops) : 0;
  for (unsigned v = 0; v < 192; ++v) p.calibration[v] = prs::Sample{16384, 0};
  for (unsigned k = 0; k < 16; ++k) {
    p.iq_a[k] = 16384;
    p.iq_b[k] = 0;
  }
  return p;
}

prs::Image encode_image(const prs::Profile &p) {
  prs::Image w(prs::kImageWords, 0);
  w[PRS_IMG_CAPTURE] = PRS_CAP_RANGE_LOG2(p.range_log2) | PRS_CAP_DEC(p.dec) | (p.mimo ? PRS_CAP_DDM : 0) |
                       PRS_CAP_NTX(p.n_tx) | PRS_CAP_LOOPS(p.loops);
  w[PRS_IMG_DFE] = PRS_DFE_DC_SHIFT(p.dc_shift) | PRS_DFE_BLANK_LEN(p.blank_len) | PRS_DFE_BLANK_THRESH(p.blank_thresh);
  w[PRS_IMG_TIMING] = p.chirp_timeout & 0xFFFFFFu;
  w[PRS_IMG_WATCHDOG] = p.frame_watchdog;
  w[PRS_IMG_DOPPLER] = PRS_DOP_LOG2(p.dop_log2) | PRS_DOP_SHIFT(p.dop_shift) | PRS_DOP_BANDS_LOG2(p.bands_log2);
  w[PRS_IMG_CFAR0] = PRS_CFAR_MODE(p.cfar_mode) | PRS_CFAR_COMB(p.cfar_comb) | PRS_CFAR_RG_GUARD(p.rg_guard) |
                     PRS_CFAR_RG_TRAIN_LOG2(p.rg_train_log2) | PRS_CFAR_DP_GUARD(p.dp_guard) |
                     PRS_CFAR_DP_TRAIN_LOG2(p.dp_train_log2) | PRS_CFAR_OS_K_RANGE(p.os_k_range) |
                     PRS_CFAR_OS_K_DOP(p.os_k_dop) | (p.policy ? PRS_CFAR_POLICY_DROP : 0);
  w[PRS_IMG_CFAR1] = PRS_CFAR_ALPHA(p.alpha) | PRS_CFAR_INT_SHIFT(p.int_shift) | PRS_CFAR_MAX_DETS(p.max_dets);
  w[PRS_IMG_ANGLE] = PRS_ANGLE_N_AZ(p.n_az) | PRS_ANGLE_N_EL(p.n_el) | PRS_ANGLE_BEAM_SHIFT(p.beam_shift);
  w[PRS_IMG_STEER_LO] = uint32_t(p.steer_base);
  w[PRS_IMG_STEER_HI] = uint32_t(p.steer_base >> 32) & 0xFFu;
  w[PRS_IMG_STEER_CRC] = p.steer_crc;
  for (unsigned n = 0; n < 1024; ++n) put_half(w, PRS_IMG_RWIN, n, p.range_window[n]);
  for (unsigned n = 0; n < 512; ++n) put_half(w, PRS_IMG_DWIN, n, p.doppler_window[n]);
  for (unsigned v = 0; v < 192; ++v) w[PRS_IMG_CAL + v] = prs::unpack_sample(p.calibration[v]);
  for (unsigned k = 0; k < 16; ++k) w[PRS_IMG_IQ + k] = uint32_t(uint16_t(p.iq_a[k])) | (uint32_t(uint16_t(p.iq_b[k])) << 16);
  for (unsigned t = 0; t < 12; ++t) w[PRS_IMG_BAND + t] = p.band_shift[t] & 0x1FFu;
  return w;
}

std::vector<uint32_t> steering_matrix(const prs::Profile &p) {
  const unsigned C = 16 * p.n_tx;
  const unsigned beams = p.n_az * p.n_el;
  std::vector<uint32_t> steer(size_t(beams) * C, 0);
  for (unsigned el = 0; el < p.n_el; ++el)
    for (unsigned az = 0; az < p.n_az; ++az)
      for (unsigned v = 0; v < C; ++v) {
        const double u = 2.0 * (double(az) + 0.5) / p.n_az - 1.0 + 0.1 * el;
        const double phase = -pi * 0.5 * u * v;
        prs::Sample a;
        a.i = clamp16(32767.0 / 8 * std::cos(phase));
        a.q = clamp16(32767.0 / 8 * std::sin(phase));
        steer[size_t(el * p.n_az + az) * C + v] = prs::unpack_sample(a);
      }
  return steer;
}

SlotSetup prepare_slot(const prs::Profile &profile, uint64_t steer_base, const std::vector<uint32_t> &steer) {
  SlotSetup s;
  prs::Profile p = profile;
  p.steer_base = steer_base;
  s.steer = steer;
  p.steer_crc = prs::crc32_words(s.steer);
  s.image = encode_image(p);
  s.profile = prs::decode_profile(s.image);
  s.seal = prs::crc32_words(s.image);
  return s;
}

SlotSetup prepare_slot(const prs::Profile &profile, uint64_t steer_base) {
  SlotSetup s;
  prs::Profile p = profile;
  p.steer_base = steer_base;
  s.steer = steering_matrix(p);
  p.steer_crc = prs::crc32_words(s.steer);
  s.image = encode_image(p);
  s.profile = prs::decode_profile(s.image);
  s.seal = prs::crc32_words(s.image);
  return s;
}

// registers

unsigned Host::configure() {
  unsigned errors = 0;
  errors += env_.apb.write(PRS_CUBE0_LO, uint32_t(layout.half[0]) & 0xFFFFF000u);
  errors += env_.apb.write(PRS_CUBE0_HI, uint32_t(layout.half[0] >> 32) & 0xFFu);
  errors += env_.apb.write(PRS_CUBE1_LO, uint32_t(layout.half[1]) & 0xFFFFF000u);
  errors += env_.apb.write(PRS_CUBE1_HI, uint32_t(layout.half[1] >> 32) & 0xFFu);
  errors += env_.apb.write(PRS_HALF_SIZE, uint32_t(layout.half_size) & 0xFFFFF000u);
  errors += env_.apb.write(PRS_RING_LO, uint32_t(layout.ring_base) & 0xFFFFFFE0u);
  errors += env_.apb.write(PRS_RING_HI, uint32_t(layout.ring_base >> 32) & 0xFFu);
  errors += env_.apb.write(PRS_RING_SIZE, layout.ring_size);
  tail_ = 0;
  return errors;
}

unsigned Host::enable(bool on) { return env_.apb.write(PRS_CTRL, on ? PRS_CTRL_ENABLE : 0); }

unsigned Host::write_image(unsigned slot, const prs::Image &image) {
  unsigned errors = 0;
  const ApbHost &apb = env_.apb;
  for (unsigned w = 0; w < prs::kImageWords; ++w) {
    const uint32_t value = w < image.size() ? image[w] : 0;
    // Word 0 is always written, so that a reload still checks with one access that the slot takes writes.
    const bool held = apb.shadow_tracked && apb.shadow_held[slot * prs::kImageWords + w] == int64_t(value);
    if (held && w != 0) continue;
    errors += env_.apb.write(PRS_SHADOW(slot, w), value);
  }
  return errors;
}

void Host::place_steer(const SlotSetup &setup) {
  for (size_t k = 0; k < setup.steer.size(); ++k) env_.mem.write32(setup.profile.steer_base + 4 * k, setup.steer[k]);
}

bool Host::commit(unsigned slot, uint32_t seal, bool at_frame, uint16_t frame) {
  bool error = env_.apb.write(PRS_COMMIT_CRC, seal);
  error |= env_.apb.write(PRS_COMMIT_FRAME, uint32_t(frame) | (at_frame ? PRS_COMMIT_AT_FRAME : 0));
  error |= env_.apb.write(PRS_COMMIT, slot & 3);
  return error;
}

uint32_t Host::wait_commit(uint64_t limit) {
  const uint64_t start = env_.core_cycle;
  while (env_.core_cycle - start < limit) {
    uint32_t status = env_.apb.read(PRS_COMMIT_STATUS);
    unsigned result = status & PRS_CS_RESULT_MASK;
    if (result != PRS_CS_BUSY && result != PRS_CS_NONE) return status;
    env_.run_core(64);
  }
  return 0;
}

uint32_t Host::load_slot(unsigned slot, const SlotSetup &setup, bool at_frame, uint16_t frame) {
  place_steer(setup);
  unsigned errors = write_image(slot, setup.image);
  env_.check(errors == 0, "slot " + std::to_string(slot) + " image written without PSLVERR");
  commit(slot, setup.seal, at_frame, frame);
  return wait_commit();
}

// ring

std::vector<RingFrame> Host::poll_ring() {
  std::vector<RingFrame> frames;
  const uint32_t size = layout.ring_size;
  const uint32_t head_reg = env_.apb.read(PRS_RING_HEAD);
  const uint32_t head = (head_reg & PRS_RING_INDEX_MASK) + ((head_reg & PRS_RING_WRAP) ? size : 0);
  if (head >= 2 * size || (head_reg & PRS_RING_INDEX_MASK) >= size) {
    env_.check(false, "RING_HEAD within the ring: " + std::to_string(head_reg));
    return frames;
  }
  auto record_at = [&](uint32_t ptr) {
    prs::Record r;
    const uint64_t addr = layout.ring_base + uint64_t(ptr % size) * 32;
    for (unsigned w = 0; w < 8; ++w) r[w] = env_.mem.read32(addr + 4 * w);
    return r;
  };
  while (tail_ != head) {
    RingFrame f;
    f.index = tail_ % size;
    f.record = record_at(tail_);
    tail_ = (tail_ + 1) % (2 * size);
    if ((f.record[0] & 0xFF) != 0xF1) {
      char text[96];
      std::snprintf(text, sizeof text, "ring record %u is a frame record (word 0 %08x)", f.index, f.record[0]);
      env_.check(false, text);
      continue;
    }
    const unsigned count = (f.record[1] >> 16) & 0x7FF;
    for (unsigned k = 0; k < count && tail_ != head; ++k) {
      f.detections.push_back(record_at(tail_));
      tail_ = (tail_ + 1) % (2 * size);
    }
    env_.check(f.detections.size() == count, "detection records of a frame all published");
    frames.push_back(f);
  }
  const uint32_t tail_reg = (tail_ % size) | (tail_ >= size ? PRS_RING_WRAP : 0);
  if (!frames.empty()) env_.apb.write(PRS_RING_TAIL, tail_reg);
  return frames;
}

const char *reason_name(unsigned reason) {
  static const char *names[] = {"NONE", "GROUP_ORDER", "CHIRP_START", "CHIRP_END", "SAMPLE_COUNT", "CHIRP_COUNT",
                                "FRAME_START", "CHIRP_TIMEOUT", "CAPTURE_OVR", "NO_HALF", "NO_SLOT", "ECC_DATA",
                                "ECC_TABLE", "AXI_RESP", "STEER_CRC", "WATCHDOG", "INGRESS_RESET", "COMMIT_CRC",
                                "COMMIT_RANGE", "COMMIT_FOOT", "COMMIT_BUSY", "COMMIT_PENDING", "COMMIT_STEER",
                                "COMMIT_FRAME", "COMMIT_ECC", "DET_FIFO", "DET_MAX", "RING_FULL", "RING_NORECORD",
                                "APB_BUSY_SLOT", "ECC_CORR"};
  return reason < 31 ? names[reason] : "?";
}

}  // namespace prs_tb
