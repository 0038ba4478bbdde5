#include "prs_model.h"

#include <algorithm>
#include <stdexcept>

namespace prs {

int64_t sat16(int64_t x) { return std::min<int64_t>(32767, std::max<int64_t>(-32768, x)); }

int64_t rnd(int64_t x, unsigned s) {
  if (s == 0) return x;
  return (x + (int64_t(1) << (s - 1))) >> s;
}

Sample pack_sample(uint32_t word) {
  Sample s;
  s.i = int16_t(word & 0xFFFFu);
  s.q = int16_t(word >> 16);
  return s;
}

uint32_t unpack_sample(Sample s) { return uint32_t(uint16_t(s.i)) | (uint32_t(uint16_t(s.q)) << 16); }

// cubes

void RangeCube::resize(unsigned range_bins, unsigned chirps) {
  R = range_bins;
  Nc = chirps;
  data.assign(size_t(R) * Nc * kReceivers, Sample{});
  exponent.assign(Nc, 0);
}

void RdCube::resize(unsigned range_bins, unsigned doppler_bins, unsigned channels) {
  R = range_bins;
  N_d = doppler_bins;
  C = channels;
  data.assign(size_t(R) * N_d * C, Sample{});
}

uint64_t range_cube_offset(const Profile &p, unsigned r, unsigned c, unsigned rx) {
  return (uint64_t(r / 4) * p.Nc + c) * 256 + (r % 4) * 64 + rx * 4;
}

uint64_t exponent_offset(const Profile &p, unsigned c) { return p.exponent_base + c; }

uint64_t rd_cube_offset(const Profile &p, unsigned r, unsigned d, unsigned v) {
  return p.rd_base + (uint64_t(r) * p.N_d + d) * p.C * 4 + uint64_t(v) * 4;
}

namespace {

void put_word(std::vector<uint8_t> &bytes, uint64_t offset, uint32_t word) {
  for (unsigned b = 0; b < 4; ++b) bytes[offset + b] = uint8_t(word >> (8 * b));
}

uint32_t get_word(const std::vector<uint8_t> &bytes, uint64_t offset) {
  uint32_t word = 0;
  for (unsigned b = 0; b < 4; ++b) word |= uint32_t(bytes.at(offset + b)) << (8 * b);
  return word;
}

}  // namespace

void write_range_cube(const Profile &p, const RangeCube &cube, std::vector<uint8_t> &half) {
  if (half.size() < p.footprint) half.resize(p.footprint, 0);
  for (unsigned c = 0; c < p.Nc; ++c) {
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned rx = 0; rx < kReceivers; ++rx)
        put_word(half, range_cube_offset(p, r, c, rx), unpack_sample(cube.at(r, c, rx)));
    half[exponent_offset(p, c)] = cube.exponent[c] & 0x0F;
  }
}

RangeCube read_range_cube(const Profile &p, const std::vector<uint8_t> &half) {
  RangeCube cube;
  cube.resize(p.R, p.Nc);
  for (unsigned c = 0; c < p.Nc; ++c) {
    for (unsigned r = 0; r < p.R; ++r)
      for (unsigned rx = 0; rx < kReceivers; ++rx)
        cube.at(r, c, rx) = pack_sample(get_word(half, range_cube_offset(p, r, c, rx)));
    cube.exponent[c] = half.at(exponent_offset(p, c));
  }
  return cube;
}

void write_rd_cube(const Profile &p, const RdCube &cube, std::vector<uint8_t> &half) {
  if (half.size() < p.footprint) half.resize(p.footprint, 0);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d)
      for (unsigned v = 0; v < p.C; ++v) put_word(half, rd_cube_offset(p, r, d, v), unpack_sample(cube.at(r, d, v)));
}

RdCube read_rd_cube(const Profile &p, const std::vector<uint8_t> &half) {
  RdCube cube;
  cube.resize(p.R, p.N_d, p.C);
  for (unsigned r = 0; r < p.R; ++r)
    for (unsigned d = 0; d < p.N_d; ++d)
      for (unsigned v = 0; v < p.C; ++v) cube.at(r, d, v) = pack_sample(get_word(half, rd_cube_offset(p, r, d, v)));
  return cube;
}

// whole frame

FrameOutput run_frame(const Profile &p, const std::vector<uint32_t> &steer, const std::vector<Channels> &chirps,
                      uint16_t frame, unsigned slot) {
  if (chirps.size() != p.Nc) throw std::invalid_argument("run_frame: chirp count differs from Nc");
  FrameOutput out;
  out.range.resize(p.R, p.Nc);

  // capture
  DfeState state;
  dfe_frame_start(state);
  for (unsigned c = 0; c < p.Nc; ++c) {
    Channels decimated;
    dfe_chirp(p, state, chirps[c], decimated, out.stats);
    if (c == 0) out.dfe_first_chirp = decimated;
    Channels spectrum;
    int64_t largest = 0;
    out.range.exponent[c] = uint8_t(rfft_chirp(p, decimated, spectrum, &largest));
    out.largest_range = std::max(out.largest_range, largest);
    for (unsigned rx = 0; rx < kReceivers; ++rx)
      for (unsigned r = 0; r < p.R; ++r) out.range.at(r, c, rx) = spectrum[rx][r];
  }

  // processing
  out.rd = dfft_frame(p, out.range, &out.largest_doppler);
  write_range_cube(p, out.range, out.half);
  write_rd_cube(p, out.rd, out.half);
  out.cfar = cfar_frame(p, out.rd);
  for (const Detection &det : out.cfar.detections) {
    out.beams.push_back(beamform_cell(p, out.rd, det.r, det.d, steer));
    out.detection_records.push_back(detection_record(frame, det, out.beams.back()));
  }

  // frame summary
  FrameSummary &s = out.summary;
  s.frame = frame;
  s.slot = slot;
  s.status = out.cfar.over_max ? kTruncated : kGood;
  s.records = unsigned(out.detection_records.size());
  s.dropped = out.cfar.over_max;
  s.over_max = out.cfar.over_max != 0;
  s.full_scale = uint32_t(std::min<uint64_t>(out.stats.full_scale, 0xFFFFFF));
  s.blanked = uint32_t(std::min<uint64_t>(out.stats.blanked, 0xFFFFFF));
  s.max_exponent = largest_exponent(out.range);
  return out;
}

}  // namespace prs
