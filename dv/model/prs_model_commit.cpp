#include "prs_model.h"
#include "prs_regs.h"

namespace prs {

namespace {

unsigned field(uint32_t word, unsigned high, unsigned low) {
  return unsigned((word >> low) & ((uint64_t(1) << (high - low + 1)) - 1));
}

int16_t low_half(uint32_t word) { return int16_t(word & 0xFFFFu); }
int16_t high_half(uint32_t word) { return int16_t(word >> 16); }

}  // namespace

uint64_t ceil4k(uint64_t bytes) { return (bytes + 4095) / 4096 * 4096; }

Profile decode_profile(const Image &image) {
  Profile p;
  Image w(image);
  w.resize(kImageWords, 0);

  // scalar words
  p.range_log2 = field(w[0], 3, 0);
  p.dec = field(w[0], 5, 4);
  p.mimo = field(w[0], 8, 8);
  p.n_tx = field(w[0], 15, 12);
  p.loops = field(w[0], 25, 16);
  p.dc_shift = field(w[1], 3, 0);
  p.blank_len = field(w[1], 7, 4);
  p.blank_thresh = field(w[1], 31, 16);
  p.chirp_timeout = field(w[2], 23, 0);
  p.frame_watchdog = w[3];
  p.dop_log2 = field(w[4], 3, 0);
  p.dop_shift = field(w[4], 7, 4);
  p.bands_log2 = field(w[4], 10, 8);
  p.cfar_mode = field(w[5], 1, 0);
  p.cfar_comb = field(w[5], 3, 2);
  p.rg_guard = field(w[5], 6, 4);
  p.rg_train_log2 = field(w[5], 9, 8);
  p.dp_guard = field(w[5], 14, 12);
  p.dp_train_log2 = field(w[5], 18, 16);
  p.os_k_range = field(w[5], 23, 20);
  p.os_k_dop = field(w[5], 28, 24);
  p.policy = field(w[5], 31, 31);
  p.alpha = field(w[6], 15, 0);
  p.int_shift = field(w[6], 19, 16);
  p.max_dets = field(w[6], 30, 20);
  p.n_az = field(w[7], 8, 0);
  p.n_el = field(w[7], 24, 16);
  p.beam_shift = field(w[7], 31, 28);
  p.steer_base = uint64_t(w[8]) | (uint64_t(field(w[9], 7, 0)) << 32);
  p.steer_crc = w[10];

  // derived values
  p.R = 1u << p.range_log2;
  p.D = p.dec == 0 ? 1 : p.dec == 1 ? 2 : p.dec == 2 ? 4 : 0;
  p.N_d = 1u << p.dop_log2;
  p.L = p.loops;
  p.Nc = p.mimo ? p.L : p.n_tx * p.L;
  p.C = p.mimo ? kReceivers : kReceivers * p.n_tx;
  p.V = kReceivers * p.n_tx;
  p.K = p.mimo ? 1u << p.bands_log2 : 1;
  p.W = p.K <= p.N_d ? p.N_d / p.K : 0;
  p.beams = p.n_az * p.n_el;
  p.t_r = 1u << p.rg_train_log2;
  p.t_d = 1u << p.dp_train_log2;
  p.exponent_base = uint64_t(p.R) * p.Nc * 64;
  p.rd_base = p.exponent_base + ceil4k(p.Nc);
  p.footprint = p.rd_base + uint64_t(p.R) * p.N_d * p.C * 4;

  // tables
  for (unsigned n = 0; n < 1024; ++n) {
    uint32_t word = w[64 + n / 2];
    p.range_window[n] = (n & 1) ? high_half(word) : low_half(word);
  }
  for (unsigned n = 0; n < 512; ++n) {
    uint32_t word = w[576 + n / 2];
    p.doppler_window[n] = (n & 1) ? high_half(word) : low_half(word);
  }
  for (unsigned v = 0; v < 192; ++v) p.calibration[v] = pack_sample(w[832 + v]);
  for (unsigned k = 0; k < kReceivers; ++k) {
    p.iq_a[k] = low_half(w[1024 + k]);
    p.iq_b[k] = high_half(w[1024 + k]);
  }
  for (unsigned t = 0; t < 12; ++t) p.band_shift[t] = field(w[1040 + t], 8, 0);
  return p;
}

bool ranges_legal(const Profile &p) {
  if (p.range_log2 < 7 || p.range_log2 > 10) return false;
  if (p.dec > 2) return false;
  if (p.n_tx < 1 || p.n_tx > 12) return false;
  if (p.dop_log2 < 5 || p.dop_log2 > 9) return false;
  if (!(p.L > p.N_d / 2 && p.L <= p.N_d)) return false;
  if (p.blank_len > 7) return false;
  if (p.rg_guard > 4) return false;
  if (p.rg_train_log2 < 1 || p.rg_train_log2 > 3) return false;
  if (p.dp_guard > 4) return false;
  if (p.dp_train_log2 < 1 || p.dp_train_log2 > 4) return false;
  if (p.cfar_mode == 3) {
    if (p.os_k_range < 1 || p.os_k_range > 2 * p.t_r) return false;
    if (p.os_k_dop < 1 || p.os_k_dop > 2 * p.t_d) return false;
  }
  if (p.int_shift > 8) return false;
  if (p.max_dets < 1 || p.max_dets > 1024) return false;
  if (p.n_az < 1 || p.n_az > 256) return false;
  if (p.n_el < 1 || p.n_el > 256) return false;
  if (p.n_az * p.n_el > 256) return false;
  if ((p.steer_base & 0xFFFu) != 0) return false;

  // derived ranges
  if (uint64_t(p.R) * p.Nc > 262144) return false;
  if (uint64_t(p.C) * p.N_d > 8192) return false;
  if (2 * (p.dp_guard + p.t_d) + 1 > (p.mimo ? p.W : p.N_d)) return false;

  // DDM band table
  if (p.mimo) {
    if (p.bands_log2 < 1 || p.bands_log2 > 4 || p.K <= p.n_tx) return false;
    for (unsigned t = 0; t < p.n_tx; ++t) {
      if (p.band_shift[t] >= p.N_d || p.band_shift[t] % p.W != 0) return false;
      for (unsigned other = 0; other < t; ++other)
        if (p.band_shift[other] == p.band_shift[t]) return false;
    }
  }
  return true;
}

uint32_t crc32_words(const uint32_t *words, size_t count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t n = 0; n < count; ++n) {
    for (unsigned byte = 0; byte < 4; ++byte) {
      crc ^= (words[n] >> (8 * byte)) & 0xFFu;
      for (unsigned bit = 0; bit < 8; ++bit) crc = (crc & 1) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
    }
  }
  return crc ^ 0xFFFFFFFFu;
}

uint32_t crc32_words(const std::vector<uint32_t> &words) { return crc32_words(words.data(), words.size()); }

unsigned commit_check(const Image &image, const CommitRequest &request, const std::vector<uint32_t> &steer) {
  // acceptance
  if (!request.slot_idle) return PRS_RSN_COMMIT_BUSY;
  if (request.other_pending) return PRS_RSN_COMMIT_PENDING;
  if (request.at_frame && int16_t(uint16_t(request.frame - request.next_frame)) < 0) return PRS_RSN_COMMIT_FRAME;

  // checking, first failure wins
  if (request.image_ecc_error) return PRS_RSN_COMMIT_ECC;
  Image words(image);
  words.resize(kImageWords, 0);
  if (crc32_words(words.data(), kImageWords) != request.seal) return PRS_RSN_COMMIT_CRC;
  Profile p = decode_profile(words);
  if (!ranges_legal(p)) return PRS_RSN_COMMIT_RANGE;
  if (p.footprint > request.half_size) return PRS_RSN_COMMIT_FOOT;

  // the reorder buffer error wins over any matrix fault
  if (request.steer_ecc_error) return PRS_RSN_COMMIT_ECC;
  size_t count = size_t(p.beams) * p.V;
  if (steer.size() < count || crc32_words(steer.data(), count) != p.steer_crc) return PRS_RSN_COMMIT_STEER;
  return 0;
}

unsigned commit_check(const Image &image, uint32_t seal, bool at_frame, uint16_t frame, uint16_t next_frame,
                      uint64_t half_size, const std::vector<uint32_t> &steer) {
  CommitRequest request;
  request.seal = seal;
  request.at_frame = at_frame;
  request.frame = frame;
  request.next_frame = next_frame;
  request.half_size = half_size;
  return commit_check(image, request, steer);
}

}  // namespace prs
