#include <algorithm>
#include <map>
#include <cstdio>
#include <memory>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct Rises {
  uint64_t err_minor = 0, err_major = 0;
  void arm() { *this = Rises(); }
};

std::shared_ptr<Rises> watch_rises(Env &env) {
  auto rises = std::make_shared<Rises>();
  env.core_hooks.push_back([&env, rises] {
    if (env.top->err_minor && !rises->err_minor) rises->err_minor = env.core_cycle;
    if (env.top->err_major && !rises->err_major) rises->err_major = env.core_cycle;
  });
  return rises;
}

// an APB write whose access phase is in cycle `access`, or as soon after as the bus allows; `access`
// returns the cycle taken
bool write_at(Env &env, uint64_t &access, uint32_t addr, uint32_t data) {
  while (env.core_cycle + 1 < access) env.step_core();
  access = env.core_cycle + 1;
  return env.apb.write(addr, data);
}

void clear_errors(Env &env) {
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.run_core(8);
}

// the first chirps of a frame, which an abort cuts off before the next frame start
std::vector<Beat> first_chirps(const SlotSetup &setup, uint64_t seed, unsigned chirps) {
  const FrameSamples frame = make_frame(setup.profile, simple_scene(seed, 2));
  std::vector<Beat> beats = frame_beats(frame);
  beats.resize(size_t(chirps) * frame.instants * 2);
  return beats;
}

unsigned slot_state(Bench &b, unsigned slot) { return PRS_SLOT_STATE_OF(b.reg(PRS_SLOT_STATE), slot); }

// frame k is aborted by an error response to its first capture tile, and a COMMIT write of the idle
// slot is placed around the cycle the abort reaches prs_seq; the commit arms and frame k + 1 runs on it
void meet_commit_abort_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  std::shared_ptr<Rises> rises = watch_rises(env);
  prs::Profile profile[2] = {small_profile(), small_profile()};
  profile[1].alpha = 12 * 256;
  const SlotSetup setup[2] = {prepare_slot(profile[0], layout.steer(0)), prepare_slot(profile[1], layout.steer(1))};
  if (!b.bring_up(0, setup[0])) return;
  b.host.place_steer(setup[1]);
  env.check(b.host.write_image(1, setup[1].image) == 0, "slot 1 image written");

  uint16_t target = 0;
  uint64_t response = 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (response || uint16_t(user) != target || (addr != layout.half[0] && addr != layout.half[1])) return 0;
    response = env.core_cycle + 40;
    return response;
  };

  unsigned running = 0;
  int64_t latency = -1;
  const unsigned passes = 5;
  for (unsigned pass = 0; pass < passes; ++pass) {
    const int offset = int(pass) - 3;
    const unsigned named = 1 - running;
    clear_errors(env);
    target = b.next_frame++;
    response = 0;
    env.axi.errors = {ErrorRange{layout.half[0], 256, false, true, 2}, ErrorRange{layout.half[1], 256, false, true, 2}};
    b.expect_closed(target, running, prs::kAborted, PRS_RSN_AXI_RESP, "frame cut by an error response");
    push_beats(env.src, first_chirps(setup[running], 500 + pass, 1));
    rises->arm();
    env.check(env.run_until([&] { return response != 0; }, 20000), "first capture tile answered with SLVERR");
    env.check(slot_state(b, named) == PRS_SLOT_IDLE, "slot " + std::to_string(named) + " IDLE before the commit");
    env.apb.write(PRS_COMMIT_CRC, setup[named].seal);
    env.apb.write(PRS_COMMIT_FRAME, 0);
    uint64_t access = 0;
    if (pass > 0) {
      // the abort is taken by prs_seq two cycles before the log shows it
      access = uint64_t(int64_t(response) + latency - 2 + offset);
      write_at(env, access, PRS_COMMIT, named);
    }
    env.check(env.run_until([&] { return rises->err_major != 0; }, 2000), "error response logged as major");
    if (pass == 0) {
      latency = int64_t(rises->err_major) - int64_t(response);
      access = env.core_cycle + 1;
      env.apb.write(PRS_COMMIT, named);
      std::printf("note: error response presented in cycle %llu, err_major at +%lld, COMMIT alone at %llu\n",
                  (unsigned long long)response, (long long)latency, (unsigned long long)access);
    } else {
      const int64_t from_log = int64_t(access) - (int64_t(rises->err_major) - 2);
      std::printf("note: COMMIT access phase %llu, %+lld cycles from the abort at prs_seq (err_major at %llu)\n",
                  (unsigned long long)access, (long long)from_log, (unsigned long long)rises->err_major);
    }
    const uint32_t status = b.host.wait_commit();
    const unsigned slot_seen = (status & PRS_CS_SLOT_MASK) >> PRS_CS_SLOT_SHIFT;
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ARMED && slot_seen == named,
              "pass " + std::to_string(pass) + ": COMMIT of slot " + std::to_string(named) + " armed (" + hex(status) + ")");
    b.wait_frames(40000);
    env.axi.errors.clear();
    const uint32_t last = b.reg(PRS_ERR_LAST_MAJOR);
    env.check((last & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (last >> PRS_ERR_FRAME_SHIFT) == target,
              "ERR_LAST_MAJOR AXI_RESP of frame " + std::to_string(target) + " (" + hex(last) + ")");
    b.check_reg(PRS_AXI_ERRORS, pass + 1, "AXI_ERRORS");
    b.check_reg(PRS_FRAMES_ABORTED, pass + 1, "FRAMES_ABORTED");
    env.check(slot_state(b, running) == PRS_SLOT_ACTIVE && slot_state(b, named) == PRS_SLOT_ARMED,
              "running slot still ACTIVE, named slot ARMED");
    running = named;
  }

  // the last armed slot takes the next frame, which the start of another ends with CHIRP_COUNT
  env.axi.write_due = nullptr;
  b.expect_closed(b.next_frame++, running, prs::kAborted, PRS_RSN_CHIRP_COUNT, "frame on the slot armed beside the last abort");
  push_beats(env.src, first_chirps(setup[running], 598, 1));
  std::vector<Beat> next = first_chirps(setup[running], 599, 1);
  next.resize(16);
  push_beats(env.src, next);
  b.wait_frames(40000);
  const uint32_t status = b.reg(PRS_COMMIT_STATUS);
  env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && ((status >> PRS_CS_FRAME_SHIFT) & 0xFFFF) == passes,
            "COMMIT_STATUS active from frame " + std::to_string(passes) + " (" + hex(status) + ")");
  b.check_reg(PRS_FRAMES_ABORTED, passes + 1, "FRAMES_ABORTED");
  b.check_src_ready("commit and abort");
}

CaseRegistration meet_commit_abort_registration("meet_commit_abort", meet_commit_abort_case, Layout(), 400000);

// AXI ports: cycles of error responses as the block takes them
struct ErrorSeen {
  std::vector<uint64_t> write_resp, read_last;
};

std::shared_ptr<ErrorSeen> watch_error_responses(Env &env) {
  auto seen = std::make_shared<ErrorSeen>();
  env.core_hooks.push_back([&env, seen] {
    Vprs_top *t = env.top;
    if (t->m_axi_bvalid && t->m_axi_bready && t->m_axi_bresp >= 2) seen->write_resp.push_back(env.core_cycle);
    if (t->m_axi_rvalid && t->m_axi_rready && t->m_axi_rlast && t->m_axi_rresp >= 2) seen->read_last.push_back(env.core_cycle);
  });
  return seen;
}

// error responses to two capture bursts of one frame on consecutive cycles, then a failing
// steering-matrix read of a commit check placed around the failing write response of a frame
void meet_axi_errors_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  env.axi.cfg.valid_stall = 0.0;
  std::shared_ptr<Rises> rises = watch_rises(env);
  std::shared_ptr<ErrorSeen> seen = watch_error_responses(env);
  const SlotSetup setup[2] = {prepare_slot(small_profile(), layout.steer(0)), prepare_slot(small_profile(), layout.steer(1))};
  if (!b.bring_up(0, setup[0])) return;
  b.host.place_steer(setup[1]);
  env.check(b.host.write_image(1, setup[1].image) == 0, "slot 1 image written");

  // two tiles of chirp 0 answered with SLVERR on consecutive cycles
  const uint64_t second_tile = 256ull * setup[0].profile.Nc;
  uint16_t target = b.next_frame++;
  uint64_t first = 0;
  unsigned pinned = 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (uint16_t(user) != target || pinned >= 2) return 0;
    for (int h = 0; h < 2; ++h)
      for (uint64_t tile : {uint64_t(0), second_tile})
        if (addr == layout.half[h] + tile) {
          if (!first) first = env.core_cycle + 300;
          return first + pinned++;
        }
    return 0;
  };
  env.axi.errors = {ErrorRange{layout.half[0], 256, false, true, 2}, ErrorRange{layout.half[1], 256, false, true, 2},
                    ErrorRange{layout.half[0] + second_tile, 256, false, true, 2},
                    ErrorRange{layout.half[1] + second_tile, 256, false, true, 2}};
  clear_errors(env);
  b.expect_closed(target, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame with two failing tiles");
  push_beats(env.src, first_chirps(setup[0], 700, 3));
  env.run_until([&] { return pinned == 2; }, 20000);
  env.run_until([&] { return seen->write_resp.size() >= 2; }, 2000);
  env.check(seen->write_resp.size() == 2 && seen->write_resp[1] == seen->write_resp[0] + 1,
            "two SLVERR write responses of frame " + std::to_string(target) + " on consecutive cycles");
  b.wait_frames(40000);
  b.check_reg(PRS_AXI_ERRORS, 2, "AXI_ERRORS counts both bursts");
  b.check_reg(PRS_ERR_MAJOR_COUNT, 2, "ERR_MAJOR_COUNT counts both bursts");
  b.check_reg(PRS_FRAMES_ABORTED, 1, "FRAMES_ABORTED counts the frame once");
  const uint32_t first_major = b.reg(PRS_ERR_FIRST_MAJOR), last_major = b.reg(PRS_ERR_LAST_MAJOR);
  env.check((first_major & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (first_major >> 16) == target &&
                (last_major & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (last_major >> 16) == target,
            "ERR_FIRST_MAJOR and ERR_LAST_MAJOR AXI_RESP of frame " + std::to_string(target) + " (" + hex(first_major) +
                ", " + hex(last_major) + ")");
  env.axi.errors.clear();

  // steering-matrix read of a rejected commit and a capture write, both failing, around one cycle
  unsigned axi_errors = 2, aborted = 1;
  unsigned hits = 0;
  for (int offset = -2; offset <= 2; ++offset) {
    target = b.next_frame++;
    uint64_t write_cycle = 0, read_last = 0;
    env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
      if (write_cycle || uint16_t(user) != target || (addr != layout.half[0] && addr != layout.half[1])) return 0;
      write_cycle = read_last ? uint64_t(int64_t(read_last) - offset) : env.core_cycle + 1200;
      return write_cycle;
    };
    env.axi.read_due = [&](uint64_t addr, unsigned beats, uint32_t, uint64_t) -> uint64_t {
      if (read_last || addr < layout.steer(1) || addr >= layout.steer(1) + 0x1000) return 0;
      read_last = write_cycle ? uint64_t(int64_t(write_cycle) + offset) : env.core_cycle + 1200;
      return read_last - (beats - 1);
    };
    env.axi.errors = {ErrorRange{layout.half[0], 256, false, true, 2}, ErrorRange{layout.half[1], 256, false, true, 2},
                      ErrorRange{layout.steer(1), 0x1000, true, false, 2}};
    clear_errors(env);
    seen->write_resp.clear();
    seen->read_last.clear();
    const uint32_t states = b.reg(PRS_SLOT_STATE);
    b.expect_closed(target, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame with a failing tile");
    push_beats(env.src, first_chirps(setup[0], 710 + offset, 3));
    b.host.commit(1, setup[1].seal);
    const uint32_t status = b.host.wait_commit(20000);
    const unsigned reason = (status & PRS_CS_REASON_MASK) >> PRS_CS_REASON_SHIFT;
    env.check((status & PRS_CS_RESULT_MASK) == PRS_CS_REJECTED && reason == PRS_RSN_COMMIT_STEER,
              "commit with a failing matrix read rejected with COMMIT_STEER (" + hex(status) + ")");
    env.check(b.reg(PRS_SLOT_STATE) == states, "the rejected commit changed no slot");
    b.wait_frames(40000);
    const bool both = seen->write_resp.size() == 1 && seen->read_last.size() == 1;
    const int64_t apart = both ? int64_t(seen->read_last[0]) - int64_t(seen->write_resp[0]) : 99;
    env.check(both && apart == offset, "read error last beat " + std::to_string(apart) +
                                           " cycles after the write error response, as placed (" + std::to_string(offset) + ")");
    hits += both && apart == 0;
    axi_errors += 2;
    aborted += 1;
    b.check_reg(PRS_AXI_ERRORS, axi_errors, "AXI_ERRORS counts the read and the write burst once each");
    b.check_reg(PRS_ERR_MAJOR_COUNT, 2, "ERR_MAJOR_COUNT logs both bursts as AXI_RESP");
    b.check_reg(PRS_FRAMES_ABORTED, aborted, "FRAMES_ABORTED");
    const uint32_t last_minor = b.reg(PRS_ERR_LAST_MINOR);
    env.check((last_minor & PRS_ERR_REASON_MASK) == PRS_RSN_COMMIT_STEER, "ERR_LAST_MINOR COMMIT_STEER (" + hex(last_minor) + ")");
    env.axi.errors.clear();
  }
  env.axi.write_due = nullptr;
  env.axi.read_due = nullptr;
  env.check(hits > 0, "a read and a write error response met in one cycle");
  b.check_src_ready("axi errors");
}

CaseRegistration meet_axi_errors_registration("meet_axi_errors", meet_axi_errors_case, Layout(), 400000);

// error responses to a Doppler read and a Doppler write-back of one frame, with the write response
// placed from two cycles before to two cycles after the read's last beat; the victim frames run back to
// back and a good frame follows the last one
void meet_axi_frame_errors_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  b.full = true;
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  const prs::Profile &p = setup.profile;
  if (!b.bring_up(0, setup)) return;

  // read beats of one burst back to back, so the last beat follows from the first
  env.axi.cfg.valid_stall = 0.0;
  env.axi.cfg.interleave = false;
  env.axi.cfg.reorder = false;
  std::shared_ptr<ErrorSeen> seen = watch_error_responses(env);
  auto within = [&layout](uint64_t addr, uint64_t from, uint64_t to) {
    for (int h = 0; h < 2; ++h)
      if (addr >= layout.half[h] + from && addr < layout.half[h] + to) return true;
    return false;
  };

  struct Meeting {
    uint16_t frame = 0;
    int offset = 0;
    bool armed = false;
    uint64_t write_addr = 0;
    bool write_pinned = false;
    uint64_t read_addr = 0;
    int read_id = -1;
    unsigned read_beats = 0;
    uint64_t first_beat = 0;
    uint64_t placed = 0;
    unsigned last_ar_id = 0;
    uint64_t last_ar_addr = 0;
  };
  auto meet = std::make_shared<Meeting>();

  // the first write-back burst of the frame fails and is held; the first Doppler read of four beats
  // or more taken after it fails too
  env.axi.write_error = [&](uint64_t addr, unsigned, uint32_t user) -> uint8_t {
    if (!meet->armed || meet->write_addr || uint16_t(user) != meet->frame || !within(addr, p.rd_base, p.footprint)) return 0;
    meet->write_addr = addr;
    return 2;
  };
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t) -> uint64_t {
    if (!meet->armed || meet->write_pinned || addr != meet->write_addr) return 0;
    meet->write_pinned = true;
    return env.core_cycle + 100000;
  };
  env.axi.read_due = [&](uint64_t addr, unsigned beats, uint32_t user, uint64_t) -> uint64_t {
    if (!meet->write_pinned || meet->read_addr || uint16_t(user) != meet->frame || beats < 4 ||
        !within(addr, 0, p.exponent_base) || addr != meet->last_ar_addr)
      return 0;
    meet->read_addr = addr;
    meet->read_beats = beats;
    meet->read_id = int(meet->last_ar_id);
    env.axi.errors.push_back(ErrorRange{addr, 32ull * beats, true, false, 2});
    return 0;
  };
  env.core_hooks.push_back([&env, meet] {
    Vprs_top *t = env.top;
    if (t->m_axi_arvalid && t->m_axi_arready) {
      meet->last_ar_id = t->m_axi_arid;
      meet->last_ar_addr = t->m_axi_araddr;
    }
    if (meet->read_id >= 0 && !meet->first_beat && t->m_axi_rvalid && int(t->m_axi_rid) == meet->read_id) {
      meet->first_beat = env.core_cycle;
      meet->placed = uint64_t(int64_t(env.core_cycle) + meet->read_beats - 1 + meet->offset);
      env.axi.repin_write(meet->write_addr, meet->placed);
    }
  });

  // CI places the write response one cycle either side of the read's last beat and in its cycle
  const bool all = case_option("all", 0) != 0;
  const std::vector<int> offsets = all ? std::vector<int>{-2, -1, 0, 1, 2} : std::vector<int>{-1, 0, 1};
  const unsigned passes = unsigned(offsets.size());
  const uint16_t first_victim = b.next_frame;
  for (unsigned pass = 0; pass < passes; ++pass) {
    const uint16_t frame = b.next_frame++;
    push_frame(env.src, make_frame(p, simple_scene(1500 + pass, 2)));
    b.expect_closed(frame, 0, prs::kAborted, PRS_RSN_AXI_RESP,
                    "frame with failing Doppler read and write-back " + std::to_string(offsets[pass]) + " cycles apart");
  }
  const uint16_t good = b.push_good(0, setup, simple_scene(1510, 2), "good frame behind the last victim");

  unsigned hits = 0;
  for (unsigned pass = 0; pass < passes; ++pass) {
    const uint16_t frame = uint16_t(first_victim + pass);
    const std::string who = "frame " + std::to_string(frame);
    *meet = Meeting();
    meet->frame = frame;
    meet->offset = offsets[pass];
    seen->write_resp.clear();
    seen->read_last.clear();
    meet->armed = true;
    if (!env.run_until([&] { return meet->first_beat != 0; }, 60000)) {
      env.check(false, who + ": Doppler write-back held and a later Doppler read answered");
      if (meet->write_pinned) env.axi.repin_write(meet->write_addr, env.core_cycle + 1);
      meet->armed = false;
      continue;
    }
    env.run_until([&] { return !seen->write_resp.empty() && !seen->read_last.empty(); }, 200);
    meet->armed = false;
    env.run_core(60);
    const bool both = seen->write_resp.size() == 1 && seen->read_last.size() == 1;
    const int64_t apart = both ? int64_t(seen->write_resp[0]) - int64_t(seen->read_last[0]) : 99;
    std::printf("note: %s, read ID %d of %u beats from %llu, write response %lld cycles after the read's last beat\n",
                who.c_str(), meet->read_id, meet->read_beats, (unsigned long long)meet->first_beat, (long long)apart);
    env.check(both && apart == offsets[pass], who + ": one failing read and one failing write response, " +
                                                  std::to_string(apart) + " cycles apart as placed (" +
                                                  std::to_string(offsets[pass]) + ")");
    hits += both && apart == 0;
    b.check_reg(PRS_AXI_ERRORS, 2 * (pass + 1), who + ": AXI_ERRORS counts the read and the write burst once each");
    b.check_reg(PRS_ERR_MAJOR_COUNT, 2, who + ": ERR_MAJOR_COUNT logs both bursts");
    const uint32_t first_major = b.reg(PRS_ERR_FIRST_MAJOR), last_major = b.reg(PRS_ERR_LAST_MAJOR);
    auto axi_resp_of_frame = [frame](uint32_t value) { return (value & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (value >> 16) == frame; };
    env.check(axi_resp_of_frame(first_major) && axi_resp_of_frame(last_major), who + ": ERR_FIRST_MAJOR and ERR_LAST_MAJOR AXI_RESP of the frame (" +
                                                             hex(first_major) + ", " + hex(last_major) + ")");
    env.axi.errors.clear();
    clear_errors(env);
  }
  env.check(hits > 0, "a read and a write error response of one frame met in one cycle");

  b.wait_frames(200000);
  env.core_hooks.clear();
  env.axi.write_error = nullptr;
  env.axi.write_due = nullptr;
  env.axi.read_due = nullptr;
  b.check_reg(PRS_FRAMES_ABORTED, passes, "FRAMES_ABORTED counts each victim once");
  b.check_reg(PRS_FRAMES_DONE, 1, "FRAMES_DONE counts the good frame " + std::to_string(good));
  b.check_reg(PRS_AXI_ERRORS, 2 * passes, "AXI_ERRORS");
  b.check_src_ready("axi errors of one frame");
}

CaseRegistration meet_axi_frame_errors_registration("meet_axi_frame_errors", meet_axi_frame_errors_case, Layout(), 400000);

// frame 2 starts right behind two whole frames while frame 0 is still in its Doppler FFTs, so it is
// dropped with NO_HALF; slot 1, armed before frame 2, takes effect with it. A frame start behind an
// aborted owner would take that half over instead, so both owners are whole, good frames. Error
// responses to the Doppler reads then close frames 0 and 1 early.
void meet_no_half_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  prs::Profile profile[2] = {small_profile(), small_profile()};
  profile[1].alpha = 12 * 256;
  const SlotSetup setup[2] = {prepare_slot(profile[0], layout.steer(0)), prepare_slot(profile[1], layout.steer(1))};
  if (!b.bring_up(0, setup[0])) return;
  b.host.place_steer(setup[1]);
  env.check(b.host.write_image(1, setup[1].image) == 0, "slot 1 image written");

  uint64_t doppler_reads = 0, failed_reads = 0;
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    doppler_reads += uint16_t(user) == 0;
    failed_reads += uint16_t(user) == 0 && !env.axi.errors.empty() && addr < layout.half[0] + setup[0].profile.rd_base;
  };
  const FrameSamples first = make_frame(setup[0].profile, simple_scene(800, 2));
  push_frame(env.src, first);
  push_frame(env.src, make_frame(setup[0].profile, simple_scene(801, 2)));
  b.next_frame = 2;
  env.check(env.run_until([&] { return doppler_reads > 0; }, 40000), "Doppler reads of frame 0 started");
  b.host.commit(1, setup[1].seal);
  const uint32_t armed = b.host.wait_commit();
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed before frame 2 (" + hex(armed) + ")");
  env.check(env.run_until([&] { return env.src.queue.empty(); }, 40000), "frames 0 and 1 sent");
  env.run_core(200);
  const uint32_t running = b.reg(PRS_STATUS);
  env.check(((running & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 0 && (running & PRS_STATUS_PROCESS),
            "slot 0 running and a frame in processing (STATUS " + hex(running) + ")");

  // frame 2: one chirp, dropped
  push_beats(env.src, first_chirps(setup[1], 802, 1));
  env.check(env.run_until([&] { return env.src.queue.empty(); }, 20000), "frame 2 sent");
  env.run_core(300);
  const uint32_t active = b.reg(PRS_COMMIT_STATUS);
  env.check((active & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (active & PRS_CS_FRAME_VALID) &&
                ((active >> PRS_CS_FRAME_SHIFT) & 0xFFFF) == 2,
            "COMMIT_STATUS active from the dropped frame 2 (" + hex(active) + ")");
  const uint32_t status = b.reg(PRS_STATUS);
  env.check(((status & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 1, "slot 1 running (STATUS " + hex(status) + ")");

  // frames 0 and 1 end on their next Doppler read, on slot 0; frame 0 may have read its whole cube
  // already and is then exact
  const uint64_t range_cube = setup[0].profile.rd_base;
  env.axi.errors = {ErrorRange{layout.half[0], range_cube, true, false, 2}, ErrorRange{layout.half[1], range_cube, true, false, 2}};
  env.run_core(400);
  if (failed_reads) {
    b.expect_closed(0, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame 0, ended in its Doppler reads");
  } else {
    Expect e;
    e.frame = 0;
    e.setup = &setup[0];
    e.samples = std::make_shared<FrameSamples>(first);
    e.label = "frame 0, past its Doppler reads";
    b.expected.push_back(e);
  }
  b.expect_closed(1, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame 1, ended in its Doppler reads");
  b.expect_closed(2, 1, prs::kDropped, PRS_RSN_NO_HALF, "frame 2 dropped with NO_HALF");
  b.wait_frames(40000);
  env.axi.errors.clear();
  env.axi.on_read_addr = nullptr;
  b.check_reg(PRS_FRAMES_DROPPED, 1, "FRAMES_DROPPED");
  b.check_reg(PRS_FRAMES_ABORTED, failed_reads ? 2 : 1, "FRAMES_ABORTED");
  const uint32_t slots = b.reg(PRS_SLOT_STATE);
  env.check(PRS_SLOT_STATE_OF(slots, 0) == PRS_SLOT_IDLE && PRS_SLOT_STATE_OF(slots, 1) == PRS_SLOT_ACTIVE,
            "slot 0 IDLE and slot 1 ACTIVE once frames 0 and 1 are closed (" + hex(slots) + ")");
  b.check_src_ready("no half");
}

CaseRegistration meet_no_half_registration("meet_no_half", meet_no_half_case, Layout(), 300000);

// the same with slot 1 committed AT_FRAME for frame 3: frame 2, dropped with NO_HALF while slot 1 is
// armed, keeps slot 0, and frame 3, also dropped with NO_HALF, is the first on slot 1
void meet_no_half_at_frame_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  prs::Profile profile[2] = {small_profile(), small_profile()};
  profile[1].alpha = 12 * 256;
  const SlotSetup setup[2] = {prepare_slot(profile[0], layout.steer(0)), prepare_slot(profile[1], layout.steer(1))};
  if (!b.bring_up(0, setup[0])) return;
  b.host.place_steer(setup[1]);
  env.check(b.host.write_image(1, setup[1].image) == 0, "slot 1 image written");

  uint64_t doppler_reads = 0, failed_reads = 0;
  env.axi.on_read_addr = [&](uint64_t addr, unsigned, uint32_t user) {
    doppler_reads += uint16_t(user) == 0;
    failed_reads += uint16_t(user) == 0 && !env.axi.errors.empty() && addr < layout.half[0] + setup[0].profile.rd_base;
  };
  const FrameSamples first = make_frame(setup[0].profile, simple_scene(840, 2));
  push_frame(env.src, first);
  push_frame(env.src, make_frame(setup[0].profile, simple_scene(841, 2)));
  b.next_frame = 2;
  env.check(env.run_until([&] { return doppler_reads > 0; }, 40000), "Doppler reads of frame 0 started");
  env.check(!b.host.commit(1, setup[1].seal, true, 3), "COMMIT of slot 1 AT_FRAME 3 without PSLVERR");
  const uint32_t armed = b.host.wait_commit();
  env.check((armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "slot 1 armed for frame 3 (" + hex(armed) + ")");
  env.check(env.run_until([&] { return env.src.queue.empty(); }, 40000), "frames 0 and 1 sent");
  env.run_core(200);
  const uint32_t running = b.reg(PRS_STATUS);
  env.check(((running & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 0 && (running & PRS_STATUS_PROCESS),
            "slot 0 running and a frame in processing (STATUS " + hex(running) + ")");

  // frame 2: one chirp, dropped on slot 0
  push_beats(env.src, first_chirps(setup[0], 842, 1));
  env.check(env.run_until([&] { return env.src.queue.empty(); }, 20000), "frame 2 sent");
  env.run_core(300);
  const uint32_t still_armed = b.reg(PRS_COMMIT_STATUS);
  env.check((still_armed & PRS_CS_RESULT_MASK) == PRS_CS_ARMED, "COMMIT_STATUS still armed after frame 2 (" + hex(still_armed) + ")");
  uint32_t status = b.reg(PRS_STATUS);
  env.check(((status & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 0 && (status >> PRS_STATUS_NEXT_FRAME_SHIFT) == 3,
            "slot 0 still running, next frame 3 (STATUS " + hex(status) + ")");
  env.check(slot_state(b, 1) == PRS_SLOT_ARMED, "slot 1 still ARMED");

  // frame 3: one chirp, dropped on slot 1
  push_beats(env.src, first_chirps(setup[1], 843, 1));
  env.check(env.run_until([&] { return env.src.queue.empty(); }, 20000), "frame 3 sent");
  env.run_core(300);
  const uint32_t active = b.reg(PRS_COMMIT_STATUS);
  env.check((active & PRS_CS_RESULT_MASK) == PRS_CS_ACTIVE && (active & PRS_CS_FRAME_VALID) &&
                ((active >> PRS_CS_FRAME_SHIFT) & 0xFFFF) == 3,
            "COMMIT_STATUS active from the dropped frame 3 (" + hex(active) + ")");
  status = b.reg(PRS_STATUS);
  env.check(((status & PRS_STATUS_RUN_SLOT_MASK) >> PRS_STATUS_RUN_SLOT_SHIFT) == 1, "slot 1 running (STATUS " + hex(status) + ")");

  // frames 0 and 1 end on their next Doppler read
  const uint64_t range_cube = setup[0].profile.rd_base;
  env.axi.errors = {ErrorRange{layout.half[0], range_cube, true, false, 2}, ErrorRange{layout.half[1], range_cube, true, false, 2}};
  env.run_core(400);
  if (failed_reads) {
    b.expect_closed(0, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame 0, ended in its Doppler reads");
  } else {
    Expect e;
    e.frame = 0;
    e.setup = &setup[0];
    e.samples = std::make_shared<FrameSamples>(first);
    e.label = "frame 0, past its Doppler reads";
    b.expected.push_back(e);
  }
  b.expect_closed(1, 0, prs::kAborted, PRS_RSN_AXI_RESP, "frame 1, ended in its Doppler reads");
  b.expect_closed(2, 0, prs::kDropped, PRS_RSN_NO_HALF, "frame 2 dropped with NO_HALF on slot 0");
  b.expect_closed(3, 1, prs::kDropped, PRS_RSN_NO_HALF, "frame 3 dropped with NO_HALF on slot 1");
  b.wait_frames(40000);
  env.axi.errors.clear();
  env.axi.on_read_addr = nullptr;
  b.check_reg(PRS_FRAMES_DROPPED, 2, "FRAMES_DROPPED");
  b.check_reg(PRS_FRAMES_ABORTED, failed_reads ? 2 : 1, "FRAMES_ABORTED");
  const uint32_t slots = b.reg(PRS_SLOT_STATE);
  env.check(PRS_SLOT_STATE_OF(slots, 0) == PRS_SLOT_IDLE && PRS_SLOT_STATE_OF(slots, 1) == PRS_SLOT_ACTIVE,
            "slot 0 IDLE and slot 1 ACTIVE once frames 0 to 2 are closed (" + hex(slots) + ")");
  b.check_src_ready("no half at frame");
}

CaseRegistration meet_no_half_at_frame_registration("meet_no_half_at_frame", meet_no_half_at_frame_case, Layout(), 300000);

// CTRL.ENABLE cleared around the cycles in which a frame-start beat reaches the core; every
// frame start is either numbered and recorded or discarded whole
void meet_enable_case(Bench &b) {
  Env &env = b.env;
  const SlotSetup setup = prepare_slot(small_profile(), b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  uint64_t accepted = 0;
  env.src.on_accept = [&](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) accepted = env.core_cycle;
  };
  // a frame start and 16 sample instants; the next frame start ends it with FRAME_START
  auto stub = [&](uint64_t seed) {
    std::vector<Beat> beats = first_chirps(setup, seed, 1);
    beats.resize(32);
    return beats;
  };

  // the write is started before the beat is offered, so the clear can also come ahead of it
  std::vector<uint16_t> numbered;
  unsigned discarded = 0;
  int64_t first_numbered = 99, last_discarded = -99;
  for (unsigned lead = 1; lead <= 16; ++lead) {
    env.check(!b.host.enable(true), "CTRL.ENABLE set");
    accepted = 0;
    const uint32_t count = b.reg(PRS_FRAME_COUNT);
    push_beats(env.src, stub(900 + lead));
    uint64_t access = env.core_cycle + lead;
    write_at(env, access, PRS_CTRL, 0);
    env.run_until([&] { return env.src.queue.empty(); }, 20000);
    env.run_core(40);
    const int64_t delay = int64_t(access) - int64_t(accepted);
    const uint32_t steps = b.reg(PRS_FRAME_COUNT) - count;
    env.check(accepted && steps <= 1, "frame start accepted and numbered at most once (" + std::to_string(steps) + ")");
    if (steps == 1) {
      numbered.push_back(b.next_frame++);
      first_numbered = std::min(first_numbered, delay);
    } else {
      discarded++;
      last_discarded = std::max(last_discarded, delay);
    }
    std::printf("note: CTRL cleared in access phase %+lld from the cycle the frame-start beat entered: %s\n",
                (long long)delay, steps ? "numbered" : "discarded");
  }
  env.check(!numbered.empty() && discarded > 0 && last_discarded < first_numbered,
            "frame starts discarded while the clear came early and numbered once it came late (" +
                std::to_string(discarded) + " discarded up to " + std::to_string(last_discarded) + ", " +
                std::to_string(numbered.size()) + " numbered from " + std::to_string(first_numbered) + ")");

  // a discarded frame start still ends the open frame; then every numbered frame has one record
  push_beats(env.src, stub(990));
  std::vector<RingFrame> records;
  env.run_until(
      [&] {
        if (env.core_cycle % 500 == 0)
          for (const RingFrame &f : b.host.poll_ring()) records.push_back(f);
        return records.size() >= numbered.size();
      },
      60000);
  env.check(records.size() == numbered.size(), std::to_string(numbered.size()) + " numbered frames, " +
                                                   std::to_string(records.size()) + " records");
  for (size_t k = 0; k < records.size() && k < numbered.size(); ++k) {
    const prs::Record &r = records[k].record;
    const unsigned status = (r[0] >> 8) & 3, reason = (r[1] >> 8) & 0x1F;
    const bool aborted = status == prs::kAborted && reason == PRS_RSN_FRAME_START;
    const bool dropped = status == prs::kDropped && reason == PRS_RSN_NO_HALF;
    const prs::Record want = prs::frame_record(prs::closed_frame(numbered[k], 0, status, reason));
    env.check((aborted || dropped) && r == want, "frame " + std::to_string(numbered[k]) +
                                                     " recorded in order, aborted with FRAME_START or dropped with "
                                                     "NO_HALF (seen status " + std::to_string(status) + " reason " +
                                                     reason_name(reason) + ")");
  }
  b.writes.clear();

  // a whole frame with ENABLE cleared during chirp 5 runs to its record
  env.check(!b.host.enable(true), "CTRL.ENABLE set");
  const uint64_t seen_beats = env.src.accepted;
  const uint16_t whole = b.push_good(0, setup, simple_scene(950, 2), "frame with ENABLE cleared during chirp 5");
  env.run_until([&] { return env.src.accepted >= seen_beats + 5 * 2 * setup.profile.R; }, 40000);
  env.check(!b.host.enable(false), "CTRL.ENABLE cleared during the frame");
  b.wait_frames(200000);
  b.check_reg(PRS_FRAME_COUNT, uint32_t(whole) + 1, "FRAME_COUNT after the whole frame");

  // a frame start while ENABLE is clear is discarded, and so are its beats
  push_beats(env.src, stub(960));
  env.run_until([&] { return env.src.queue.empty(); }, 20000);
  env.run_core(600);
  b.service();
  b.check_reg(PRS_FRAME_COUNT, uint32_t(whole) + 1, "frame start with ENABLE clear gets no number");
  env.check(b.writes.count(b.next_frame) == 0, "no memory write under the next frame number");
  const uint32_t status = b.reg(PRS_STATUS);
  env.check((status >> PRS_STATUS_NEXT_FRAME_SHIFT) == b.next_frame,
            "STATUS next frame " + std::to_string(b.next_frame) + " (" + hex(status) + ")");
  env.src.on_accept = nullptr;
  b.check_src_ready("enable");
}

CaseRegistration meet_enable_registration("meet_enable", meet_enable_case, Layout(), 300000);

// Doppler reads (read port 0) held by the memory; the port's limit is lowered to 3 around the cycle
// of a grant while it holds at least 6, and raised again after the reads return
void meet_port_limit_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  b.full = true;
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  const prs::Profile &p = setup.profile;
  const unsigned limit = 3;
  if (!b.bring_up(0, setup)) return;

  // port-visible Doppler reads: address accepted, last beat taken
  struct Port {
    std::map<unsigned, bool> open;   // by ID
    std::vector<std::pair<uint64_t, unsigned>> issues;   // cycle and bursts held before it
    bool offered = false;
    uint64_t offered_addr = 0;
    unsigned withdrawn = 0;
  };
  auto port = std::make_shared<Port>();
  auto doppler = [&layout, &p](uint64_t addr) {
    for (int h = 0; h < 2; ++h)
      if (addr >= layout.half[h] && addr < layout.half[h] + p.rd_base) return true;
    return false;
  };
  env.core_hooks.push_back([&env, port, doppler] {
    Vprs_top *t = env.top;
    if (port->offered && (!t->m_axi_arvalid || t->m_axi_araddr != port->offered_addr)) port->withdrawn++;
    port->offered = t->m_axi_arvalid && !t->m_axi_arready;
    port->offered_addr = t->m_axi_araddr;
    if (t->m_axi_arvalid && t->m_axi_arready && doppler(t->m_axi_araddr)) {
      port->issues.emplace_back(env.core_cycle, unsigned(port->open.size()));
      port->open[t->m_axi_arid] = true;
    }
    if (t->m_axi_rvalid && t->m_axi_rready && t->m_axi_rlast) port->open.erase(t->m_axi_rid);
  });

  bool holding = false;
  env.axi.read_due = [&](uint64_t addr, unsigned, uint32_t, uint64_t) -> uint64_t {
    return holding && doppler(addr) ? env.core_cycle + 400 : 0;
  };

  b.push_good(0, setup, simple_scene(1000, 3), "frame whose Doppler reads meet a lowered limit");
  env.check(env.run_until([&] { return !port->issues.empty(); }, 60000), "Doppler reads started");
  unsigned late_total = 0, rounds_done = 0;
  for (unsigned round = 0; round < 5; ++round) {
    holding = true;
    const size_t start = port->issues.size();
    if (!env.run_until([&] { return port->issues.size() >= start + 6; }, 4000)) break;
    const uint64_t sixth = port->issues.back().first;
    uint64_t access = sixth + 1 + round;
    write_at(env, access, PRS_AXI_RD_CFG(PRS_RD_PORT_DFFT), 0x001u | (limit << PRS_AXI_LIMIT_SHIFT));
    holding = false;
    const size_t lowered = port->issues.size();
    env.run_until([&] { return port->open.size() < limit; }, 3000);
    env.run_core(200);
    unsigned granted_before = 0, late = 0;
    for (size_t k = lowered; k < port->issues.size(); ++k) {
      // an address taken within four cycles of the access phase was granted before the change applied
      if (port->issues[k].first <= access + 4)
        granted_before++;
      else if (port->issues[k].second >= limit)
        late++;
    }
    late_total += late;
    std::printf("note: round %u, limit lowered in access phase %llu (%llu after a grant): %u addresses taken within "
                "four cycles, %u later with %u or more held\n",
                round, (unsigned long long)access, (unsigned long long)(access - sixth), granted_before, late, limit);
    env.check(late == 0, "round " + std::to_string(round) + ": no Doppler read issued while the port holds " +
                             std::to_string(limit) + " or more");
    env.apb.write(PRS_AXI_RD_CFG(PRS_RD_PORT_DFFT), 0x101u);
    env.run_core(100);
    rounds_done++;
  }
  env.check(rounds_done == 5, "five rounds within the Doppler reads of the frame (" + std::to_string(rounds_done) + ")");
  env.check(port->withdrawn == 0, "no read address withdrawn before it was taken (" + std::to_string(port->withdrawn) + ")");
  b.wait_frames(300000);
  env.axi.read_due = nullptr;
  env.check(late_total == 0, "the lowered limit held in every round");
  env.core_hooks.clear();
  b.check_src_ready("port limit");
}

CaseRegistration meet_port_limit_registration("meet_port_limit", meet_port_limit_case, Layout(), 300000);

// an error response to a capture tile of frame j placed around the FRAME_START framing error that the
// start of frame j + 1 raises mid-chirp; the reason recorded is that of the abort logged first, and
// AXI_RESP when both are logged in one cycle
void meet_abort_order_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  env.axi.cfg.valid_stall = 0.0;
  std::shared_ptr<Rises> rises = watch_rises(env);
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const unsigned instants = setup.profile.R;

  uint16_t target = 0;
  bool with_error = false;
  uint64_t tile = 0, start_seen = 0;
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (!with_error || tile || uint16_t(user) != target || (addr != layout.half[0] && addr != layout.half[1])) return 0;
    tile = addr;
    return env.core_cycle + 100000;
  };
  // the response is placed when the beat ahead of the frame-start beat is accepted, one ingress cycle
  // (three or four core cycles) before the frame start
  int64_t lead = 0;
  bool place = false;
  uint64_t placed = 0;
  env.src.on_accept = [&](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) start_seen = env.core_cycle;
    const bool before_start = env.src.queue.size() > 1 && (env.src.queue[1].user & TUSER_FRAME_START);
    if (before_start && place && tile && !placed) {
      placed = uint64_t(int64_t(env.core_cycle) + 4 + lead);
      env.axi.repin_write(tile, placed);
    }
  };
  // chirp 0 and a third of chirp 1, cut by the next frame start
  auto cut = [&](uint64_t seed) {
    std::vector<Beat> beats = first_chirps(setup, seed, 2);
    beats.resize(2 * instants + 2 * (instants / 3));
    return beats;
  };

  // the first frame is cut alone; the first beat of the next frame is the framing error
  int64_t framing_latency = -1, response_latency = -1;
  unsigned hits = 0;
  // the last two beats of each frame wait for the next frame start, so the beat ahead of it is
  // always accepted one ingress cycle before it
  std::vector<Beat> held_back;
  auto push_cut = [&](uint64_t seed) {
    std::vector<Beat> beats = cut(seed);
    push_beats(env.src, held_back);
    held_back.assign(beats.end() - 2, beats.end());
    beats.resize(beats.size() - 2);
    push_beats(env.src, beats);
  };
  // passes 0 and 1 measure each abort alone; later passes aim the response log at 1 cycle before,
  // the cycle of and 1 cycle after the framing log, up to three tries each, because the ingress clock
  // phase moves the framing error by a cycle
  const int aims[] = {-1, 0, 1};
  unsigned aim_index = 0, tries = 0, before = 0, after = 0;
  int64_t correction = 0;
  push_cut(1400);
  for (int pass = 0; pass < 13 && aim_index < 3; ++pass) {
    const int aim = pass >= 2 ? aims[aim_index] : 0;
    target = b.next_frame++;
    with_error = pass != 0;
    tile = 0;
    env.axi.errors.clear();
    if (with_error)
      env.axi.errors = {ErrorRange{layout.half[0], 256, false, true, 2}, ErrorRange{layout.half[1], 256, false, true, 2}};
    env.run_until([&] { return env.src.queue.size() < 100; }, 20000);
    clear_errors(env);
    rises->arm();
    start_seen = 0;
    if (with_error && !env.run_until([&] { return tile != 0; }, 20000)) {
      env.check(false, "first capture tile of frame " + std::to_string(target) + " written");
      break;
    }
    // the response goes far ahead of the framing error in pass 1
    uint64_t response = 0;
    if (pass == 1) {
      response = env.core_cycle + 2;
      env.axi.repin_write(tile, response);
    }
    place = pass >= 2;
    lead = std::max<int64_t>(framing_latency - response_latency + aim + correction, -3);
    placed = 0;
    push_cut(1401 + pass);
    env.run_until([&] { return start_seen != 0; }, 20000);
    if (pass >= 2 && !placed) {
      env.check(false, "error response placed ahead of the frame start");
      env.axi.repin_write(tile, env.core_cycle + 1);
    }
    env.run_until([&] { return with_error ? rises->err_major != 0 : rises->err_minor != 0; }, 4000);
    env.run_core(60);
    if (pass == 0) framing_latency = int64_t(rises->err_minor) - int64_t(start_seen);
    if (pass == 1) response_latency = int64_t(rises->err_major) - int64_t(response);
    if (pass == 1) std::printf("note: framing error logged %lld cycles after its beat, error response %lld after the response\n",
                               (long long)framing_latency, (long long)response_latency);
    // an abort broadcast ahead of the frame start leaves no framing error to log
    const bool framing = rises->err_minor != 0;
    const int64_t apart = with_error && framing ? int64_t(rises->err_major) - int64_t(rises->err_minor) : -99;
    unsigned want = PRS_RSN_FRAME_START;
    if (with_error && (!framing || apart <= 0)) want = PRS_RSN_AXI_RESP;
    hits += with_error && framing && apart == 0;
    before += with_error && framing && apart < 0;
    after += with_error && framing && apart > 0;
    if (pass >= 2 && framing && apart == aim) {
      aim_index++;
      tries = 0;
    } else if (pass >= 2) {
      if (framing) correction += aim - apart;
      if (++tries == 3) {
        aim_index++;
        tries = 0;
      }
    }
    std::printf("note: pass %d, %s, expect %s\n", pass,
                !with_error ? "framing error alone"
                : framing   ? ("AXI_RESP logged " + std::to_string(apart) + " cycles after FRAME_START").c_str()
                            : "AXI_RESP alone, no framing error logged",
                reason_name(want));
    b.expect_closed(target, 0, prs::kAborted, want, "frame cut with the error response " + std::to_string(apart) +
                                                      " cycles after the framing error");
    b.wait_frames(20000);
  }
  env.check(hits > 0 && before > 0 && after > 0,
            "error response logged before (" + std::to_string(before) + "), with (" + std::to_string(hits) +
                ") and after (" + std::to_string(after) + ") the framing error of the same frame");
  env.axi.write_due = nullptr;
  env.src.on_accept = nullptr;
  b.check_src_ready("abort order");
}

CaseRegistration meet_abort_order_registration("meet_abort_order", meet_abort_order_case, Layout(), 300000);

// frames dropped with NO_SLOT fill a 64-record ring; RING_TAIL then frees one record around the
// reservation of the next frame's record, which is either written against the new tail or counted
// as unrecorded against the old one, as the model's ring does with the tail moved after or before
void meet_ring_tail_case(Bench &b) {
  Env &env = b.env;
  const Layout &layout = b.host.layout;
  const uint32_t size = layout.ring_size;
  env.reset_all();
  env.check(b.host.configure() == 0, "layout registers written");
  env.check(!b.host.enable(true), "CTRL.ENABLE set with no slot, so every frame is dropped with NO_SLOT");
  uint64_t accepted = 0, ring_write = 0;
  env.src.on_accept = [&](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) accepted = env.core_cycle;
  };
  env.axi.on_write_addr = [&](uint64_t addr, unsigned, uint32_t) {
    if (addr >= layout.ring_base && addr < layout.ring_base + 32ull * size) ring_write = env.core_cycle;
  };
  const SlotSetup setup = prepare_slot(small_profile(), layout.steer(0));
  auto stub = [&](uint64_t seed) {
    std::vector<Beat> beats = first_chirps(setup, seed, 1);
    beats.resize(16);
    return beats;
  };
  prs::Ring model(size);
  uint16_t frame = 0;
  auto head = [&] {
    const uint32_t r = b.reg(PRS_RING_HEAD);
    return (r & PRS_RING_INDEX_MASK) + ((r & PRS_RING_WRAP) ? size : 0);
  };
  auto model_head = [&] { return (model.head_register() & PRS_RING_INDEX_MASK) + ((model.head_register() & PRS_RING_WRAP) ? size : 0); };
  auto settle = [&](uint32_t want) { return env.run_until([&] { return env.core_cycle % 64 == 0 && head() == want; }, 8000); };

  // latency from the frame-start beat to the record's write, with space in the ring
  ring_write = 0;
  push_beats(env.src, stub(1100));
  model.write_frame(prs::closed_frame(frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT), {});
  model.publish();
  env.check(settle(model_head()), "first record published");
  const int64_t latency = int64_t(ring_write) - int64_t(accepted);
  std::printf("note: record write address %lld cycles after the frame-start beat entered\n", (long long)latency);

  // fill the ring
  while (model.unread() < size) {
    push_beats(env.src, stub(1101 + frame));
    model.write_frame(prs::closed_frame(frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT), {});
    model.publish();
  }
  env.check(settle(model_head()), "ring full (" + std::to_string(size) + " unread)");

  unsigned written = 0, counted = 0;
  int last_written = -99, first_counted = 99;
  for (int offset = -28; offset <= -14; ++offset) {
    const uint32_t new_tail = (model.tail_register() & PRS_RING_INDEX_MASK) + ((model.tail_register() & PRS_RING_WRAP) ? size : 0) + 1;
    const uint32_t tail_reg = (new_tail % size) | ((new_tail % (2 * size)) >= size ? PRS_RING_WRAP : 0);
    accepted = 0;
    ring_write = 0;
    const uint32_t before = head();
    push_beats(env.src, stub(1200 + frame));
    env.run_until([&] { return accepted != 0; }, 20000);
    uint64_t access = uint64_t(int64_t(accepted) + latency + offset);
    const uint64_t planned = access;
    write_at(env, access, PRS_RING_TAIL, tail_reg);
    env.check(access == planned, "RING_TAIL write placed at offset " + std::to_string(offset));
    env.run_core(400);
    const bool recorded = head() != before;
    // the model takes the tail before or after the reservation, as the hardware did
    prs::FrameSummary summary = prs::closed_frame(frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT);
    if (recorded) {
      model.set_tail_register(tail_reg);
      model.write_frame(summary, {});
      written++;
      last_written = std::max(last_written, offset);
    } else {
      model.write_frame(summary, {});
      model.set_tail_register(tail_reg);
      counted++;
      first_counted = std::min(first_counted, offset);
    }
    model.publish();
    // a filler frame takes the freed record and carries the count
    if (!recorded) {
      push_beats(env.src, stub(1300 + frame));
      model.write_frame(prs::closed_frame(frame++, 0, prs::kDropped, PRS_RSN_NO_SLOT), {});
      model.publish();
    }
    env.check(settle(model_head()), "offset " + std::to_string(offset) + ": RING_HEAD " + std::to_string(model_head()) +
                                        " as the model's with the tail taken " + (recorded ? "before" : "after") +
                                        " the reservation (seen " + std::to_string(head()) + ")");
  }
  std::printf("note: tail written %lld + offset cycles after the frame-start beat: recorded up to offset %d, counted "
              "from %d\n",
              (long long)latency, last_written, first_counted);
  env.check(written > 0 && counted > 0 && last_written < first_counted && written + counted == 15,
            "the sweep crossed the reservation once (" + std::to_string(written) + " recorded, " + std::to_string(counted) +
                " counted)");

  // ring contents equal the model's
  unsigned differ = 0;
  for (uint32_t k = 0; k < size; ++k) {
    prs::Record seen;
    for (unsigned w = 0; w < 8; ++w) seen[w] = env.mem.read32(layout.ring_base + 32ull * k + 4 * w);
    if (seen != model.memory[k] && ++differ <= 4) {
      std::printf("  ring %u expected:", k);
      for (uint32_t x : model.memory[k]) std::printf(" %08x", x);
      std::printf("\n  ring %u seen:    ", k);
      for (uint32_t x : seen) std::printf(" %08x", x);
      std::printf("\n");
    }
  }
  env.check(differ == 0, "every ring record equals the model's, unrecorded counts included (" + std::to_string(differ) +
                             " differ)");
  b.check_reg(PRS_FRAMES_DROPPED, frame, "FRAMES_DROPPED counts every frame");
  env.src.on_accept = nullptr;
  env.axi.on_write_addr = nullptr;
  b.check_src_ready("ring tail");
}

Layout small_ring() {
  Layout l;
  l.ring_size = 64;
  return l;
}

CaseRegistration meet_ring_tail_registration("meet_ring_tail", meet_ring_tail_case, small_ring(), 300000);

}  // namespace

}  // namespace prs_tb
