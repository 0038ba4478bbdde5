#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"

namespace prs_tb {

namespace {

enum class Late { DopplerWrite, Gather, Ring };

const char *late_name(Late kind) {
  switch (kind) {
    case Late::DopplerWrite: return "last Doppler write-back";
    case Late::Gather: return "last gather read";
    default: return "first ring write";
  }
}

bool ring_address(const Bench &b, uint64_t addr) {
  const Layout &l = b.host.layout;
  return addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32;
}

// byte offset in the half that holds the address, or -1
int64_t half_offset(const Bench &b, uint64_t addr) {
  const Layout &l = b.host.layout;
  for (int half = 0; half < 2; ++half)
    if (addr >= l.half[half] && addr < l.half[half] + l.half_size) return int64_t(addr - l.half[half]);
  return -1;
}

bool is_frame_record(const Bench &b, uint64_t addr, uint16_t frame) {
  const uint32_t word = b.env.mem.read32(addr);
  return ring_address(b, addr) && (word & 0xFF) == 0xF1 && uint16_t(word >> 16) == frame;
}

// the chosen burst of one frame and the close of that frame as the ports show them
struct CloseWatch {
  Bench &b;
  const prs::Profile &p;
  Late kind;
  uint16_t frame = 0;
  unsigned gather_index = 0;  // the gather read taken, counted from 1; 0 takes none
  bool fail = false;          // answer the chosen burst with SLVERR
  int64_t delay = -1;         // answer it this many cycles after its address; -1 keeps the memory's latency

  uint64_t doppler_bytes = 0;
  unsigned gathers = 0, ring_writes = 0;
  bool chosen = false, error_placed = false;
  uint64_t chosen_addr = 0, address_cycle = 0, answer_cycle = 0, record_answer = 0, published = 0;
  bool irq_frame = false;
  size_t hook = 0;

  CloseWatch(Bench &bench, const prs::Profile &profile, Late late, uint16_t number)
      : b(bench), p(profile), kind(late), frame(number) {}

  uint64_t doppler_total() const { return uint64_t(p.R) * p.N_d * p.C * 4; }
  uint64_t due() const { return std::max<int64_t>(int64_t(address_cycle) + delay, int64_t(b.env.core_cycle) + 1); }

  uint8_t write_address(uint64_t addr, unsigned beats, uint32_t user) {
    if (uint16_t(user) != frame || chosen || kind == Late::Gather) return 0;
    const int64_t offset = half_offset(b, addr);
    if (kind == Late::DopplerWrite) {
      if (offset < int64_t(p.rd_base)) return 0;
      doppler_bytes += 32ull * beats;
      if (doppler_bytes < doppler_total()) return 0;
    } else if (!ring_address(b, addr)) {
      return 0;
    }
    chosen = true;
    chosen_addr = addr;
    address_cycle = b.env.core_cycle;
    return fail ? 2 : 0;
  }

  // the error range is read by the memory model right after this hook, and removed at the address hook
  uint64_t read_address(uint64_t addr, unsigned beats, uint32_t user) {
    if (kind != Late::Gather || uint16_t(user) != frame || half_offset(b, addr) < int64_t(p.rd_base)) return 0;
    gathers++;
    address_cycle = b.env.core_cycle;
    chosen_addr = addr;
    if (gathers != gather_index) return 0;
    chosen = true;
    if (fail) {
      b.env.axi.errors.push_back(ErrorRange{addr, 32ull * beats, true, false, 2});
      error_placed = true;
    }
    return delay >= 0 ? due() : 0;
  }

  void attach() {
    Env &env = b.env;
    env.axi.write_error = [this](uint64_t addr, unsigned beats, uint32_t user) -> uint8_t {
      if (ring_address(b, addr) && uint16_t(user) == frame) ring_writes++;
      return write_address(addr, beats, user);
    };
    env.axi.write_due = [this](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
      if (kind == Late::Gather || !chosen || delay < 0 || addr != chosen_addr || uint16_t(user) != frame) return 0;
      return due();
    };
    env.axi.read_due = [this](uint64_t addr, unsigned beats, uint32_t user, uint64_t) -> uint64_t {
      return read_address(addr, beats, user);
    };
    env.axi.on_read_addr = [this](uint64_t, unsigned, uint32_t) {
      if (!error_placed) return;
      b.env.axi.errors.pop_back();
      error_placed = false;
    };
    env.axi.on_write_resp = [this](uint64_t addr, unsigned, uint32_t user, uint8_t resp) {
      if (uint16_t(user) != frame) return;
      if (kind != Late::Gather && chosen && addr == chosen_addr && !answer_cycle) answer_cycle = b.env.core_cycle;
      if (!record_answer && !resp && is_frame_record(b, addr, frame)) record_answer = b.env.core_cycle;
    };
    hook = env.core_hooks.size();
    env.core_hooks.push_back([this] {
      Vprs_top *top = b.env.top;
      if (kind == Late::Gather && fail && !answer_cycle && top->m_axi_rvalid && top->m_axi_rready &&
          top->m_axi_rlast && top->m_axi_rresp)
        answer_cycle = b.env.core_cycle;
      if (top->irq_frame && !irq_frame && record_answer && !published) published = b.env.core_cycle;
      irq_frame = top->irq_frame;
    });
  }

  void detach() {
    Env &env = b.env;
    env.axi.write_error = nullptr;
    env.axi.write_due = nullptr;
    env.axi.read_due = nullptr;
    env.axi.on_read_addr = nullptr;
    env.axi.on_write_resp = nullptr;
    env.core_hooks[hook] = [] {};
  }
};

void quiet_memory(Env &env) {
  env.axi.cfg.ready_stall = 0;
  env.axi.cfg.valid_stall = 0;
  env.axi.cfg.min_latency = 24;
  env.axi.cfg.max_latency = 24;
  env.axi.cfg.reorder = false;
}

// offsets of a sweep: the sample of CI, or every step from first to last with --opt all=1
std::vector<int64_t> sweep_offsets(int64_t window, std::vector<int64_t> sample) {
  if (!case_option("all", 0)) return sample;
  std::vector<int64_t> offsets;
  const int64_t step = int64_t(case_option("step", 1));
  for (int64_t k = -8; k <= window + 8; k += step) offsets.push_back(k);
  return offsets;
}

// Position of an event against the close of a frame whose timing follows the reference frame:
// before the close request (-1), after the publication (+1), or in between (0).
int position(int64_t relative, int64_t window) { return relative < 0 ? -1 : relative > window ? 1 : 0; }

// one crossing from before the close request to after the publication, with nothing before once after
void check_crossing(Env &env, const std::vector<int> &positions, const std::string &label) {
  bool before = false, after = false, back = false;
  for (int where : positions) {
    before |= where < 0;
    back |= where < 0 && after;
    after |= where > 0;
  }
  env.check(before && after && !back, label + ": the sweep crosses the close of the frame once");
}

// An error response to a burst of frame N is placed around the cycle in which prs_seq would grant the
// close of N. A reference frame gives the cycles from the burst's address to the response of the frame
// record (the close request follows it) and to irq_frame (the publication, after the grant). Each later
// frame answers the same burst with SLVERR at that distance plus an offset. The burst is in flight until
// its error is reported, and the grant waits until no burst has been in flight for two cycles, so every
// frame must be recorded aborted with AXI_RESP. A frame published good would have had the burst in
// flight after its grant.
void late_close_case(Bench &b, Late kind) {
  Env &env = b.env;
  quiet_memory(env);
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(profile, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const prs::Profile &p = setup.profile;
  const Scene scene = simple_scene(470, 3);
  const std::string name = late_name(kind);

  // reference frame
  CloseWatch reference(b, p, kind, b.next_frame);
  reference.attach();
  b.push_good(0, setup, scene, "reference frame for the " + name);
  env.check(b.wait_frames(200000), "reference frame recorded");
  env.run_core(100);
  reference.detach();
  const unsigned gathers = reference.gathers;
  if (kind == Late::Gather) reference.chosen = gathers != 0;
  env.check(reference.chosen && reference.record_answer && reference.published,
            "reference frame: " + name + ", frame record response and publication seen");
  if (kind == Late::Ring)
    env.check(reference.ring_writes >= 2, "reference frame writes detection records ahead of its frame record (" +
                                              std::to_string(reference.ring_writes) + " ring writes)");
  if (env.failures) return;
  const int64_t to_request = int64_t(reference.record_answer) - int64_t(reference.address_cycle);
  const int64_t window = int64_t(reference.published) - int64_t(reference.record_answer);
  std::printf("  reference: %s at %llu, frame record answered %llu, irq_frame %llu, %u gathers\n", name.c_str(),
              (unsigned long long)reference.address_cycle, (unsigned long long)reference.record_answer,
              (unsigned long long)reference.published, gathers);

  unsigned aborted = 0, published_good = 0;
  std::vector<int> positions;
  const std::vector<int64_t> offsets = sweep_offsets(window, {-2, 1, window + 4});
  for (int64_t offset : offsets) {
    const uint32_t done_before = b.reg(PRS_FRAMES_DONE);
    const uint32_t aborted_before = b.reg(PRS_FRAMES_ABORTED);
    env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_FRAME);
    CloseWatch point(b, p, kind, b.next_frame);
    point.gather_index = gathers;
    point.fail = true;
    point.delay = to_request + offset;
    point.attach();
    const std::string label = name + " answered with SLVERR " + std::to_string(offset) +
                              " cycles after the reference close request";
    const uint16_t victim = b.next_frame++;
    push_frame(env.src, make_frame(p, scene));
    b.expect_closed(victim, 0, prs::kAborted, PRS_RSN_AXI_RESP, label);
    b.wait_frames(200000);
    env.run_core(100);
    point.detach();

    const int64_t relative = int64_t(point.answer_cycle) - int64_t(point.address_cycle) - to_request;
    positions.push_back(position(relative, window));
    const uint32_t done = b.reg(PRS_FRAMES_DONE) - done_before;
    const uint32_t lost = b.reg(PRS_FRAMES_ABORTED) - aborted_before;
    aborted += lost;
    published_good += done;
    std::printf("  offset %lld: error response %+lld cycles from the reference close request, frame record "
                "answered %+lld cycles after the error, %s\n",
                (long long)offset, (long long)relative,
                (long long)(int64_t(point.record_answer) - int64_t(point.answer_cycle)),
                done ? "published good" : lost ? "recorded aborted" : "not recorded");
    env.check(point.chosen && point.answer_cycle, label + ": burst answered with SLVERR");
    const uint32_t major = b.reg(PRS_ERR_LAST_MAJOR);
    env.check((major & PRS_ERR_REASON_MASK) == PRS_RSN_AXI_RESP && (major >> PRS_ERR_FRAME_SHIFT) == victim,
              label + ": ERR_LAST_MAJOR AXI_RESP of frame " + std::to_string(victim) + " (" + hex(major) + ")");
  }
  std::printf("  %zu offsets: %u recorded aborted, %u published good\n", offsets.size(), aborted, published_good);
  check_crossing(env, positions, name);
  b.check_reg(PRS_AXI_ERRORS, unsigned(offsets.size()), "AXI_ERRORS");
  b.check_reg(PRS_FRAMES_ABORTED, unsigned(offsets.size()), "FRAMES_ABORTED");
}

// A beat without frame start after a good frame logs CHIRP_COUNT for that frame and changes nothing.
// Such a beat is the only ingress error that can name a frame whose close is being granted, because the
// ingress aborts only its open frame and a frame is closed only after its capture is done. The log is
// placed around the close of each frame, from before the frame record response to after irq_frame, and
// every frame must be recorded good.
void close_stray_beat_case(Bench &b) {
  Env &env = b.env;
  quiet_memory(env);
  prs::Profile profile = small_profile(7);
  profile.alpha = 6 * 256;
  const SlotSetup setup = prepare_slot(profile, b.host.layout.steer(0));
  if (!b.bring_up(0, setup)) return;
  const Scene scene = simple_scene(471, 3);
  constexpr uint64_t record_latency = 64;

  // The frame record response is pinned record_latency cycles after its data, so the close request
  // is known early enough to place the stray beat ahead of it.
  uint16_t frame = 0;
  uint64_t record_due = 0, published = 0, minor_rise = 0, push_at = 0;
  bool irq_frame = false, minor = false;
  Beat stray{};
  env.axi.write_due = [&](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (uint16_t(user) != frame || record_due || !is_frame_record(b, addr, frame)) return 0;
    record_due = env.core_cycle + record_latency;
    return record_due;
  };
  const size_t hook = env.core_hooks.size();
  env.core_hooks.push_back([&] {
    if (push_at && env.core_cycle == push_at) env.src.queue.push_back(stray);
    if (env.top->irq_frame && !irq_frame && record_due && !published) published = env.core_cycle;
    if (env.top->err_minor && !minor && !minor_rise) minor_rise = env.core_cycle;
    irq_frame = env.top->irq_frame;
    minor = env.top->err_minor;
  });
  auto next_frame = [&] {
    record_due = published = minor_rise = push_at = 0;
    env.apb.write(PRS_IRQ_STATUS, PRS_IRQ_FRAME);
    env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR);
    env.run_core(8);
    frame = b.next_frame;
  };

  // reference frame, then a stray beat alone to measure its time to err_minor
  next_frame();
  b.push_good(0, setup, scene, "reference frame");
  env.check(b.wait_frames(200000), "reference frame recorded");
  env.run_core(100);
  const int64_t window = int64_t(published) - int64_t(record_due);
  push_at = env.core_cycle + 10;
  env.run_until([&] { return minor_rise != 0; }, 2000);
  const int64_t to_log = int64_t(minor_rise) - int64_t(push_at);
  uint32_t minor_last = b.reg(PRS_ERR_LAST_MINOR);
  env.check(minor_rise && (minor_last & PRS_ERR_REASON_MASK) == PRS_RSN_CHIRP_COUNT &&
                (minor_last >> PRS_ERR_FRAME_SHIFT) == frame,
            "stray beat after the reference frame logs CHIRP_COUNT of frame " + std::to_string(frame) + " (" +
                hex(minor_last) + ")");
  env.check(published && window > 0, "reference frame published after its frame record response");
  if (env.failures) {
    env.core_hooks[hook] = [] {};
    env.axi.write_due = nullptr;
    return;
  }
  std::printf("  reference: irq_frame %lld cycles after the frame record response, stray beat logged %lld cycles "
              "after it is queued\n",
              (long long)window, (long long)to_log);

  std::vector<int> positions;
  unsigned good = 0;
  const std::vector<int64_t> offsets = sweep_offsets(window, {-4, 1, window / 2, window + 4});
  for (int64_t offset : offsets) {
    next_frame();
    const std::string label =
        "CHIRP_COUNT logged " + std::to_string(offset) + " cycles after the frame record response";
    b.push_good(0, setup, scene, label);
    env.run_until([&] { return record_due != 0; }, 200000);
    // the log shows three cycles after its report, and err_minor rises with it
    push_at = std::max<int64_t>(int64_t(record_due) + offset + 3 - to_log, int64_t(env.core_cycle) + 1);
    const uint32_t done_before = b.reg(PRS_FRAMES_DONE);
    env.check(b.wait_frames(200000), label + ": frame recorded");
    env.run_until([&] { return minor_rise != 0; }, 2000);
    env.run_core(20);
    const int64_t relative = int64_t(minor_rise) - 3 - int64_t(record_due);
    positions.push_back(position(relative, window));
    const uint32_t done = b.reg(PRS_FRAMES_DONE) - done_before;
    good += done;
    std::printf("  offset %lld: report %+lld cycles from the frame record response, irq_frame at %+lld\n",
                (long long)offset, (long long)relative, (long long)(int64_t(published) - int64_t(record_due)));
    minor_last = b.reg(PRS_ERR_LAST_MINOR);
    env.check(minor_rise && (minor_last & PRS_ERR_REASON_MASK) == PRS_RSN_CHIRP_COUNT &&
                  (minor_last >> PRS_ERR_FRAME_SHIFT) == frame,
              label + ": ERR_LAST_MINOR CHIRP_COUNT of frame " + std::to_string(frame) + " (" + hex(minor_last) + ")");
  }
  env.core_hooks[hook] = [] {};
  env.axi.write_due = nullptr;
  std::printf("  %zu offsets: %u published good\n", offsets.size(), good);
  check_crossing(env, positions, "stray beat");
  b.check_reg(PRS_FRAMES_DONE, unsigned(offsets.size()) + 1, "FRAMES_DONE");
  b.check_reg(PRS_FRAMES_ABORTED, 0, "FRAMES_ABORTED");
}

}  // namespace

CaseRegistration late_close_doppler_registration(
    "late_close_doppler", [](Bench &b) { late_close_case(b, Late::DopplerWrite); }, Layout(), 1500000);
CaseRegistration late_close_gather_registration(
    "late_close_gather", [](Bench &b) { late_close_case(b, Late::Gather); }, Layout(), 1500000);
CaseRegistration late_close_ring_registration(
    "late_close_ring", [](Bench &b) { late_close_case(b, Late::Ring); }, Layout(), 1500000);
CaseRegistration close_stray_beat_registration("close_stray_beat", close_stray_beat_case, Layout(), 1500000);

}  // namespace prs_tb
