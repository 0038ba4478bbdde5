#include <algorithm>
#include <cstdio>
#include <deque>

#include "top_safety_inject.h"

namespace prs_tb {

namespace {

std::vector<Scene> scenes_from(uint64_t seed, unsigned count) {
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < count; ++k) scenes.push_back(simple_scene(seed + k, 3));
  return scenes;
}

prs::Profile plain_profile() {
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  return p;
}

prs::Profile wide_cfar_profile() {
  prs::Profile p = plain_profile();
  p.rg_guard = 4;
  p.rg_train_log2 = 3;
  return p;
}

// smallest Doppler size that uses stage s of the Doppler delay lines
prs::Profile doppler_stage_profile(unsigned stage) {
  const unsigned dop_log2 = 9 - stage;
  prs::Profile p = base_profile(7, 0, 1, (1u << (dop_log2 - 1)) + 1, dop_log2);
  p.alpha = 6 * 256;
  return p;
}

// rectangular windows and the narrowest CFAR, so targets on exact bins are all detections
prs::Profile lane_profile() {
  prs::Profile p = base_profile(7, 0, 1, 32, 5);
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  p.rg_guard = 0;
  p.rg_train_log2 = 1;
  p.dp_guard = 0;
  p.dp_train_log2 = 1;
  p.alpha = 8 * 256;
  p.n_az = 16;
  p.n_el = 16;
  return p;
}

Scene lane_scene(uint64_t seed, double sine, unsigned targets = 48) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 4.0;
  for (unsigned k = 0; k < targets; ++k) {
    Target t;
    t.range_bin = 8.0 + 3.0 * (k / 10);
    t.doppler_bin = -15.0 + 3.0 * (k % 10);
    t.sine_angle = sine > -1.0 ? sine + 0.01 * (seed % 4) : -0.5 + 0.02 * k + 0.01 * (seed % 5);
    t.amplitude = 0.02;
    s.targets.push_back(t);
  }
  return s;
}

// DDM with two transmitters in bands 0 and 2 of four, so K = 4 and W = 8
prs::Profile ddm_profile() {
  prs::Profile p = base_profile(7, 0, 2, 32, 5);
  p.mimo = 1;
  p.bands_log2 = 2;
  p.dp_guard = 1;
  p.dp_train_log2 = 1;
  p.band_shift[0] = 0;
  p.band_shift[1] = 16;
  p.alpha = 6 * 256;
  return p;
}

struct Sites {
  std::vector<RamSite> list;
  void add(unsigned ram, unsigned first, unsigned count, Phase phase, bool table = false) {
    for (unsigned k = first; k < first + count; ++k) list.push_back(RamSite{ram, k, phase, table});
  }
};

const SlotSetup &keep(const prs::Profile &p, uint64_t steer_base) {
  static std::deque<SlotSetup> setups;
  setups.push_back(prepare_slot(p, steer_base));
  return setups.back();
}

void data_doubles(Bench &b, const prs::Profile &p, const Sites &sites, const std::vector<Scene> &scenes, uint64_t limit,
                  bool one_gather = false) {
  b.full = true;
  const SlotSetup &setup = keep(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  if (one_gather) b.env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);
  PortWatch watch(b, setup);
  inject_double_each(b, watch, sites.list, scenes, limit);
  b.check_src_ready("double-bit injections");
}

// Lane vectors are armed at the victim's first gather, with one gather read at a time. The first batch
// closes whenever the gather runs dry, so it can hold anything from 10 to 32 detections and leave the
// high lanes unwritten in both batches of a 48-target frame. With 64 targets the second batch always
// fills all 32 lanes, because its detections are in well before the 256 beams of the first are done.
// Accumulators need three beams with the targets on the middle one, because only the peak beam and its
// neighbours are read back. They are armed as the second batch starts, and steering reads answer late,
// so that batch holds 32 of the 64 detections whatever the size of the first. max_dets is raised to 128,
// so that a spurious detection beside the targets is kept rather than truncating the frame.
void lane_doubles(Bench &b, unsigned ram, const std::vector<unsigned> &lanes) {
  b.full = true;
  prs::Profile p = lane_profile();
  p.max_dets = 128;
  const bool accumulators = ram == PRS_RAM_ANGLE_ACC;
  if (accumulators) {
    p.n_az = 3;
    p.n_el = 1;
    const Layout l = b.host.layout;
    b.env.axi.read_due = [l](uint64_t addr, unsigned, uint32_t, uint64_t due) -> uint64_t {
      return addr >= l.steer_base && addr < l.steer_base + 4 * 0x100000ull ? due + 3000 : 0;
    };
  }
  std::vector<Scene> scenes;
  for (unsigned k = 0; k < 4; ++k)
    scenes.push_back(lane_scene(1300 + k, accumulators ? 0.0 : -2.0, 64));
  const SlotSetup &setup = keep(p, b.host.layout.steer(0));
  check_crowded(b, setup, scenes, 64);
  if (!b.bring_up(0, setup)) return;
  if (!accumulators) b.env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER), (1u << PRS_AXI_LIMIT_SHIFT) | 1u);
  PortWatch watch(b, setup);
  Sites sites;
  for (unsigned lane : lanes) sites.add(ram, lane, 1, accumulators ? Phase::Steer : Phase::Gather);
  inject_double_each(b, watch, sites.list, scenes, 300000);
  b.env.axi.read_due = nullptr;
  b.check_src_ready("lane injections");
}

// A target at range bin 0 and folded cells j and j + 4 gives two detections whose band search reads
// words 0 and 1 of every CFAR_BAND instance 4 k + j. Band lines are written in DDM frames only, in
// range-bin order, so an injection armed between frames lands on range bin 0 of the victim.
// --opt band_bin=N moves the two targets off range bin 0, as a probe of which reads take the error
Scene band_scene(uint64_t seed, unsigned residue) {
  Scene s;
  s.seed = seed;
  s.noise_rms = 2.0;
  for (unsigned cell : {residue, residue + 4}) {
    Target t;
    t.range_bin = case_option("band_bin", 0);
    t.doppler_bin = cell;
    t.amplitude = 0.03;
    s.targets.push_back(t);
  }
  Target far;
  far.range_bin = 40.0;
  far.doppler_bin = 3.0;
  far.amplitude = 0.03;
  s.targets.push_back(far);
  return s;
}

prs::Profile band_profile() {
  prs::Profile p = ddm_profile();
  p.dc_shift = 0;
  for (unsigned n = 0; n < 128; ++n) p.range_window[n] = 32767;
  for (unsigned n = 0; n < 32; ++n) p.doppler_window[n] = 32767;
  return p;
}

void band_doubles(Bench &b, const std::vector<unsigned> &instances) {
  Env &env = b.env;
  b.full = true;
  const SlotSetup &setup = keep(band_profile(), b.host.layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;
  unsigned seed = 1400;
  // a good frame ahead of the injections with --opt all=1 only
  if (case_option("all", 0)) {
    b.push_good(0, setup, band_scene(seed, 1), "DDM frame before the band-line injections");
    b.wait_frames(600000);
  }
  seed++;

  for (unsigned inst : instances) {
    const unsigned residue = inst % 4;
    const std::string who = "double-bit CFAR_BAND instance " + std::to_string(inst);
    const Scene victim_scene = band_scene(seed++, residue);

    // the model must find both detections whose band search reads the word
    const prs::FrameOutput model = prs::run_frame(p, setup.steer, frame_chirps(make_frame(p, victim_scene)), 0, 0);
    unsigned found = 0;
    for (const prs::Detection &d : model.cfar.detections)
      if (d.r == case_option("band_bin", 0) && (d.u == residue || d.u == residue + 4)) found++;
    env.check(found == 2, who + ": model has detections at the targets' range bin, cells " + std::to_string(residue) + " and " +
                              std::to_string(residue + 4) + " (" + std::to_string(found) + " found)");

    b.wait_frames(600000);
    clear_errors(b);
    const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
    env.apb.write(PRS_ECC_INJECT, arm_word(PRS_RAM_CFAR_BAND, inst, true));
    env.run_core(200);
    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) != 0, who + ": still armed between frames");

    FrameSamples samples = make_frame(p, victim_scene);
    push_frame(env.src, samples);
    const uint16_t victim = b.next_frame++;
    b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_ECC_DATA, who + ", victim");
    b.push_good(0, setup, band_scene(seed++, (residue + 1) % 4), who + ", frame after");
    b.wait_frames(900000);

    env.check((b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0, who + ": injection taken by the victim");
    uint32_t uncorr = 0, major = 0;
    read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
    env.check(uncorr >= 1 && major == uncorr, who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) +
                                                  " at least 1 and equal to ERR_MAJOR_COUNT " + std::to_string(major));
    uint32_t last = 0;
    const bool named = ecc_last_is(b, PRS_RAM_CFAR_BAND, inst, true, last);
    const unsigned address = last >> PRS_ECC_ADDR_SHIFT;
    env.check(named && address < 2, who + ": ECC_LAST names the instance, uncorrectable, word 0 or 1 (" + hex(last) + ")");
    const uint32_t want = log_word(PRS_RSN_ECC_DATA, victim);
    const uint32_t first = b.reg(PRS_ERR_FIRST_MAJOR);
    env.check(first == want, who + ": ERR_FIRST_MAJOR " + error_word(PRS_RSN_ECC_DATA, victim) + " (" + hex(first) + ")");
    env.check(b.reg(PRS_FRAMES_ABORTED) == aborted_before + 1, who + ": exactly one frame aborted");
  }
  b.check_src_ready("band lines");
}

// Tables take the injection at the table load of the next slot; the shadow RAM and the steering
// reorder buffer at the commit check, which then rejects the commit and leaves the running slot alone.
void table_doubles(Bench &b, const Sites &sites) {
  b.full = true;
  const prs::Profile p = plain_profile();
  const std::vector<Scene> scenes = scenes_from(1500, 6);
  const SlotSetup &setup = keep(p, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  b.push_good(0, setup, scenes[0], "frame before the table injections");
  b.wait_frames(300000);
  inject_tables(b, sites.list, p, scenes);
  b.check_src_ready("tables");
}

// the commit of an idle slot takes an injection into the shadow image or the steering reorder buffer
void commit_injection(Bench &b, unsigned ram, unsigned inst, bool two_bits, unsigned slot, const SlotSetup &next,
                      unsigned running, const SlotSetup &current, const Scene &scene) {
  Env &env = b.env;
  const std::string who = std::string(two_bits ? "double-bit " : "single-bit ") +
                          (ram == kRamSteerReo ? "STEER_REO" : "SHADOW") + " instance " + std::to_string(inst);
  b.wait_frames(600000);
  const bool idle = env.run_until([&] { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot) == PRS_SLOT_IDLE; }, 60000);
  env.check(idle, who + ": slot " + std::to_string(slot) + " IDLE");
  if (!idle) return;
  clear_errors(b);
  const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
  b.host.place_steer(next);
  env.apb.write(PRS_ECC_INJECT, arm_word(ram, inst, two_bits));
  env.check(b.host.write_image(slot, next.image) == 0, who + ": image written");
  b.host.commit(slot, next.seal);
  const uint32_t status = b.host.wait_commit();
  const bool taken = (b.reg(PRS_ECC_INJECT) & PRS_ECC_ARM) == 0;
  env.check(taken, who + ": injection taken by the commit of slot " + std::to_string(slot));
  if (!taken) env.apb.write(PRS_ECC_INJECT, 0);
  uint32_t last = 0;
  const bool named = ecc_last_is(b, ram, inst, two_bits, last);
  env.check(named, who + ": ECC_LAST names the instance, " + (two_bits ? "uncorrectable" : "corrected") + " (" + hex(last) + ")");

  if (!two_bits) {
    uint32_t corr = 0, minor = 0;
    read_counts(b, PRS_ECC_CORR_COUNT, PRS_ERR_MINOR_COUNT, corr, minor);
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, who + ": commit armed (" + hex(status) + ")");
    env.check(corr >= 1 && minor == corr, who + ": " + std::to_string(corr) + " corrected reads, each logged as minor (" +
                                              std::to_string(minor) + ")");
    env.check(b.reg(PRS_ECC_UNCORR_COUNT) == 0 && !env.top->err_major, who + ": no uncorrectable read, err_major low");
    b.push_good(slot, next, scene, who + ", frame on the new slot");
    b.wait_frames(600000);
    return;
  }
  const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED && reason == PRS_RSN_COMMIT_ECC,
            who + ": commit rejected with COMMIT_ECC (" + hex(status) + ")");
  uint32_t uncorr = 0, major = 0;
  read_counts(b, PRS_ECC_UNCORR_COUNT, PRS_ERR_MAJOR_COUNT, uncorr, major);
  env.check(uncorr >= 1 && major == uncorr && env.top->err_major,
            who + ": ECC_UNCORR_COUNT " + std::to_string(uncorr) + " equal to ERR_MAJOR_COUNT " + std::to_string(major) +
                ", err_major high");
  const uint32_t last_major = b.reg(PRS_ERR_LAST_MAJOR), last_minor = b.reg(PRS_ERR_LAST_MINOR);
  env.check((last_major & PRS_ERR_REASON_MASK) == PRS_RSN_ECC_DATA, who + ": ERR_LAST_MAJOR ECC_DATA (" + hex(last_major) + ")");
  env.check((last_minor & PRS_ERR_REASON_MASK) == PRS_RSN_COMMIT_ECC, who + ": ERR_LAST_MINOR COMMIT_ECC (" + hex(last_minor) + ")");
  const uint32_t states = b.reg(PRS_SLOT_STATE);
  env.check(PRS_SLOT_STATE_OF(states, slot) == PRS_SLOT_IDLE && PRS_SLOT_STATE_OF(states, running) == PRS_SLOT_ACTIVE,
            who + ": slot " + std::to_string(slot) + " IDLE, slot " + std::to_string(running) + " still ACTIVE (" +
                hex(states) + ")");
  b.push_good(running, current, scene, who + ", frame on the running slot after the rejection");
  b.wait_frames(600000);
  b.check_reg(PRS_FRAMES_ABORTED, aborted_before, who + ": FRAMES_ABORTED unchanged");
}

void commit_group(Bench &b, unsigned ram, const std::vector<unsigned> &instances) {
  b.full = true;
  const prs::Profile p = plain_profile();
  const std::vector<Scene> scenes = scenes_from(1600, 4);
  const SlotSetup *setups[4];
  for (unsigned s = 0; s < 4; ++s) setups[s] = &keep(p, b.host.layout.steer(s));
  // The steering reorder buffer needs no running slot for its first commit, so without --opt all=1 no
  // slot is loaded ahead of it and no good frame comes first. A shadow instance must not be the running slot.
  if (ram == PRS_RAM_SHADOW || case_option("all", 0)) {
    if (!b.bring_up(0, *setups[0])) return;
    b.push_good(0, *setups[0], scenes[0], "frame before the commit injections");
    b.wait_frames(300000);
  } else {
    b.bring_up_empty();
  }
  unsigned running = 0, scene = 1;
  for (unsigned inst : instances) {
    if (ram != PRS_RAM_SHADOW) {
      // the steering reorder buffer serves every commit: corrected on one slot, then rejected on the next
      const unsigned first = (running + 1) % 4, second = (running + 2) % 4;
      commit_injection(b, ram, inst, false, first, *setups[first], running, *setups[running], scenes[scene++ % 4]);
      running = first;
      commit_injection(b, ram, inst, true, second, *setups[second], running, *setups[running], scenes[scene++ % 4]);
      continue;
    }
    // a shadow instance is the slot it holds, so it must not be the running one
    if (inst == running) {
      const unsigned other = (running + 1) % 4;
      b.wait_frames(600000);
      const uint32_t status = b.host.load_slot(other, *setups[other]);
      b.env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot " + std::to_string(other) + " armed (" + hex(status) + ")");
      b.push_good(other, *setups[other], scenes[scene++ % 4], "frame that moves the running slot");
      running = other;
    }
    commit_injection(b, ram, inst, true, inst, *setups[inst], running, *setups[running], scenes[scene++ % 4]);
    commit_injection(b, ram, inst, false, inst, *setups[inst], running, *setups[running], scenes[scene++ % 4]);
    running = inst;
  }
  b.check_src_ready("commit injections");
}

std::vector<unsigned> span(unsigned first, unsigned count) {
  std::vector<unsigned> v;
  for (unsigned k = first; k < first + count; ++k) v.push_back(k);
  return v;
}

// first and count options cut a group down for reruns
std::vector<unsigned> picked(const std::vector<unsigned> &all) {
  const unsigned first = case_option("first", 0);
  const unsigned count = case_option("count", unsigned(all.size()));
  std::vector<unsigned> v;
  for (unsigned k = first; k < all.size() && k < first + count; ++k) v.push_back(all[k]);
  return v;
}

Sites picked(const Sites &all) {
  Sites s;
  for (unsigned k : picked(span(0, unsigned(all.list.size())))) s.list.push_back(all.list[k]);
  return s;
}

// one group of the RAM table per run, chosen with --opt group=NAME
void sweep_case(Bench &b) {
  auto it = case_options().find("group");
  const std::string group = it == case_options().end() ? "" : it->second;
  std::printf("  group %s\n", group.c_str());
  Sites s;
  if (group == "front") {
    s.add(PRS_RAM_RFFT_DLY, 0, 20, Phase::Capture);
    s.add(PRS_RAM_RFFT_REO, 0, 1, Phase::Capture);
    s.add(PRS_RAM_CUBE_BUF, 0, 1, Phase::Capture);
    s.add(PRS_RAM_AXI_WBUF, 0, 1, Phase::Capture);
    s.add(PRS_RAM_AXI_WBUF, 1, 1, Phase::Doppler);
    s.add(PRS_RAM_AXI_WBUF, 2, 1, Phase::Gather);
    data_doubles(b, plain_profile(), picked(s), scenes_from(1700, 6), 120000);
  } else if (group == "doppler") {
    s.add(PRS_RAM_DFFT_CT, 0, 16, Phase::Doppler);
    s.add(PRS_RAM_DFFT_TR, 0, 8, Phase::Doppler);
    s.add(PRS_RAM_DFFT_WBUF, 0, 1, Phase::Doppler);
    data_doubles(b, plain_profile(), picked(s), scenes_from(1710, 6), 120000);
  } else if (group.rfind("dfft_dly_stage", 0) == 0 && group.size() == 15 && group[14] >= '0' && group[14] <= '3') {
    const unsigned stage = unsigned(group[14] - '0');
    for (unsigned pipe = 0; pipe < 2; ++pipe) s.add(PRS_RAM_DFFT_DLY, 8 * pipe + 2 * stage, 2, Phase::Doppler);
    data_doubles(b, doppler_stage_profile(stage), picked(s), scenes_from(1720 + stage, 3), 1200000);
  } else if (group == "cfar") {
    s.add(PRS_RAM_CFAR_LINE, 0, 26, Phase::Doppler);
    s.add(PRS_RAM_CFAR_DET, 0, 1, Phase::Doppler);
    s.add(PRS_RAM_POST_BUF, 0, 1, Phase::Gather);
    data_doubles(b, wide_cfar_profile(), picked(s), scenes_from(1730, 6), 120000);
  } else if (group == "fold") {
    s.add(PRS_RAM_CFAR_FOLD, 0, 1, Phase::Doppler);
    data_doubles(b, ddm_profile(), s, scenes_from(1740, 4), 120000);
  } else if (group == "band") {
    band_doubles(b, picked(span(0, 16)));
  } else if (group == "vec") {
    lane_doubles(b, PRS_RAM_ANGLE_VEC, picked(span(0, 32)));
  } else if (group == "acc") {
    lane_doubles(b, PRS_RAM_ANGLE_ACC, picked(span(0, 32)));
  } else if (group == "angle_buffers") {
    s.add(PRS_RAM_ANGLE_STR, 0, 1, Phase::Steer);
    s.add(PRS_RAM_ANGLE_DSC, 0, 1, Phase::Gather);
    data_doubles(b, lane_profile(), s, {lane_scene(1750, -2.0), lane_scene(1751, -2.0)}, 300000, true);
  } else if (group == "tables") {
    s.add(PRS_RAM_RWIN, 0, 1, Phase::Capture, true);
    s.add(PRS_RAM_DWIN, 0, 1, Phase::Doppler, true);
    s.add(PRS_RAM_CAL, 0, 8, Phase::Gather, true);
    s.add(PRS_RAM_IQ, 0, 4, Phase::Capture, true);
    table_doubles(b, picked(s));
  } else if (group == "shadow") {
    commit_group(b, PRS_RAM_SHADOW, picked(span(0, 4)));
  } else if (group == "steer_reo") {
    commit_group(b, kRamSteerReo, {0});
  } else {
    b.env.check(false, "ecc_sweep: unknown group '" + group + "'");
  }
}

CaseRegistration sweep_registration("ecc_sweep", named_case("ecc_sweep", sweep_case), Layout(), 40000000);

// samples of the sweep, one instance each in CI and two to four with --opt all=1
CaseRegistration band_registration("safety_band", named_case("safety_band", [](Bench &b) {
                                     if (case_option("all", 0))
                                       band_doubles(b, {2, 7, 10, 13});
                                     else
                                       band_doubles(b, {13});
                                   }), Layout(), 6000000);
CaseRegistration vec_registration("safety_vec", named_case("safety_vec", [](Bench &b) {
                                    if (case_option("all", 0))
                                      lane_doubles(b, PRS_RAM_ANGLE_VEC, {5, 18, 27});
                                    else
                                      lane_doubles(b, PRS_RAM_ANGLE_VEC, {27});
                                  }), Layout(), 6000000);
CaseRegistration acc_registration("safety_acc", named_case("safety_acc", [](Bench &b) {
                                    if (case_option("all", 0))
                                      lane_doubles(b, PRS_RAM_ANGLE_ACC, {6, 21});
                                    else
                                      lane_doubles(b, PRS_RAM_ANGLE_ACC, {21});
                                  }), Layout(), 6000000);
CaseRegistration steer_reo_registration("safety_steer_reo", named_case("safety_steer_reo", [](Bench &b) {
                                          commit_group(b, kRamSteerReo, {0});
                                        }), Layout(), 4000000);
CaseRegistration dly_registration("safety_dfft_dly", named_case("safety_dfft_dly", [](Bench &b) {
                                    Sites s;
                                    s.add(PRS_RAM_DFFT_DLY, 10, 1, Phase::Doppler);
                                    data_doubles(b, doppler_stage_profile(1), s, scenes_from(1760, 3), 1200000);
                                  }), Layout(), 8000000);

}  // namespace

}  // namespace prs_tb
