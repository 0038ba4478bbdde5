#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "top_bench.h"

namespace prs_tb {

namespace {

// processing time bound of the frame timing rule with a frame being captured during the whole of it
uint64_t timing_bound(const prs::Profile &p, unsigned detections) {
  const double limit = 6.0;
  const double bw = (limit - 0.56 * std::max(0.0, limit - 3.5) / p.D) * 16.0 / 200.0;
  const double cells = double(p.R) * p.C * p.N_d;
  const double drain = 4.0 * p.R + 6200.0;
  const double dop = std::max(cells / 4.0 + 200.0 * p.R / 4.0, double(p.C) * p.N_d + cells / 8.0 / bw);
  const double cfar = double(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4.0, p.C / 4.0);
  const double bursts = p.mimo ? p.n_tx : std::ceil(p.n_tx / 8.0) + 1.0;
  const double gather = std::max(64.0 * p.n_tx, 32.0 * bursts * 175.0 / 16.0);
  const double beam = std::ceil(detections / 32.0 + 1.0) * (std::max(double(p.beams) * p.V, gather) + 300.0);
  return uint64_t(std::ceil(drain + dop + cfar + beam));
}

// per decimation factor, one frame after idle input and then three frames as close as the rule allows; each
// frame's last ring write must come within the bound after its last sample, or after the bound of the frame ahead
void timing_rule_case(Bench &b) {
  Env &env = b.env;
  b.full = true;
  std::map<uint16_t, uint64_t> last_ring_write;
  auto tracker = env.axi.on_write;
  env.axi.on_write = [&](uint64_t addr, unsigned beats, uint32_t user) {
    const Layout &l = b.host.layout;
    if (addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32) last_ring_write[uint16_t(user)] = env.core_cycle;
    tracker(addr, beats, user);
  };
  std::vector<uint64_t> last_beat;
  uint64_t accepted = 0, per_frame = 0;
  env.src.on_accept = [&](const Beat &) {
    if (per_frame && ++accepted % per_frame == 0) last_beat.push_back(env.core_cycle);
  };

  // decimation 2, the fourth frame of decimation 1 and the frames of decimation 4 after the first run with
  // --opt all=1 only
  const bool all = case_option("all", 0) != 0;
  static std::deque<SlotSetup> setups;
  for (unsigned dec = 0; dec < 3; ++dec) {
    if (dec == 1 && !all) continue;
    const unsigned count = all ? 4 : dec == 2 ? 1 : 3;
    prs::Profile p = small_profile(7, dec);
    p.alpha = 6 * 256;
    setups.push_back(prepare_slot(p, b.host.layout.steer(dec)));
    const SlotSetup &setup = setups.back();
    if (dec == 0) {
      if (!b.bring_up(0, setup)) return;
    } else {
      // each decimation in its own slot, committed while the input is idle
      b.host.place_steer(setup);
      env.check(b.host.write_image(dec, setup.image) == 0, "slot " + std::to_string(dec) + " image written");
      b.host.commit(dec, setup.seal);
      const uint32_t status = b.host.wait_commit();
      env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot " + std::to_string(dec) + " armed (" + hex(status) + ")");
    }
    per_frame = uint64_t(setup.profile.Nc) * setup.profile.R * setup.profile.D * 2;
    accepted = 0;
    last_beat.clear();
    std::vector<uint16_t> frames;
    std::vector<uint64_t> bounds, release;
    auto releases_known = [&] {
      while (release.size() < last_beat.size()) {
        const size_t k = release.size();
        const uint64_t start = k <= 1 ? last_beat[k] : std::max(last_beat[k], release[k - 1]);
        release.push_back(start + bounds[k]);
      }
    };
    for (unsigned k = 0; k < count; ++k) {
      // frame k waits for the input to be free and, from the third on, for the release of frame k - 2
      env.run_until([&] {
        releases_known();
        return env.src.queue.empty() && (k < 3 || (release.size() >= k - 1 && env.core_cycle > release[k - 2]));
      }, 400000);
      Scene scene = simple_scene(370 + 10 * dec + k, 3);
      scene.noise_rms = 30.0;
      frames.push_back(b.push_good(dec, setup, scene, "decimation " + std::to_string(1 << dec)));
      const prs::FrameOutput out =
          prs::run_frame(setup.profile, setup.steer, frame_chirps(*b.expected.back().samples), frames.back(), dec);
      bounds.push_back(timing_bound(setup.profile, unsigned(out.detection_records.size())));
      if (k == 0) b.wait_frames(600000);
    }
    b.wait_frames(1500000);
    env.run_core(2000);
    releases_known();
    env.check(release.size() == frames.size(), "every frame's last sample accepted");
    for (unsigned k = 0; k < frames.size() && k < release.size(); ++k) {
      const uint64_t seen = last_ring_write[frames[k]] - last_beat[k];
      std::printf("  decimation %u, frame %u: last ring write %llu cycles after the last sample, bound %llu\n", 1u << dec,
                  frames[k], (unsigned long long)seen, (unsigned long long)(release[k] - last_beat[k]));
      env.check(last_ring_write[frames[k]] <= release[k], "frame " + std::to_string(frames[k]) + " (decimation " +
                                                            std::to_string(1 << dec) + ") closed within the frame timing rule's bound");
    }
  }
  env.axi.on_write = tracker;
  env.src.on_accept = nullptr;
}

CaseRegistration timing_registration("timing_rule", timing_rule_case, Layout(), 4000000);

}  // namespace

}  // namespace prs_tb
