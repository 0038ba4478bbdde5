#include <cstdio>
#include <regex>

#include "top_bench.h"

namespace prs_tb {

namespace {

// the requirements' full-rate profile: frame 1 is captured at the full input rate while frame 0 runs its
// Doppler FFTs and beamforming, against the reference memory
void fullrate_overlap_case(Bench &b) {
  Env &env = b.env;
  const unsigned n_tx = case_option("n_tx", 8), loops = case_option("loops", 32);
  env.axi.cfg = MemConfig::reference_system();
  env.src.gap = 0.0;
  prs::Profile p = base_profile(10, 0, n_tx, loops, 5);
  p.alpha = 8 * 256;
  const SlotSetup setup = prepare_slot(p, b.host.layout.steer(0));
  std::printf("  profile: 1,024 points, decimation 1, %u transmitters, %u loops, %u chirps, %u beats per frame\n", n_tx,
              loops, setup.profile.Nc, setup.profile.Nc * 2048);
  if (!b.bring_up(0, setup)) return;

  // frame 0's reads by kind while frame 1 is accepted at the ingress
  uint64_t last_accept = 0, accepted = 0, gaps = 0;
  const uint64_t frame_beats = uint64_t(setup.profile.Nc) * 2048;
  env.src.on_accept = [&](const Beat &) {
    if (accepted && env.ing_cycle != last_accept + 1) gaps++;
    last_accept = env.ing_cycle;
    accepted++;
  };
  uint64_t doppler_during = 0, angle_during = 0, doppler_total = 0, angle_total = 0;
  const uint64_t steer_base = setup.profile.steer_base, steer_bytes = uint64_t(setup.steer.size()) * 4;
  const uint64_t half0 = b.host.layout.half[0], half_bytes = b.host.layout.half_size;
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    if (uint16_t(user) != 0) return;
    const bool capturing = accepted > frame_beats && accepted < 2 * frame_beats;
    const bool angle = (addr >= steer_base && addr < steer_base + steer_bytes) ||
                       (addr >= half0 + setup.profile.rd_base && addr < half0 + half_bytes);
    const bool doppler = !angle && addr >= half0 && addr < half0 + setup.profile.rd_base;
    doppler_total += doppler;
    angle_total += angle;
    doppler_during += doppler && capturing;
    angle_during += angle && capturing;
  };

  b.push_good(0, setup, simple_scene(61, 2), "full rate, frame 0");
  b.push_good(0, setup, simple_scene(62, 2), "full rate, frame 1");
  const uint64_t start = env.core_cycle;
  b.wait_frames(uint64_t(setup.profile.Nc) * 2048 * 4 * 3 + 3000000, 20000);
  const uint64_t cycles = env.core_cycle - start;

  env.check(accepted == 2 * frame_beats && gaps == 0,
            "every beat accepted on consecutive ingress cycles (" + std::to_string(accepted) + " of " +
                std::to_string(2 * frame_beats) + " beats, " + std::to_string(gaps) + " gaps)");
  b.check_src_ready("full rate");
  env.check(doppler_during > 0 && angle_during > 0,
            "frame 0 read its range cube and gathered for its beams while frame 1 was captured (" +
                std::to_string(doppler_during) + " and " + std::to_string(angle_during) + " bursts)");
  b.check_reg(PRS_FRAMES_DONE, 2, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "FRAMES_ABORTED, no capture overrun");

  std::printf("  beats accepted: %llu, ingress gaps: %llu, TREADY low cycles: %llu\n", (unsigned long long)accepted,
              (unsigned long long)gaps, (unsigned long long)env.src.ready_drops);
  std::printf("  frame 0 read bursts during frame 1 capture: Doppler %llu of %llu, angle %llu of %llu\n",
              (unsigned long long)doppler_during, (unsigned long long)doppler_total, (unsigned long long)angle_during,
              (unsigned long long)angle_total);
  std::printf("  max outstanding: %u writes, %u reads; %llu core cycles from the first beat to the last record\n",
              env.axi.stats.max_writes_out, env.axi.stats.max_reads_out, (unsigned long long)cycles);
  env.src.on_accept = nullptr;
  env.axi.on_read_addr = nullptr;

  const std::string text = env.finalize();
  std::smatch m;
  if (std::regex_search(text, m, std::regex("cube_wr elastic peak fill: ([0-9]+) beats")))
    std::printf("  elastic buffer peak fill: %s beats\n", m[1].str().c_str());
  else
    env.check(false, "elastic buffer peak fill reported by the capture checker");
}

Layout fullrate_layout() {
  Layout l;
  l.half_size = 0x04000000ull;
  return l;
}

CaseRegistration fullrate_registration("fullrate_overlap", fullrate_overlap_case, fullrate_layout(), 40000000);

}  // namespace

}  // namespace prs_tb
