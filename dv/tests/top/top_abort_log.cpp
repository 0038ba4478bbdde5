#include <algorithm>

#include "top_abort_matrix.h"

namespace prs_tb {

const char *traffic_name(Traffic kind) {
  switch (kind) {
    case Traffic::Capture: return "cube write";
    case Traffic::DopplerRead: return "Doppler read";
    case Traffic::DopplerWrite: return "Doppler write";
    case Traffic::Gather: return "gather read";
    case Traffic::Steer: return "steering read";
    case Traffic::Commit: return "commit steering read";
    case Traffic::Ring: return "ring write";
    default: return "other";
  }
}

PortLog::PortLog(Bench &b, const prs::Profile &p) : bench(b), geometry(p) {
  Env &env = b.env;
  env.axi.on_write_addr = [this](uint64_t addr, unsigned beats, uint32_t user) { record_write(addr, beats, user); };
  env.axi.on_write_resp = [this, &env](uint64_t addr, unsigned, uint32_t user, uint8_t resp) {
    for (PortBurst &burst : bursts[uint16_t(user)])
      if (burst.write && !burst.answered && burst.addr == addr) {
        burst.answered = env.core_cycle;
        burst.resp = resp;
        break;
      }
  };
  env.axi.write_due = [this, &env](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t {
    if (fault.delay && fault.cycle && addr == fault.addr && uint16_t(user) == fault.tag) {
      const uint64_t due = env.core_cycle + fault.delay;
      fault.delay = 0;
      return due;
    }
    return held(addr, user, true);
  };
  env.axi.read_due = [this](uint64_t addr, unsigned, uint32_t user, uint64_t) -> uint64_t { return held(addr, user, false); };
  env.src.on_accept = [this](const Beat &beat) {
    if (beat.user & TUSER_FRAME_START) frame_starts++;
  };
  hook_ = env.core_hooks.size();
  env.core_hooks.push_back([this] { on_cycle(); });
}

PortLog::~PortLog() {
  Env &env = bench.env;
  env.axi.on_write_addr = nullptr;
  env.axi.on_write_resp = nullptr;
  env.axi.write_due = nullptr;
  env.axi.read_due = nullptr;
  env.src.on_accept = nullptr;
  env.core_hooks[hook_] = [] {};
  if (placed_) env.axi.errors.clear();
}

Traffic PortLog::classify(uint64_t addr, bool write) const {
  const Layout &l = bench.host.layout;
  if (addr >= l.ring_base && addr < l.ring_base + uint64_t(l.ring_size) * 32) return write ? Traffic::Ring : Traffic::Other;
  for (int h = 0; h < 2; ++h) {
    if (addr < l.half[h] || addr >= l.half[h] + l.half_size) continue;
    const uint64_t offset = addr - l.half[h];
    if (offset < geometry.rd_base) return write ? Traffic::Capture : Traffic::DopplerRead;
    return write ? Traffic::DopplerWrite : Traffic::Gather;
  }
  for (unsigned s = 0; s < 4; ++s)
    if (!write && addr >= l.steer(s) && addr < l.steer(s) + 0x100000ull)
      return int(s) == commit_slot ? Traffic::Commit : Traffic::Steer;
  return Traffic::Other;
}

unsigned PortLog::count(uint16_t frame, Traffic kind) const {
  auto it = bursts.find(frame);
  unsigned n = 0;
  if (it != bursts.end())
    for (const PortBurst &burst : it->second) n += burst.kind == kind;
  return n;
}

uint64_t PortLog::first(uint16_t frame, Traffic kind) const {
  auto it = bursts.find(frame);
  if (it != bursts.end())
    for (const PortBurst &burst : it->second)
      if (burst.kind == kind) return burst.issued;
  return 0;
}

unsigned PortLog::in_flight(uint16_t frame) const {
  auto it = bursts.find(frame);
  unsigned n = 0;
  if (it != bursts.end())
    for (const PortBurst &burst : it->second) n += !burst.answered;
  return n;
}

uint64_t PortLog::capture_end(uint16_t frame) const {
  uint64_t last = 0;
  auto it = bursts.find(frame);
  if (it != bursts.end())
    for (const PortBurst &burst : it->second)
      if (burst.kind == Traffic::Capture) last = std::max(last, burst.answered);
  return last;
}

void PortLog::place(uint16_t frame, Traffic kind, unsigned nth, uint8_t resp, uint64_t delay) {
  fault = Fault();
  fault.armed = true;
  fault.frame = frame;
  fault.kind = kind;
  fault.nth = nth;
  fault.resp = resp;
  fault.delay = delay;
}

void PortLog::hold_from_first(uint16_t frame, Traffic kind, uint64_t length) {
  hold = Hold();
  hold.on = true;
  hold.frame = frame;
  hold.kind = kind;
  hold.length = length;
}

void PortLog::clear_errors() {
  Env &env = bench.env;
  env.apb.write(PRS_ERR_CLEAR, PRS_ERR_CLEAR_MINOR | PRS_ERR_CLEAR_MAJOR);
  env.run_core(4);
  major_rise = minor_rise = 0;
  major_ = env.top->err_major;
  minor_ = env.top->err_minor;
}

void PortLog::record_write(uint64_t addr, unsigned beats, uint32_t user) {
  PortBurst burst;
  burst.addr = addr;
  burst.beats = beats;
  burst.write = true;
  burst.kind = classify(addr, true);
  burst.issued = bench.env.core_cycle;
  bursts[uint16_t(user)].push_back(burst);
}

uint64_t PortLog::held(uint64_t addr, uint32_t user, bool write) {
  if (!hold.on || uint16_t(user) != hold.frame || classify(addr, write) != hold.kind) return 0;
  const uint64_t now = bench.env.core_cycle;
  if (!hold.until) hold.until = (hold.after_capture ? capture_end(hold.frame) : now) + hold.length;
  return now < hold.until ? hold.until : 0;
}

// The hook runs after the memory model has driven its ready signals, so a valid address seen here
// is taken on the next edge, where the model looks up the error ranges.
void PortLog::on_cycle() {
  Env &env = bench.env;
  Vprs_top *top = env.top;
  if (placed_) {
    env.axi.errors.clear();
    placed_ = false;
  }
  auto offer = [&](uint64_t addr, unsigned beats, uint32_t user, bool write) {
    if (!fault.armed || classify(addr, write) != fault.kind) return;
    if (!fault.any_frame && uint16_t(user) != fault.frame) return;
    if (fault.frame_record) {
      // the frame record is reserved ahead of the detection records and written after them
      const Layout &l = bench.host.layout;
      if (!fault.record_addr) {
        const uint64_t index = (addr - l.ring_base) / 32;
        fault.record_addr = l.ring_base + 32ull * ((index + l.ring_size - 1) % l.ring_size);
        return;
      }
      if (addr != fault.record_addr) return;
    } else if (++fault.seen < fault.nth) {
      return;
    }
    env.axi.errors.push_back(ErrorRange{addr, 32ull * beats, !write, write, fault.resp});
    placed_ = true;
    fault.armed = false;
    fault.cycle = env.core_cycle + 1;
    fault.addr = addr;
    fault.tag = uint16_t(user);
  };
  if (top->m_axi_bvalid && top->m_axi_bready) {
    auto it = other_by_id_.find(top->m_axi_bid);
    if (it != other_by_id_.end()) {
      other_writes--;
      other_by_id_.erase(it);
    }
  }
  if (top->m_axi_awvalid && top->m_axi_awready) {
    offer(top->m_axi_awaddr, top->m_axi_awlen + 1u, top->m_axi_awuser, true);
    if (classify(top->m_axi_awaddr, true) != Traffic::Capture) {
      other_by_id_[top->m_axi_awid] = true;
      if (++other_writes > other_writes_peak) {
        other_writes_peak = other_writes;
        other_writes_peak_cycle = env.core_cycle + 1;
      }
    }
  }
  if (top->m_axi_arvalid && top->m_axi_arready) {
    offer(top->m_axi_araddr, top->m_axi_arlen + 1u, top->m_axi_aruser, false);
    PortBurst burst;
    burst.addr = top->m_axi_araddr;
    burst.beats = top->m_axi_arlen + 1u;
    burst.kind = classify(burst.addr, false);
    burst.issued = env.core_cycle + 1;
    burst.id = top->m_axi_arid;
    const uint16_t frame = uint16_t(top->m_axi_aruser);
    bursts[frame].push_back(burst);
    reads_by_id_[burst.id] = {frame, bursts[frame].size() - 1};
  }
  if (top->m_axi_rvalid && top->m_axi_rready && top->m_axi_rlast) {
    auto it = reads_by_id_.find(top->m_axi_rid);
    if (it != reads_by_id_.end()) {
      PortBurst &burst = bursts[it->second.first][it->second.second];
      burst.answered = env.core_cycle + 1;
      burst.resp = top->m_axi_rresp;
      reads_by_id_.erase(it);
    }
  }
  if (env.src.ready_drops != ready_low_cycles) {
    if (!ready_low_cycles) {
      ready_low_first = env.core_cycle;
      ready_low_frame = int(frame_starts) - 1;
    }
    ready_low_cycles = env.src.ready_drops;
  }
  if (top->err_major && !major_ && !major_rise) major_rise = env.core_cycle;
  if (top->err_minor && !minor_ && !minor_rise) minor_rise = env.core_cycle;
  major_ = top->err_major;
  minor_ = top->err_minor;
}

}  // namespace prs_tb
