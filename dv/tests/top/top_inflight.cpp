#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <set>

#include "top_safety.h"

namespace prs_tb {

namespace {

enum Stream { kCapture, kDopplerRead, kWriteBack, kGather, kSteer, kRing, kCommit, kOther };
const char *stream_name[] = {"capture", "Doppler read", "write-back", "gather", "steering read", "ring write",
                             "commit check", "other"};

// bursts in flight of every frame tag and stream as the port shows them; the commit check is told apart
// by the address of the steering matrix it checks
struct Holders {
  std::map<std::pair<uint16_t, int>, int> count;
  std::map<unsigned, std::pair<uint16_t, int>> read_of_id;

  int of(uint16_t frame, int stream) const {
    auto it = count.find({frame, stream});
    return it == count.end() ? 0 : it->second;
  }
  int of_stream(int stream) const {
    int n = 0;
    for (const auto &c : count)
      if (c.first.second == stream) n += c.second;
    return n;
  }
  std::string streams() const {
    std::string text;
    for (const auto &c : count)
      if (c.second > 0)
        text += (text.empty() ? "" : ", ") + std::string(stream_name[c.first.second]) +
                (c.first.second == kCommit ? "" : " of " + std::to_string(c.first.first));
    return text;
  }
  unsigned active() const {
    unsigned n = 0;
    for (const auto &c : count) n += c.second > 0;
    return n;
  }
};

// processing time of a frame by the frame-timing rule, with a frame captured during all of it
uint64_t timing_rule(const prs::Profile &p, unsigned detections, unsigned dfft_capture_limit, unsigned gather_limit) {
  const double write_rate = dfft_capture_limit * 16.0 / (173 + 16);
  const double drain = 4.0 * p.R + 6200;
  const double doppler = std::max(double(p.R) * p.C * p.N_d / 4 + 200.0 * p.R / 4, double(p.R) * p.C * p.N_d / 8 / write_rate);
  const double cfar = double(p.rg_guard + p.t_r + 2) * p.N_d * std::max(4u, p.C / 4);
  const unsigned bursts = p.mimo ? p.n_tx : (p.n_tx + 7) / 8;
  const double gather = std::max(64.0 * p.n_tx, 32.0 * bursts * 175 / gather_limit);
  const double batches = 1 + (detections + 31) / 32;
  const double beam = batches * (std::max(double(p.beams) * p.V, gather) + 300);
  return uint64_t(drain + doppler + cfar + beam);
}

// Frame N + 1 is captured while frame N runs its Doppler FFTs and gathers, a frame dropped for lack of
// a half holds its ring write, and the commit check of another slot reads its steering matrix, all
// against the reference memory. Frames F0 and F1 keep both halves, with their ring responses held, until
// four frames have been dropped; the last of those, N - 1, holds its ring write through the measurement. With
// hold_gather, the first gather read of N is answered late, so that a gather is in flight while the
// commit check reads; its delay is added to the frame-timing bound.
void inflight_worst_case(Bench &b, bool hold_gather) {
  Env &env = b.env;
  b.full = true;
  const Layout &l = b.host.layout;
  prs::Profile p = small_profile(7);
  p.alpha = 6 * 256;
  static std::deque<SlotSetup> setups;
  setups.clear();
  for (unsigned s = 0; s < 3; ++s) setups.push_back(prepare_slot(p, l.steer(s)));
  const SlotSetup &run_setup = setups[1];
  const SlotSetup &late_setup = setups[2];
  // Without --opt all=1 no slot is loaded at bring-up, so no frame runs ahead of the commit check of slot 1
  // alone. With it, slot 0 takes effect with a first frame.
  const bool all = case_option("all", 0) != 0;
  if (all) {
    if (!b.bring_up(0, setups[0])) return;
  } else {
    b.bring_up_empty();
  }
  const prs::Profile &q = run_setup.profile;

  // a ring limit above its reset value, so that the frame in processing never waits behind the
  // dropped frame's ring write for an ID
  const unsigned ring_limit = 8;
  env.apb.write(PRS_AXI_WR_CFG(PRS_WR_PORT_POST), (ring_limit << PRS_AXI_LIMIT_SHIFT) | 2u);
  const unsigned dfft_capture_limit = (b.reg(PRS_AXI_CAPTURE) >> 8) & 0x1F;
  const unsigned gather_limit = (b.reg(PRS_AXI_RD_CFG(PRS_RD_PORT_GATHER)) & PRS_AXI_LIMIT_MASK) >> PRS_AXI_LIMIT_SHIFT;
  for (unsigned s = 1; s < 3; ++s) {
    b.host.place_steer(setups[s]);
    env.check(b.host.write_image(s, setups[s].image) == 0, "slot " + std::to_string(s) + " image written");
  }
  env.axi.cfg = MemConfig::reference_system();

  unsigned commit_slot = 1;
  auto in_ring = [&](uint64_t addr) { return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32; };
  auto in_steer = [&](uint64_t addr, unsigned slot) {
    return addr >= l.steer(slot) && addr < l.steer(slot) + 4 * setups[slot].steer.size();
  };
  auto stream_of = [&](uint64_t addr, bool write) {
    if (write && in_ring(addr)) return kRing;
    if (!write && in_steer(addr, commit_slot)) return kCommit;
    if (!write && addr >= l.steer_base) return kSteer;
    for (int half = 0; half < 2; ++half)
      if (addr >= l.half[half] && addr < l.half[half] + l.half_size) {
        const bool rd = addr >= l.half[half] + q.rd_base;
        return write ? (rd ? kWriteBack : kCapture) : (rd ? kGather : kDopplerRead);
      }
    return kOther;
  };

  // port observation
  Holders h;
  uint64_t commit_request = 0, ar_from = 0, ar_other = 0;
  uint16_t aw_frame = 0xFFFF;
  uint64_t aw_from = 0, aw_other = 0;
  std::map<uint16_t, uint64_t> first_aw, start_beat, last_beat, last_steer_read, first_gather;
  unsigned most = 0;
  std::string most_streams, worst_streams;
  bool worst_seen = false;
  uint16_t frame_n = 0xFFFF, frame_n1 = 0xFFFF;
  std::vector<uint16_t> dropped;
  uint16_t beat_frame = 0;
  bool any_start = false;

  env.src.on_accept = [&](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) {
      beat_frame = any_start ? uint16_t(beat_frame + 1) : 0;
      any_start = true;
      start_beat[beat_frame] = env.core_cycle;
    }
    last_beat[beat_frame] = env.core_cycle;
  };
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t user) { h.count[{uint16_t(user), stream_of(addr, true)}]++; };
  env.axi.on_write_resp = [&](uint64_t addr, unsigned, uint32_t user, uint8_t) {
    h.count[{uint16_t(user), stream_of(addr, true)}]--;
  };
  env.core_hooks.push_back([&] {
    Vprs_top *t = env.top;
    // handshakes at the coming edge
    if (t->m_axi_arvalid && t->m_axi_arready) {
      const uint16_t f = uint16_t(t->m_axi_aruser);
      const int stream = stream_of(t->m_axi_araddr, false);
      h.read_of_id[t->m_axi_arid] = {f, stream};
      h.count[{f, stream}]++;
      if (stream == kSteer) last_steer_read[f] = env.core_cycle;
      if (stream == kGather && !first_gather.count(f)) first_gather[f] = env.core_cycle;
    }
    if (t->m_axi_rvalid && t->m_axi_rready && t->m_axi_rlast) h.count[h.read_of_id[t->m_axi_rid]]--;

    // address channels taken by other requests while a measured request waits
    if (t->m_axi_awvalid && !first_aw.count(uint16_t(t->m_axi_awuser))) first_aw[uint16_t(t->m_axi_awuser)] = env.core_cycle;
    if (aw_from && env.core_cycle >= aw_from && !first_aw.count(aw_frame) && t->m_axi_awvalid &&
        uint16_t(t->m_axi_awuser) != aw_frame)
      aw_other += 1 + (t->m_axi_awready ? 1 : 0);
    if (t->m_axi_arvalid && in_steer(t->m_axi_araddr, commit_slot) && !commit_request) commit_request = env.core_cycle;
    if (ar_from && env.core_cycle >= ar_from && !commit_request && t->m_axi_arvalid)
      ar_other += 1 + (t->m_axi_arready ? 1 : 0);

    const unsigned active = h.active();
    if (active > most) {
      most = active;
      most_streams = h.streams();
    }
    if (!worst_seen && frame_n1 != 0xFFFF && h.of_stream(kCommit) > 0 && h.of(frame_n1, kCapture) > 0 &&
        h.of(frame_n, kDopplerRead) + h.of(frame_n, kWriteBack) > 0 && (!hold_gather || h.of(frame_n, kGather) > 0)) {
      bool ring = false;
      for (uint16_t d : dropped) ring = ring || h.of(d, kRing) > 0;
      if (ring) {
        worst_seen = true;
        worst_streams = h.streams();
      }
    }
  });

  // the commit check of slot 1 runs with no other traffic
  if (all) {
    b.push_good(0, setups[0], simple_scene(1099, 3), "frame on slot 0");
    b.wait_frames(300000);
  }
  auto request_commit = [&](unsigned slot) {
    commit_slot = slot;
    commit_request = 0;
    env.apb.write(PRS_COMMIT_CRC, setups[slot].seal);
    env.apb.write(PRS_COMMIT_FRAME, 0);
    const uint64_t written = env.core_cycle;
    env.apb.write(PRS_COMMIT, slot);
    return written;
  };
  const uint64_t alone_written = request_commit(1);
  env.run_until([&] { return commit_request != 0; }, 40000);
  const uint64_t alone = commit_request ? commit_request - alone_written : 0;
  env.check(alone != 0, "commit check of slot 1 alone requests its matrix " + std::to_string(alone) + " cycles after COMMIT");
  uint32_t status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed (" + hex(status) + ")");
  // no matrix read counts as a commit check until the loaded one
  commit_slot = 3;

  // F0 and F1 take both halves, F2 to F5 are dropped
  const uint64_t per_frame = uint64_t(q.Nc) * q.R * q.D * 2;
  const uint64_t t0 = env.core_cycle;
  const uint64_t f5_start = t0 + uint64_t(5.0 * per_frame * ING_PERIOD_PS / CORE_PERIOD_PS) + 3000;
  const uint16_t f0 = b.push_good(1, run_setup, simple_scene(1100, 3), "F0, ring responses held");
  const uint16_t f1 = b.push_good(1, run_setup, simple_scene(1101, 3), "F1, ring responses held");
  for (unsigned k = 0; k < 4; ++k) {
    FrameSamples f = make_frame(q, simple_scene(1102 + k, 3));
    push_frame(env.src, f);
    dropped.push_back(b.next_frame);
    b.expect_closed(b.next_frame++, 1, prs::kDropped, PRS_RSN_NO_HALF, "F" + std::to_string(2 + k) + ", dropped");
  }
  const uint64_t hold = case_option("hold", 50000);
  const uint64_t gather_hold = hold_gather ? case_option("gather_hold", 4000) : 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (!in_ring(addr)) return 0;
    const uint16_t f = uint16_t(user);
    if (f == f0 || f == f1) return std::max(env.core_cycle + 1, f5_start);
    if (f == dropped.back()) return env.core_cycle + hold;
    return 0;
  };
  bool gather_held = false;
  env.axi.read_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t due) -> uint64_t {
    if (!gather_hold || gather_held || uint16_t(user) != frame_n || stream_of(addr, false) != kGather) return 0;
    gather_held = true;
    return due + gather_hold;
  };

  // N and N + 1 once F0 and F1 are recorded
  auto waiting = [&](uint16_t frame) {
    return std::any_of(b.expected.begin(), b.expected.end(), [&](const Expect &e) { return e.frame == frame; });
  };
  const uint64_t records_from = env.core_cycle;
  while ((waiting(f0) || waiting(f1)) && env.core_cycle - records_from < 400000) {
    env.run_core(1000);
    b.service();
  }
  env.check(!waiting(f0) && !waiting(f1), "F0 and F1 recorded after their ring responses");
  const Scene scene_n = simple_scene(1110, 3), scene_n1 = simple_scene(1111, 3);
  frame_n = b.push_good(1, run_setup, scene_n, "frame N, processed while N + 1 is captured");
  frame_n1 = b.push_good(1, run_setup, scene_n1, "frame N + 1, captured while N is processed");
  aw_frame = frame_n1;
  env.run_until([&] { return start_beat.count(frame_n1) != 0; }, 200000);
  aw_from = start_beat[frame_n1] + (first_aw[f0] - start_beat[f0]);

  // loaded commit check of slot 2 once N + 1 writes its cube and, with hold_gather, N gathers
  env.check(env.run_until([&] { return first_aw.count(frame_n1) && (!hold_gather || first_gather.count(frame_n)); }, 200000),
            "frame N + 1 writes its cube" + std::string(hold_gather ? " and frame N gathers" : ""));
  const uint64_t loaded_written = request_commit(2);
  ar_from = loaded_written + alone;
  env.run_until([&] { return commit_request != 0; }, 40000);
  const uint64_t loaded = commit_request ? commit_request - loaded_written : 0;
  status = b.host.wait_commit();
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 2 armed under load (" + hex(status) + ")");
  env.check(loaded != 0 && loaded <= alone + 2 + ar_other,
            "commit check under load requests its matrix " + std::to_string(loaded) + " cycles after COMMIT, against " +
                std::to_string(alone) + " alone, 2 for the in-flight table and " + std::to_string(ar_other) +
                " for other read requests on the port");

  b.wait_frames(900000);
  std::printf("  most streams in flight at once: %u (%s)\n", most, most_streams.c_str());
  env.check(worst_seen, "capture of N + 1 (frame " + std::to_string(frame_n1) + "), Doppler of N (frame " + std::to_string(frame_n) +
                            ")" + (hold_gather ? ", gather of N" : "") +
                            ", a dropped frame's ring write and the commit check in flight at once (" + worst_streams + ")");

  // N + 1 starts its cube writes as F0 did with no other traffic
  const uint64_t alone_aw = first_aw[f0] - start_beat[f0];
  const uint64_t loaded_aw = first_aw.count(frame_n1) ? first_aw[frame_n1] - start_beat[frame_n1] : 0;
  // the frame start is seen on the ingress clock, so the two measures differ by up to one ingress period
  const uint64_t ingress_period = (ING_PERIOD_PS + CORE_PERIOD_PS - 1) / CORE_PERIOD_PS;
  env.check(loaded_aw != 0 && loaded_aw <= alone_aw + 2 + ingress_period + aw_other,
            "frame N + 1 presents its first capture write " + std::to_string(loaded_aw) + " cycles after its frame start, against " +
                std::to_string(alone_aw) + " for F0, 2 for the table, " + std::to_string(ingress_period) +
                " for the clock crossing and " + std::to_string(aw_other) + " for other write requests");

  // N finishes its steering reads within the frame-timing rule
  const prs::FrameOutput model_n = prs::run_frame(q, run_setup.steer, frame_chirps(make_frame(q, scene_n)), frame_n, 1);
  const uint64_t bound = timing_rule(q, unsigned(model_n.detection_records.size()), dfft_capture_limit, gather_limit) + gather_hold;
  const uint64_t taken = last_steer_read.count(frame_n) ? last_steer_read[frame_n] - last_beat[frame_n] : 0;
  env.check(taken != 0 && taken <= bound,
            "frame N (" + std::to_string(frame_n) + ") issues its last steering read " + std::to_string(taken) +
                " cycles after its last sample, within the frame-timing rule's " + std::to_string(bound) + " (" +
                std::to_string(model_n.detection_records.size()) + " detections" +
                (gather_hold ? ", with " + std::to_string(gather_hold) + " for the held gather)" : ")"));

  // the slot committed under load runs a frame
  env.axi.write_due = nullptr;
  env.axi.read_due = nullptr;
  b.push_good(2, late_setup, simple_scene(1112, 3), "frame on the slot committed under load");
  b.wait_frames(600000);
  b.check_src_ready("inflight");
  env.core_hooks.clear();
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
  env.src.on_accept = nullptr;
}

CaseRegistration worst_registration("inflight_worst",
                                    named_case("inflight_worst", [](Bench &b) { inflight_worst_case(b, true); }), Layout(),
                                    3000000);
CaseRegistration timing_registration("inflight_timing",
                                     named_case("inflight_timing", [](Bench &b) { inflight_worst_case(b, false); }), Layout(),
                                     3000000);

}  // namespace

}  // namespace prs_tb
