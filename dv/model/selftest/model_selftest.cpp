#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <random>
#include <string>

#include "prs_model.h"
#include "prs_regs.h"

using namespace prs;

namespace {

int failures = 0;
std::string out_dir;

void check(bool ok, const std::string &what) {
  std::printf("%-6s %s\n", ok ? "pass" : "FAIL", what.c_str());
  if (!ok) ++failures;
}

std::ofstream open_out(const std::string &name) {
  std::ofstream f(out_dir + "/" + name);
  if (!f) {
    std::printf("FAIL   cannot write %s/%s\n", out_dir.c_str(), name.c_str());
    std::exit(2);
  }
  return f;
}

template <typename T>
void write_binary(const std::string &name, const std::vector<T> &data) {
  std::ofstream f = open_out(name);
  f.write(reinterpret_cast<const char *>(data.data()), std::streamsize(data.size() * sizeof(T)));
}

std::mt19937_64 rng(20261220);

int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng); }

const double pi = std::acos(-1.0);

int16_t clamp16(double v) { return int16_t(std::lround(std::fmin(32767.0, std::fmax(-32768.0, v)))); }

// profile images

struct ImageBuilder {
  Image words = Image(kImageWords, 0);
  void window(unsigned base, unsigned n, int16_t value) {
    uint32_t &w = words[base + n / 2];
    if (n & 1) w = (w & 0xFFFFu) | (uint32_t(uint16_t(value)) << 16);
    else w = (w & 0xFFFF0000u) | uint16_t(value);
  }
};

int16_t hann(unsigned n, unsigned length) {
  return clamp16(32767.0 * 0.5 * (1.0 - std::cos(2.0 * pi * (n + 0.5) / length)));
}

Image basic_image(unsigned range_log2, unsigned n_tx, unsigned loops, unsigned dop_log2, unsigned dop_shift) {
  ImageBuilder b;
  const unsigned R = 1u << range_log2;
  b.words[PRS_IMG_CAPTURE] = PRS_CAP_RANGE_LOG2(range_log2) | PRS_CAP_DEC(0) | PRS_CAP_NTX(n_tx) | PRS_CAP_LOOPS(loops);
  b.words[PRS_IMG_DFE] = 0;
  b.words[PRS_IMG_DOPPLER] = PRS_DOP_LOG2(dop_log2) | PRS_DOP_SHIFT(dop_shift);
  b.words[PRS_IMG_CFAR0] = PRS_CFAR_MODE(0) | PRS_CFAR_COMB(0) | PRS_CFAR_RG_GUARD(2) | PRS_CFAR_RG_TRAIN_LOG2(3) |
                           PRS_CFAR_DP_GUARD(2) | PRS_CFAR_DP_TRAIN_LOG2(3);
  b.words[PRS_IMG_CFAR1] = PRS_CFAR_ALPHA(8 * 256) | PRS_CFAR_INT_SHIFT(4) | PRS_CFAR_MAX_DETS(64);
  b.words[PRS_IMG_ANGLE] = PRS_ANGLE_N_AZ(8) | PRS_ANGLE_N_EL(2);
  b.words[PRS_IMG_STEER_LO] = 0x10000;
  for (unsigned n = 0; n < R; ++n) b.window(PRS_IMG_RWIN, n, hann(n, R));
  for (unsigned l = 0; l < loops; ++l) b.window(PRS_IMG_DWIN, l, hann(l, loops));
  for (unsigned v = 0; v < 192; ++v) b.words[PRS_IMG_CAL + v] = 16384;
  for (unsigned k = 0; k < 16; ++k) b.words[PRS_IMG_IQ + k] = 16384;
  return b.words;
}

std::vector<uint32_t> steering_matrix(const Profile &p) {
  // uniform linear array over the receivers of transmitter 0, one elevation row tilted
  std::vector<uint32_t> steer(size_t(p.beams) * p.C, 0);
  for (unsigned el = 0; el < p.n_el; ++el)
    for (unsigned az = 0; az < p.n_az; ++az)
      for (unsigned v = 0; v < p.C; ++v) {
        const double u = (double(az) - p.n_az / 2.0) / p.n_az + 0.05 * el;
        const double phase = -pi * u * (v % 16);
        Sample a;
        a.i = clamp16(32767.0 / 16 * std::cos(phase));
        a.q = clamp16(32767.0 / 16 * std::sin(phase));
        steer[size_t(el * p.n_az + az) * p.C + v] = unpack_sample(a);
      }
  return steer;
}

// fft against numpy and the python bit-exact rendition

void fft_cases() {
  int64_t worst = 0;
  for (unsigned log2n = 5; log2n <= 10; ++log2n) {
    const unsigned n = 1u << log2n;
    for (const char *kind : {"random", "tone", "bound"}) {
      std::vector<Cpx> x(n);
      const double bin = 0.37 * n + 0.29;
      const unsigned k = unsigned(uniform(0, n - 1));
      for (unsigned t = 0; t < n; ++t) {
        if (std::string(kind) == "random") {
          x[t] = {uniform(-32768, 32767), uniform(-32768, 32767)};
        } else if (std::string(kind) == "tone") {
          x[t] = {clamp16(32767.0 * std::cos(2 * pi * bin * t / n)), clamp16(32767.0 * std::sin(2 * pi * bin * t / n))};
        } else {
          // input aligned to the kernel of bin k makes that bin's I component largest
          const double angle = 2 * pi * double(k) * t / n;
          x[t] = {std::cos(angle) >= 0 ? 32767 : -32767, std::sin(angle) >= 0 ? 32767 : -32767};
        }
      }
      std::vector<Cpx> y(x);
      const int64_t largest = fft_fixed(y, log2n);
      worst = std::max(worst, largest);
      check(fits27(largest), "fft " + std::to_string(n) + " " + kind + ": every component within 27 bits (largest " +
                                 std::to_string(largest) + ")");
      std::vector<int64_t> flat;
      for (unsigned t = 0; t < n; ++t) {
        flat.push_back(x[t].i);
        flat.push_back(x[t].q);
        flat.push_back(y[t].i);
        flat.push_back(y[t].q);
      }
      write_binary("fft_" + std::to_string(log2n) + "_" + kind + ".bin", flat);
    }
  }
  std::printf("info   largest FFT component over all cases %lld (limit %lld)\n", (long long)worst,
              (long long)kFft27Limit);

  // twiddle rounding margin: a value near a half would make the table depend on libm
  double margin = 1.0;
  for (unsigned i = 0; i < 1024; ++i) {
    for (double v : {32768.0 * std::cos(2 * pi * i / 1024.0), 32768.0 * std::sin(2 * pi * i / 1024.0)}) {
      const double frac = std::fabs(v - std::trunc(v));
      if (std::fabs(v) != std::trunc(std::fabs(v))) margin = std::min(margin, std::fabs(frac - 0.5));
    }
  }
  std::printf("info   twiddle values stay at least %.6f from a rounding half\n", margin);
  check(margin > 1e-6, "twiddle rounding does not depend on the last bits of cos and sin");
  check(twiddles()[0].c == 32767 && twiddles()[0].s == 0 && twiddles()[256].s == 32767 && twiddles()[512].c == -32768,
        "twiddle clamps at 32,767 and keeps -32,768");
  std::vector<int64_t> table;
  for (const Twiddle &t : twiddles()) {
    table.push_back(t.c);
    table.push_back(t.s);
  }
  write_binary("twiddles.bin", table);
}

// crc

void crc_cases() {
  std::ofstream f = open_out("crc.txt");
  for (unsigned count : {0u, 1u, 2u, 7u, 64u, 2048u}) {
    std::vector<uint32_t> words(count);
    for (uint32_t &w : words) w = uint32_t(uniform(0, 0xFFFFFFFFll));
    f << count << " " << crc32_words(words);
    for (uint32_t w : words) f << " " << w;
    f << "\n";
  }
}

// cordic and parabolic

void post_cases() {
  std::ofstream f = open_out("cordic.txt");
  std::vector<std::pair<int32_t, int32_t>> inputs = {{32767, 0},     {-32768, 0},     {0, 32767},    {0, -32768},
                                                     {-32768, -32768}, {32767, 32767}, {-32768, 32767}, {1000, -1},
                                                     {-1000, 1},     {-1000, -1},     {0, 0},        {1, 0}};
  for (int n = 0; n < 4000; ++n) inputs.push_back({int32_t(uniform(-32768, 32767)), int32_t(uniform(-32768, 32767))});
  for (int n = 0; n < 500; ++n) inputs.push_back({int32_t(uniform(-300, 300)), int32_t(uniform(-300, 300))});
  for (auto [i, q] : inputs) {
    const Polar p = cordic(i, q);
    f << i << " " << q << " " << p.magnitude << " " << p.phase << "\n";
  }

  std::ofstream g = open_out("parabolic.txt");
  std::vector<std::array<uint64_t, 3>> triples = {{0, 1, 1}, {1, 1, 0}, {5, 10, 5}, {10, 10, 10}, {0, 0, 0},
                                                  {20, 10, 0}, {0xFFFFFFFFu, 0xFFFFFFFFu, 0}, {0, 0xFFFFFFFFu, 0xFFFFFFFEu}};
  for (int n = 0; n < 4000; ++n) {
    const uint64_t p0 = uint64_t(uniform(1, 0xFFFFFFFFll));
    triples.push_back({uint64_t(uniform(0, int64_t(p0))), p0, uint64_t(uniform(0, int64_t(p0)))});
  }
  for (int n = 0; n < 500; ++n) triples.push_back({uint64_t(uniform(0, 2000)), uint64_t(uniform(0, 2000)), uint64_t(uniform(0, 2000))});
  for (auto t : triples) g << t[0] << " " << t[1] << " " << t[2] << " " << parabolic(t[0], t[1], t[2]) << "\n";
}

// cfar on small synthetic maps

void cfar_cases() {
  std::ofstream f = open_out("cfar.txt");
  unsigned index = 0;
  for (unsigned mode = 0; mode < 4; ++mode) {
    for (unsigned comb = 0; comb < 4; ++comb) {
      Profile p;
      p.R = 24;
      p.N_d = 32;
      p.cfar_mode = mode;
      p.cfar_comb = comb;
      p.rg_guard = unsigned(uniform(0, 4));
      p.rg_train_log2 = unsigned(uniform(1, 3));
      p.dp_guard = unsigned(uniform(0, 4));
      p.dp_train_log2 = unsigned(uniform(1, 3));
      p.t_r = 1u << p.rg_train_log2;
      p.t_d = 1u << p.dp_train_log2;
      p.os_k_range = unsigned(uniform(1, 2 * p.t_r));
      p.os_k_dop = unsigned(uniform(1, 2 * p.t_d));
      p.alpha = unsigned(uniform(2 * 256, 6 * 256));
      p.max_dets = (index % 5 == 4) ? 3 : 1024;
      std::vector<uint32_t> map(size_t(p.R) * p.N_d);
      for (uint32_t &m : map) m = uint32_t(uniform(0, 1000));
      for (int t = 0; t < 12; ++t) map[size_t(uniform(0, p.R - 1)) * p.N_d + size_t(uniform(0, p.N_d - 1))] = uint32_t(uniform(3000, 0xFFFFFFFFll));
      map[5] = 0xFFFFFFFFu;
      const CfarResult result = cfar_frame_map(p, map);
      f << "case " << p.R << " " << p.N_d << " " << mode << " " << comb << " " << p.rg_guard << " " << p.t_r << " "
        << p.dp_guard << " " << p.t_d << " " << p.os_k_range << " " << p.os_k_dop << " " << p.alpha << " "
        << p.max_dets << " " << result.over_max << "\n";
      for (uint32_t m : map) f << m << " ";
      f << "\n" << result.detections.size();
      for (const Detection &d : result.detections)
        f << " " << d.r << " " << d.d << " " << d.m << " " << d.z << " " << d.range_lo << " " << d.range_hi << " "
          << d.dop_lo << " " << d.dop_hi;
      f << "\n";
      ++index;
    }
  }
}

// dfe against the python rendition

void dfe_cases() {
  check(dfe_filters_available(), "DFE coefficient table present");
  if (!dfe_filters_available()) return;
  std::ofstream taps = open_out("dfe_taps.txt");
  for (int32_t h : dfe_filters().halfband) taps << h << " ";
  taps << "\n";
  for (int32_t h : dfe_filters().polyphase) taps << h << " ";
  taps << "\n";

  for (unsigned dec = 0; dec < 3; ++dec) {
    Image image = basic_image(7, 1, 32, 5, 0);
    image[PRS_IMG_CAPTURE] |= PRS_CAP_DEC(dec);
    image[PRS_IMG_DFE] = PRS_DFE_DC_SHIFT(4 + dec) | PRS_DFE_BLANK_LEN(5 - dec) | PRS_DFE_BLANK_THRESH(30000);
    for (unsigned k = 0; k < 16; ++k)
      image[PRS_IMG_IQ + k] = uint32_t(uint16_t(int16_t(uniform(12000, 20000)))) |
                              (uint32_t(uint16_t(int16_t(uniform(-3000, 3000)))) << 16);
    const Profile p = decode_profile(image);
    const unsigned length = p.R * p.D;
    DfeState state;
    dfe_frame_start(state);
    DfeStats stats;
    std::vector<int64_t> inputs, outputs;
    bool lengths_ok = true;
    std::ofstream f = open_out("dfe_" + std::to_string(p.D) + ".txt");
    f << p.R << " " << p.D << " " << p.dc_shift << " " << p.blank_len << " " << p.blank_thresh << " 3\n";
    for (unsigned k = 0; k < 16; ++k) f << p.iq_a[k] << " " << p.iq_b[k] << "\n";
    for (unsigned c = 0; c < 3; ++c) {
      Channels in, out;
      for (unsigned rx = 0; rx < 16; ++rx) {
        in[rx].resize(length);
        const double bin = uniform(1, 200) / 1000.0;
        for (unsigned n = 0; n < length; ++n) {
          const double phase = 2 * pi * bin * n;
          in[rx][n].i = clamp16(3000 + 12000 * std::cos(phase) + double(uniform(-3000, 3000)));
          in[rx][n].q = clamp16(-1500 + 12000 * std::sin(phase) + double(uniform(-3000, 3000)));
        }
        for (int burst = 0; burst < 3; ++burst) {
          const unsigned at = unsigned(uniform(0, length - 1));
          in[rx][at].i = int16_t(uniform(0, 1) ? 32767 : -32768);
          if (at + 1 < length) in[rx][at + 1].q = int16_t(uniform(30000, 32767));
        }
        in[rx][0].q = 31000;
        in[rx][length - 1].i = -31000;
        if (rx == 3) {
          for (unsigned n = 0; n < length; ++n) in[rx][n] = {int16_t(32767 - (n & 1)), -32768};
        }
      }
      dfe_chirp(p, state, in, out, stats);
      for (unsigned rx = 0; rx < 16; ++rx) {
        lengths_ok = lengths_ok && out[rx].size() == p.R;
        for (unsigned n = 0; n < length; ++n) {
          inputs.push_back(in[rx][n].i);
          inputs.push_back(in[rx][n].q);
        }
        for (unsigned n = 0; n < p.R; ++n) {
          outputs.push_back(out[rx][n].i);
          outputs.push_back(out[rx][n].q);
        }
      }
    }
    check(lengths_ok, "DFE decimation by " + std::to_string(p.D) + " gives R samples per chirp");
    f << stats.full_scale << " " << stats.blanked << "\n";
    write_binary("dfe_" + std::to_string(p.D) + "_in.bin", inputs);
    write_binary("dfe_" + std::to_string(p.D) + "_out.bin", outputs);
  }
}

// layouts, records and ring

void layout_cases() {
  const Profile p = decode_profile(basic_image(7, 3, 20, 5, 0));
  check(range_cube_offset(p, 5, 2, 3) == (uint64_t(1) * p.Nc + 2) * 256 + 64 + 12, "range cube offset of (5, 2, 3)");
  check(p.exponent_base == uint64_t(128) * 60 * 64 && exponent_offset(p, 7) == p.exponent_base + 7,
        "exponent table after the range cube");
  check(p.rd_base == p.exponent_base + 4096 && rd_cube_offset(p, 1, 2, 5) == p.rd_base + (32 + 2) * 48 * 4 + 20,
        "range-Doppler cube after the 4 KB exponent table");
  check(p.footprint == uint64_t(128) * 60 * 64 + 4096 + uint64_t(128) * 32 * 48 * 4, "footprint F");

  RangeCube range;
  range.resize(p.R, p.Nc);
  for (Sample &s : range.data) s = {int16_t(uniform(-32768, 32767)), int16_t(uniform(-32768, 32767))};
  for (uint8_t &e : range.exponent) e = uint8_t(uniform(0, 11));
  RdCube rd;
  rd.resize(p.R, p.N_d, p.C);
  for (Sample &s : rd.data) s = {int16_t(uniform(-32768, 32767)), int16_t(uniform(-32768, 32767))};
  std::vector<uint8_t> half;
  write_range_cube(p, range, half);
  write_rd_cube(p, rd, half);
  const RangeCube range_back = read_range_cube(p, half);
  const RdCube rd_back = read_rd_cube(p, half);
  bool same = range_back.exponent == range.exponent && half.size() == p.footprint;
  for (size_t n = 0; n < range.data.size(); ++n)
    same = same && range.data[n].i == range_back.data[n].i && range.data[n].q == range_back.data[n].q;
  for (size_t n = 0; n < rd.data.size(); ++n) same = same && rd.data[n].i == rd_back.data[n].i && rd.data[n].q == rd_back.data[n].q;
  check(same, "cube half written and read back");
  const Sample probe = range.at(6, 3, 9);
  const uint64_t at = ((6 / 4) * uint64_t(p.Nc) + 3) * 256 + 2 * 64 + 9 * 4;
  check(half[at] == uint8_t(probe.i) && half[at + 1] == uint8_t(uint16_t(probe.i) >> 8) && half[at + 2] == uint8_t(probe.q),
        "sample bytes little-endian, I in bits 15:0");
}

void ring_cases() {
  // minimum ring, host idle: frames fill it, then frame records stop fitting
  Ring ring(64);
  std::vector<Record> dets(20, Record{});
  unsigned recorded = 0, counted = 0, dropped = 0;
  bool every_frame_accounted = true;
  for (uint16_t frame = 0; frame < 6; ++frame) {
    FrameSummary s;
    s.frame = frame;
    const Ring::Outcome o = ring.write_frame(s, dets);
    if (o.recorded) {
      ++recorded;
      const Record &fr = ring.memory[o.frame_index];
      const unsigned records = (fr[1] >> 16) & 0x7FF;
      dropped += fr[2] & 0xFFFF;
      counted += fr[3] & 0xFFFF;
      every_frame_accounted = every_frame_accounted && records + (fr[2] & 0xFFFF) == dets.size();
      every_frame_accounted = every_frame_accounted && o.writes.back().first == o.frame_index;
    }
  }
  check(recorded == 4 && ring.unread() == 64 && ring.unrecorded == 2 && ring.first_unrecorded == 4,
        "minimum ring fills: 4 frame records, frames 4 and 5 unrecorded");
  check(every_frame_accounted && dropped == 4 * 20 - (64 - 4), "every detection of a recorded frame written or counted");
  check(ring.head_register() == 0x80000000u, "head wraps with the wrap bit set when the ring is full");

  // host reads everything, the next record carries the count
  ring.read(ring.unread());
  FrameSummary s;
  s.frame = 6;
  const Ring::Outcome o = ring.write_frame(s, {});
  const Record &fr = ring.memory[o.frame_index];
  check(o.recorded && (fr[3] & 0xFFFF) == 2 && (fr[3] >> 16) == 4 && ring.unrecorded == 0,
        "next frame record carries 2 unrecorded frames from frame 4");
  check(fr[0] == (0xF1u | (6u << 16)) && fr[7] == 0, "frame record type and number");
  check(ring.unread() == 1 && (ring.tail_register() & PRS_RING_WRAP) != 0, "tail carries the wrap bit after reading a full ring");
}

void commit_cases() {
  Image image = basic_image(8, 2, 40, 6, 5);
  Profile p = decode_profile(image);
  std::vector<uint32_t> steer = steering_matrix(p);
  image[PRS_IMG_STEER_CRC] = crc32_words(steer);
  p = decode_profile(image);
  const uint32_t seal = crc32_words(image);
  CommitRequest request;
  request.seal = seal;
  request.half_size = p.footprint;
  check(ranges_legal(p), "legal profile passes the range checks");
  check(commit_check(image, request, steer) == 0, "legal commit accepted");

  CommitRequest r = request;
  r.slot_idle = false;
  r.other_pending = true;
  check(commit_check(image, r, steer) == PRS_RSN_COMMIT_BUSY, "named slot not idle: COMMIT_BUSY before COMMIT_PENDING");
  r = request;
  r.other_pending = true;
  check(commit_check(image, r, steer) == PRS_RSN_COMMIT_PENDING, "other slot pending: COMMIT_PENDING");
  r = request;
  r.at_frame = true;
  r.frame = 0xFFFF;
  r.next_frame = 2;
  check(commit_check(image, r, steer) == PRS_RSN_COMMIT_FRAME, "AT_FRAME behind the next frame: COMMIT_FRAME");
  r.frame = 2;
  check(commit_check(image, r, steer) == 0, "AT_FRAME equal to the next frame accepted");
  r.next_frame = 0xFFF0;
  r.frame = 0x0005;
  check(commit_check(image, r, steer) == 0, "AT_FRAME ahead across the 16-bit wrap accepted");
  r = request;
  r.image_ecc_error = true;
  r.seal = seal ^ 1;
  check(commit_check(image, r, steer) == PRS_RSN_COMMIT_ECC, "image ECC error comes before the CRC");

  Image bad = image;
  bad[PRS_IMG_CAPTURE] = (bad[PRS_IMG_CAPTURE] & ~0xFu) | 11;
  r = request;
  r.half_size = 0;
  check(commit_check(bad, r, steer) == PRS_RSN_COMMIT_CRC, "stale seal: COMMIT_CRC before range and footprint");
  r.seal = crc32_words(bad);
  check(commit_check(bad, r, steer) == PRS_RSN_COMMIT_RANGE, "range_log2 of 11: COMMIT_RANGE before footprint");
  r = request;
  r.half_size = p.footprint - 4096;
  check(commit_check(image, r, std::vector<uint32_t>()) == PRS_RSN_COMMIT_FOOT, "half too small: COMMIT_FOOT before steering");
  std::vector<uint32_t> steer_bad = steer;
  steer_bad[3] ^= 0x100;
  check(commit_check(image, request, steer_bad) == PRS_RSN_COMMIT_STEER, "steering matrix CRC: COMMIT_STEER");

  // each range rule alone
  struct Case {
    const char *name;
    unsigned word;
    uint32_t mask, value;
  };
  const Case cases[] = {
      {"decimation code 3", PRS_IMG_CAPTURE, 0x30, 0x30},
      {"DDM with bands_log2 0", PRS_IMG_CAPTURE, PRS_CAP_DDM, PRS_CAP_DDM},
      {"n_tx 0", PRS_IMG_CAPTURE, 0xF000, 0},
      {"n_tx 13", PRS_IMG_CAPTURE, 0xF000, PRS_CAP_NTX(13)},
      {"loops N_d / 2", PRS_IMG_CAPTURE, 0x3FF0000, PRS_CAP_LOOPS(32)},
      {"loops N_d + 1", PRS_IMG_CAPTURE, 0x3FF0000, PRS_CAP_LOOPS(65)},
      {"blank_len 8", PRS_IMG_DFE, 0xF0, PRS_DFE_BLANK_LEN(8)},
      {"dop_log2 10", PRS_IMG_DOPPLER, 0xF, PRS_DOP_LOG2(10)},
      {"rg_guard 5", PRS_IMG_CFAR0, 0x70, PRS_CFAR_RG_GUARD(5)},
      {"rg_train_log2 0", PRS_IMG_CFAR0, 0x300, 0},
      {"dp_train_log2 5", PRS_IMG_CFAR0, 0x70000, PRS_CFAR_DP_TRAIN_LOG2(5)},
      {"OS with os_k_range 0", PRS_IMG_CFAR0, 0x3 | 0xF00000 | 0x1F000000, PRS_CFAR_MODE(3) | PRS_CFAR_OS_K_DOP(3)},
      {"int_shift 9", PRS_IMG_CFAR1, 0xF0000, PRS_CFAR_INT_SHIFT(9)},
      {"max_dets 0", PRS_IMG_CFAR1, 0x7FF00000, 0},
      {"max_dets 1,025", PRS_IMG_CFAR1, 0x7FF00000, PRS_CFAR_MAX_DETS(1025)},
      {"n_az x n_el 257", PRS_IMG_ANGLE, 0x1FF01FF, PRS_ANGLE_N_AZ(257) | PRS_ANGLE_N_EL(1)},
      {"steering base not 4 KB aligned", PRS_IMG_STEER_LO, 0xFFFFFFFF, 0x10020},
  };
  for (const Case &c : cases) {
    Image w = image;
    w[c.word] = (w[c.word] & ~c.mask) | c.value;
    CommitRequest q = request;
    q.seal = crc32_words(w);
    q.half_size = uint64_t(1) << 36;
    check(commit_check(w, q, steer) == PRS_RSN_COMMIT_RANGE, std::string("range rule: ") + c.name);
  }
  Image os_ok = image;
  os_ok[PRS_IMG_CFAR0] = (os_ok[PRS_IMG_CFAR0] & ~0x1FF00003u) | PRS_CFAR_OS_K_RANGE(2 * 8) | PRS_CFAR_OS_K_DOP(2 * 8);
  check(ranges_legal(decode_profile(os_ok)), "os_k at 2 t accepted in OS mode (mode CA keeps k unchecked)");
  Image big = basic_image(10, 12, 32, 5, 0);
  check(!ranges_legal(decode_profile(big)), "C x N_d = 192 x 32 over 8,192 rejected");
  Image cells = basic_image(10, 4, 300, 9, 0);
  check(!ranges_legal(decode_profile(cells)), "R x Nc = 1,024 x 1,200 over 262,144 rejected");
  Image arm = basic_image(7, 1, 32, 5, 0);
  arm[PRS_IMG_CFAR0] = (arm[PRS_IMG_CFAR0] & ~0x77000u) | PRS_CFAR_DP_GUARD(4) | PRS_CFAR_DP_TRAIN_LOG2(4);
  check(!ranges_legal(decode_profile(arm)), "Doppler arm 2 (4 + 16) + 1 over 32 rejected");
}

// a full-scale target through the whole chain

void sqnr_case(const char *name, unsigned range_log2, unsigned n_tx, unsigned loops, unsigned dop_log2) {
  const unsigned dop_shift = dop_log2;
  Image image = basic_image(range_log2, n_tx, loops, dop_log2, dop_shift);
  Profile p = decode_profile(image);
  const std::vector<uint32_t> steer = steering_matrix(p);

  const double range_bin = 0.31 * p.R + 0.4, doppler_bin = 0.23 * p.N_d + 0.35, spatial = 0.18;
  std::vector<Channels> chirps(p.Nc);
  std::vector<int16_t> flat;
  for (unsigned c = 0; c < p.Nc; ++c) {
    const unsigned l = c / p.n_tx, t = c % p.n_tx;
    for (unsigned rx = 0; rx < 16; ++rx) {
      chirps[c][rx].resize(p.R);
      for (unsigned n = 0; n < p.R; ++n) {
        const double phase = 2 * pi * (range_bin * n / p.R + doppler_bin * (l + double(t) / p.n_tx) / p.N_d) + pi * spatial * rx;
        chirps[c][rx][n] = {clamp16(32767.0 * std::cos(phase)), clamp16(32767.0 * std::sin(phase))};
        flat.push_back(chirps[c][rx][n].i);
        flat.push_back(chirps[c][rx][n].q);
      }
    }
  }
  const FrameOutput out = run_frame(p, steer, chirps, 7, 1);

  bool dfe_identity = true;
  for (unsigned rx = 0; rx < 16; ++rx)
    for (unsigned n = 0; n < p.R; ++n)
      dfe_identity = dfe_identity && out.dfe_first_chirp[rx][n].i == chirps[0][rx][n].i &&
                     out.dfe_first_chirp[rx][n].q == chirps[0][rx][n].q;
  check(dfe_identity, std::string(name) + ": DFE with notch, blanking and I/Q correction off passes samples");
  check(fits27(out.largest_range) && fits27(out.largest_doppler), std::string(name) + ": FFT components within 27 bits");
  const RdCube rd_back = read_rd_cube(p, out.half);
  const RangeCube range_back = read_range_cube(p, out.half);
  bool half_ok = out.half.size() == p.footprint && range_back.exponent == out.range.exponent;
  for (size_t n = 0; n < rd_back.data.size() && half_ok; ++n)
    half_ok = rd_back.data[n].i == out.rd.data[n].i && rd_back.data[n].q == out.rd.data[n].q;
  for (size_t n = 0; n < range_back.data.size() && half_ok; ++n)
    half_ok = range_back.data[n].i == out.range.data[n].i && range_back.data[n].q == out.range.data[n].q;
  check(half_ok, std::string(name) + ": cube half image holds the frame's cubes and exponents");

  std::vector<int16_t> rd;
  for (const Sample &s : out.rd.data) {
    rd.push_back(s.i);
    rd.push_back(s.q);
  }
  std::vector<int16_t> params = {int16_t(p.R), int16_t(p.n_tx), int16_t(p.L), int16_t(p.N_d), int16_t(p.dop_shift),
                                 int16_t(largest_exponent(out.range))};
  for (unsigned c = 0; c < p.Nc; ++c) params.push_back(out.range.exponent[c]);
  for (unsigned n = 0; n < p.R; ++n) params.push_back(p.range_window[n]);
  for (unsigned l = 0; l < p.L; ++l) params.push_back(p.doppler_window[l]);
  write_binary(std::string("sqnr_") + name + "_params.bin", params);
  write_binary(std::string("sqnr_") + name + "_input.bin", flat);
  write_binary(std::string("sqnr_") + name + "_rd.bin", rd);

  // the target is detected at its bin
  const unsigned r0 = unsigned(std::lround(range_bin)), d0 = unsigned(std::lround(doppler_bin));
  bool found = false;
  for (const Detection &d : out.cfar.detections) found = found || (d.r == r0 && d.d == d0);
  std::printf("info   %s: %zu detections, largest exponent %u, frame record word 6 %u\n", name,
              out.cfar.detections.size(), largest_exponent(out.range), frame_record(out.summary)[6]);
  check(found, std::string(name) + ": target detected at range bin " + std::to_string(r0) + ", Doppler bin " +
                   std::to_string(d0));
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 2) {
    std::printf("usage: model_selftest <output folder>\n");
    return 2;
  }
  out_dir = argv[1];
  std::printf("model self-test, C++ part\n");
  fft_cases();
  crc_cases();
  post_cases();
  cfar_cases();
  dfe_cases();
  layout_cases();
  ring_cases();
  commit_cases();
  sqnr_case("r512_d128", 9, 1, 128, 7);
  sqnr_case("r1024_tx2_d64", 10, 2, 40, 6);
  sqnr_case("r128_tx4_d32", 7, 4, 20, 5);
  sqnr_case("r1024_tx8_d32", 10, 8, 32, 5);
  std::printf("model self-test, C++ part: %d failure%s\n", failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
