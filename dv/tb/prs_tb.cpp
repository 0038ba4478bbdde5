#include "prs_tb.h"

#include "Vprs_top___024root.h"
#include "prs_coverage.h"
#include "prs_regs.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <unistd.h>

namespace prs_tb {

// memory

uint8_t Memory::read8(uint64_t addr) const {
  auto it = pages_.find(addr >> 12);
  if (it == pages_.end()) return 0;
  return it->second[addr & 0xFFF];
}

void Memory::write8(uint64_t addr, uint8_t value) {
  auto& page = pages_[addr >> 12];
  if (page.empty()) page.assign(4096, 0);
  page[addr & 0xFFF] = value;
}

uint32_t Memory::read32(uint64_t addr) const {
  uint32_t v = 0;
  for (int b = 3; b >= 0; --b) v = (v << 8) | read8(addr + b);
  return v;
}

void Memory::write32(uint64_t addr, uint32_t value) {
  for (int b = 0; b < 4; ++b) write8(addr + b, uint8_t(value >> (8 * b)));
}

void Memory::read_beat(uint64_t addr, uint32_t out[8]) const {
  for (int w = 0; w < 8; ++w) out[w] = read32(addr + 4 * w);
}

void Memory::write_beat(uint64_t addr, const uint32_t in[8], uint32_t strb) {
  for (int b = 0; b < 32; ++b) {
    if ((strb >> b) & 1) write8(addr + b, uint8_t(in[b / 4] >> (8 * (b % 4))));
  }
}

void Memory::fill(uint64_t addr, uint64_t bytes, uint8_t value) {
  for (uint64_t a = 0; a < bytes; ++a) write8(addr + a, value);
}

// axi memory model

bool AxiMemory::chance(double p) {
  if (p <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
}

void AxiMemory::protocol_error(const std::string& what) {
  stats.protocol_errors++;
  if (stats.protocol_errors <= 10) std::printf("axi protocol error: %s\n", what.c_str());
}

void AxiMemory::reset() {
  strobes.reset_registers();
  aw_pending_.clear();
  w_queue_.clear();
  b_pending_.clear();
  r_pending_.clear();
  read_ids_.clear();
  write_ids_.clear();
  r_current_ = -1;
  awready_ = wready_ = arready_ = false;
  bvalid_ = rvalid_ = false;
}

bool AxiMemory::repin_write(uint64_t addr, uint64_t due) {
  for (Burst& b : b_pending_)
    if (b.pinned && b.addr == addr) {
      b.due = due;
      return true;
    }
  return false;
}

unsigned AxiMemory::writes_held() const {
  unsigned count = 0;
  for (const Burst& b : b_pending_) count += b.held;
  return count;
}

unsigned AxiMemory::release_writes() {
  unsigned count = 0;
  for (Burst& b : aw_pending_) b.held = false;
  for (Burst& b : b_pending_)
    if (b.held) {
      b.held = false;
      b.pinned = true;
      b.due = 0;
      count++;
    }
  return count;
}

unsigned AxiMemory::reads_outstanding() const { return unsigned(read_ids_.size()); }
unsigned AxiMemory::writes_outstanding() const { return unsigned(write_ids_.size()); }

uint8_t AxiMemory::error_for(uint64_t addr, unsigned beats, bool write) const {
  for (const auto& e : errors) {
    if ((write && !e.on_write) || (!write && !e.on_read)) continue;
    if (addr < e.base + e.bytes && addr + 32ull * beats > e.base) return e.resp;
  }
  return 0;
}

static uint32_t wide_word(const VlWide<8>& w, int i) { return w[i]; }

void AxiMemory::sample(Vprs_top* top, uint64_t cycle) {
  // write address
  if (top->m_axi_awvalid && awready_) {
    Burst b;
    b.id = top->m_axi_awid;
    b.addr = top->m_axi_awaddr;
    b.len = top->m_axi_awlen;
    b.user = top->m_axi_awuser;
    if (top->m_axi_awsize != 5 || top->m_axi_awburst != 1) protocol_error("write burst not INCR of 32-byte beats");
    if (b.len > 15) protocol_error("write burst longer than 16 beats");
    if ((b.addr & 0xFFF) + 32ull * (b.len + 1) > 4096) protocol_error("write burst crosses 4 KB");
    if (b.addr & 31) protocol_error("unaligned write address");
    if (write_ids_.count(b.id)) protocol_error("write ID reused while outstanding");
    write_ids_[b.id] = true;
    stats.max_writes_out = std::max(stats.max_writes_out, unsigned(write_ids_.size()));
    b.resp = error_for(b.addr, b.len + 1, true);
    if (write_error) {
      const uint8_t resp = write_error(b.addr, b.len + 1, b.user);
      if (resp) b.resp = resp;
    }
    if (hold_write && hold_write(b.addr, b.len + 1, b.user)) {
      b.held = true;
      if (!b.resp) b.resp = hold_resp;
    }
    if (on_write_addr) on_write_addr(b.addr, b.len + 1, b.user);
    aw_pending_.push_back(b);
    stats.write_bursts++;
  }
  // write data, in address order; AXI4 lets data run ahead of its address
  if (top->m_axi_wvalid && wready_) {
    WBeat w;
    for (int k = 0; k < 8; ++k) w.data[k] = wide_word(top->m_axi_wdata, k);
    w.strb = top->m_axi_wstrb;
    w.last = top->m_axi_wlast;
    w_queue_.push_back(w);
    stats.write_beats++;
  }
  while (!w_queue_.empty() && !aw_pending_.empty()) {
    Burst& b = aw_pending_.front();
    WBeat& w = w_queue_.front();
    std::string expected;
    if (!strobes.legal(b.addr, b.len + 1, b.user, b.beat, w.strb, expected)) {
      stats.strobe_errors++;
      if (stats.strobe_errors <= 10)
        std::printf("axi strobe error @%llu: beat %u of %u at %#llx, AxUSER %#x: WSTRB %#010x, expected %s\n",
                    (unsigned long long)cycle, b.beat, b.len + 1, (unsigned long long)(b.addr + 32ull * b.beat), b.user,
                    w.strb, expected.c_str());
    }
    if (!b.resp) mem_.write_beat(b.addr + 32ull * b.beat, w.data, w.strb);
    bool last = b.beat == b.len;
    if (w.last != last) protocol_error("WLAST does not match AWLEN");
    b.beat++;
    w_queue_.pop_front();
    if (last) {
      std::uniform_int_distribution<unsigned> lat(cfg.min_latency, cfg.max_latency);
      b.due = cycle + lat(rng_);
      if (write_due) {
        const uint64_t due = write_due(b.addr, b.len + 1, b.user, b.due);
        if (due) {
          b.due = due;
          b.pinned = true;
        }
      }
      if (on_write) on_write(b.addr, b.len + 1, b.user);
      b_pending_.push_back(b);
      aw_pending_.pop_front();
    }
  }
  // write response
  if (bvalid_ && top->m_axi_bready) {
    if (on_write_resp) on_write_resp(b_out_.addr, b_out_.len + 1, b_out_.user, b_out_.resp);
    write_ids_.erase(b_out_.id);
    bvalid_ = false;
  }
  // read address
  if (top->m_axi_arvalid && arready_) {
    Burst b;
    b.id = top->m_axi_arid;
    b.addr = top->m_axi_araddr;
    b.len = top->m_axi_arlen;
    b.user = top->m_axi_aruser;
    if (top->m_axi_arsize != 5 || top->m_axi_arburst != 1) protocol_error("read burst not INCR of 32-byte beats");
    if (b.len > 15) protocol_error("read burst longer than 16 beats");
    if ((b.addr & 0xFFF) + 32ull * (b.len + 1) > 4096) protocol_error("read burst crosses 4 KB");
    if (b.addr & 31) protocol_error("unaligned read address");
    if (read_ids_.count(b.id)) protocol_error("read ID reused while outstanding");
    read_ids_[b.id] = true;
    stats.max_reads_out = std::max(stats.max_reads_out, unsigned(read_ids_.size()));
    std::uniform_int_distribution<unsigned> lat(cfg.min_latency, cfg.max_latency);
    b.due = cycle + lat(rng_);
    if (read_due) {
      const uint64_t due = read_due(b.addr, b.len + 1, b.user, b.due);
      if (due) b.due = due;
    }
    b.resp = error_for(b.addr, b.len + 1, false);
    if (on_read_addr) on_read_addr(b.addr, b.len + 1, b.user);
    r_pending_.push_back(b);
    stats.read_bursts++;
  }
  // read data
  if (rvalid_ && top->m_axi_rready) {
    rvalid_ = false;
    stats.read_beats++;
    Burst& b = r_pending_[r_current_];
    b.beat++;
    if (r_last_) {
      read_ids_.erase(b.id);
      r_pending_.erase(r_pending_.begin() + r_current_);
      r_current_ = -1;
    }
  }
}

void AxiMemory::drive(Vprs_top* top, uint64_t cycle) {
  const bool hold = cycle >= cfg.hold_from && cycle < cfg.hold_until;
  awready_ = !hold && !chance(cfg.ready_stall);
  wready_ = !hold && !chance(cfg.ready_stall);
  arready_ = !chance(cfg.ready_stall);

  // a response stays valid until it is taken
  const bool resp_hold = cycle < cfg.resp_hold_until;
  int pinned = -1;
  for (size_t k = 0; k < b_pending_.size() && pinned < 0; ++k)
    if (b_pending_[k].pinned && !b_pending_[k].held && b_pending_[k].due <= cycle) pinned = int(k);
  if (!bvalid_ && !resp_hold && pinned >= 0) {
    b_out_ = b_pending_[pinned];
    b_pending_.erase(b_pending_.begin() + pinned);
    bvalid_ = true;
  }
  if (!bvalid_ && !resp_hold && !chance(cfg.valid_stall)) {
    std::vector<size_t> due;
    for (size_t k = 0; k < b_pending_.size(); ++k)
      if (b_pending_[k].due <= cycle && !b_pending_[k].pinned && !b_pending_[k].held) due.push_back(k);
    if (!due.empty()) {
      size_t pick = cfg.reorder ? due[std::uniform_int_distribution<size_t>(0, due.size() - 1)(rng_)] : due[0];
      b_out_ = b_pending_[pick];
      b_pending_.erase(b_pending_.begin() + pick);
      bvalid_ = true;
    }
  }
  if (!rvalid_ && !resp_hold && !chance(cfg.valid_stall)) {
    int pick = -1;
    if (r_current_ >= 0 && !cfg.interleave) {
      pick = r_current_;
    } else {
      std::vector<int> due;
      for (size_t k = 0; k < r_pending_.size(); ++k)
        if (r_pending_[k].due <= cycle) due.push_back(int(k));
      if (!due.empty()) {
        if (r_current_ >= 0 && !cfg.reorder) {
          pick = r_current_;
        } else {
          pick = cfg.reorder ? due[std::uniform_int_distribution<size_t>(0, due.size() - 1)(rng_)] : due[0];
        }
      }
    }
    if (pick >= 0) {
      r_current_ = pick;
      Burst& b = r_pending_[pick];
      mem_.read_beat(b.addr + 32ull * b.beat, r_data_);
      r_last_ = b.beat == b.len;
      r_resp_ = b.resp;
      rvalid_ = true;
    }
  }

  top->m_axi_awready = awready_;
  top->m_axi_wready = wready_;
  top->m_axi_arready = arready_;
  top->m_axi_bvalid = bvalid_;
  top->m_axi_bid = b_out_.id;
  top->m_axi_bresp = b_out_.resp;
  top->m_axi_rvalid = rvalid_;
  if (rvalid_) {
    top->m_axi_rid = r_pending_[r_current_].id;
    for (int w = 0; w < 8; ++w) top->m_axi_rdata[w] = r_data_[w];
    top->m_axi_rlast = r_last_;
    top->m_axi_rresp = r_resp_;
  } else {
    top->m_axi_rlast = 0;
  }
}

// stream source

void AxisSource::sample(Vprs_top* top) {
  if (top->s_axis_tready) seen_ready_ = true;
  if (check_ready && seen_ready_ && !top->s_axis_tready) ready_drops++;
  if (valid_ && top->s_axis_tready) {
    if (on_accept) on_accept(queue.front());
    queue.pop_front();
    accepted++;
    valid_ = false;
  }
}

void AxisSource::drive(Vprs_top* top, std::mt19937_64& rng) {
  if (!valid_ && !queue.empty()) {
    valid_ = !(gap > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(rng) < gap);
  }
  top->s_axis_tvalid = valid_;
  if (valid_) {
    const Beat& b = queue.front();
    for (int w = 0; w < 8; ++w) top->s_axis_tdata[w] = b.data[w];
    top->s_axis_tuser = b.user;
  }
}

std::vector<Beat> frame_beats(const FrameSamples& f) {
  std::vector<Beat> beats;
  beats.reserve(size_t(f.chirps) * f.instants * 2);
  for (unsigned c = 0; c < f.chirps; ++c) {
    for (unsigned n = 0; n < f.instants; ++n) {
      for (unsigned g = 0; g < 2; ++g) {
        Beat b;
        for (unsigned k = 0; k < 8; ++k) {
          unsigned rx = 8 * g + k;
          b.data[k] = (uint32_t(uint16_t(f.sq(c, rx, n))) << 16) | uint16_t(f.si(c, rx, n));
        }
        uint8_t user = 0;
        if (g == 0 && n == 0) user |= TUSER_CHIRP_START;
        if (g == 0 && n == 0 && c == 0) user |= TUSER_FRAME_START;
        if (g == 1 && n + 1 == f.instants) user |= TUSER_CHIRP_END;
        if (g == 1) user |= TUSER_GROUP;
        b.user = user;
        beats.push_back(b);
      }
    }
  }
  return beats;
}

void push_beats(AxisSource& src, const std::vector<Beat>& beats) {
  for (const Beat& b : beats) src.queue.push_back(b);
}

void push_frame(AxisSource& src, const FrameSamples& f) { push_beats(src, frame_beats(f)); }

// apb host

bool ApbHost::write(uint32_t addr, uint32_t data) {
  Vprs_top* t = env_.top;
  t->apb_psel = 1;
  t->apb_penable = 0;
  t->apb_pwrite = 1;
  t->apb_paddr = addr;
  t->apb_pwdata = data;
  t->apb_pstrb = strobe;
  t->apb_pprot = 0;
  env_.step_core();
  t->apb_penable = 1;
  t->eval();
  unsigned waited = 0;
  while (!t->apb_pready) {
    env_.step_core();
    if (++waited > max_wait) {
      env_.check(false, "apb write wait limit");
      break;
    }
  }
  last_wait = waited;
  bool err = t->apb_pslverr;
  if (!err) env_.axi.strobes.apb_write(addr, data);
  env_.step_core();
  t->apb_psel = 0;
  t->apb_penable = 0;
  t->apb_pwrite = 0;
  t->eval();

  // shadow mirror
  const uint32_t word_addr = addr & ~3u;
  if (word_addr == PRS_ECC_INJECT && (data & PRS_ECC_ARM)) shadow_tracked = false;
  if (word_addr >= PRS_SHADOW_BASE && word_addr < PRS_SHADOW(4, 0)) {
    const size_t index = (word_addr - PRS_SHADOW_BASE) >> 2;
    shadow_held[index] = (!err && strobe == 0xF) ? int64_t(data) : -1;
  }
  return err;
}

bool ApbHost::read(uint32_t addr, uint32_t& data) {
  Vprs_top* t = env_.top;
  t->apb_psel = 1;
  t->apb_penable = 0;
  t->apb_pwrite = 0;
  t->apb_paddr = addr;
  t->apb_pstrb = 0;
  t->apb_pprot = 0;
  env_.step_core();
  t->apb_penable = 1;
  t->eval();
  unsigned waited = 0;
  while (!t->apb_pready) {
    env_.step_core();
    if (++waited > max_wait) {
      env_.check(false, "apb read wait limit");
      break;
    }
  }
  last_wait = waited;
  data = t->apb_prdata;
  bool err = t->apb_pslverr;
  env_.step_core();
  t->apb_psel = 0;
  t->apb_penable = 0;
  t->eval();
  return err;
}

uint32_t ApbHost::read(uint32_t addr) {
  uint32_t v = 0;
  read(addr, v);
  return v;
}

// environment

Env::Env(uint64_t seed, int argc, char** argv)
    : ctx(new VerilatedContext), rng(seed), axi(mem, rng), apb(*this) {
  failure_note = "seed " + std::to_string(seed);
  std::vector<const char*> args;
  args.push_back("prs_tb");
  std::string reset_arg = "+verilator+rand+reset+2";
  std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
  args.push_back(reset_arg.c_str());
  args.push_back(seed_arg.c_str());
  for (int k = 1; k < argc; ++k) args.push_back(argv[k]);
  ctx->commandArgs(int(args.size()), args.data());
  ctx->assertOn(true);
  // an assertion ends the run through gotFinish so that the case can print its result line
  ctx->fatalOnError(false);
  top = new Vprs_top(ctx.get());
  top->core_clk = 0;
  top->ing_clk = 0;

  // The reset synchronizer outputs start high. One whose random initial value is low would pass no edge to the
  // flops behind it, and the simulator would leave them at their initial values up to the first clock edge,
  // where silicon holds them in reset from power-up.
  auto* root = top->rootp;
  root->prs_top__DOT__u_core_rst_sync__DOT__u_sync__DOT__stage2_q = 1;
  root->prs_top__DOT__u_ing_rst_sync__DOT__u_sync__DOT__stage2_q = 1;
  // A gate model of prs_ingress has no such register. Its flops take the reset at the first ing_clk edge.
#ifndef PRS_GATE_INGRESS
  root->prs_top__DOT__u_ingress__DOT__u_ing_rst_sync__DOT__u_sync__DOT__stage2_q = 1;
#endif

  // both resets fall before the first clock edge
  top->core_rst_n = 1;
  top->ing_rst_n = 1;
  top->eval();
  top->core_rst_n = 0;
  top->ing_rst_n = 0;
  top->s_axis_tvalid = 0;
  top->apb_psel = 0;
  top->apb_penable = 0;
  top->m_axi_awready = 0;
  top->m_axi_wready = 0;
  top->m_axi_arready = 0;
  top->m_axi_bvalid = 0;
  top->m_axi_rvalid = 0;
  top->eval();
}

Env::~Env() {
  if (!finalized_) top->final();
  write_coverage(ctx.get());
  delete top;
}

std::string Env::finalize() {
  if (finalized_) return "";
  finalized_ = true;
  std::fflush(stdout);
  char path[] = "/tmp/prs_final_XXXXXX";
  int fd = mkstemp(path);
  if (fd < 0) {
    top->final();
    return "";
  }
  int saved = dup(1);
  dup2(fd, 1);
  top->final();
  std::fflush(stdout);
  dup2(saved, 1);
  close(saved);
  std::string text;
  char buffer[4096];
  lseek(fd, 0, SEEK_SET);
  ssize_t n;
  while ((n = ::read(fd, buffer, sizeof buffer)) > 0) text.append(buffer, size_t(n));
  close(fd);
  unlink(path);
  std::fputs(text.c_str(), stdout);
  return text;
}

void Env::core_reset(bool assert_reset) {
  top->core_rst_n = assert_reset ? 0 : 1;
  if (assert_reset) {
    axi.reset();
    src.reset_seen();
  }
  top->eval();
}

void Env::ing_reset(bool assert_reset) {
  top->ing_rst_n = assert_reset ? 0 : 1;
  if (assert_reset) src.reset_seen();
  top->eval();
}

void Env::reset_all(unsigned cycles) {
  core_reset(true);
  ing_reset(true);
  run_core(cycles);
  core_reset(false);
  ing_reset(false);
  run_core(4);
}

void Env::half_step() {
  if (next_core_ps_ <= next_ing_ps_) {
    time_ps = next_core_ps_;
    ctx->time(time_ps);
    next_core_ps_ += CORE_PERIOD_PS / 2;
    if (!core_level_) {
      axi.sample(top, core_cycle);
      top->core_clk = 1;
      top->eval();
      core_level_ = true;
      core_cycle++;
      axi.drive(top, core_cycle);
      for (auto& hook : core_hooks) hook();
      top->eval();
    } else {
      top->core_clk = 0;
      top->eval();
      core_level_ = false;
    }
  } else {
    time_ps = next_ing_ps_;
    ctx->time(time_ps);
    next_ing_ps_ += ING_PERIOD_PS / 2;
    if (!ing_level_) {
      for (auto& hook : ing_hooks) hook();
      src.sample(top);
      top->ing_clk = 1;
      top->eval();
      ing_level_ = true;
      ing_cycle++;
      src.drive(top, rng);
      top->eval();
    } else {
      top->ing_clk = 0;
      top->eval();
      ing_level_ = false;
    }
  }
  if (ctx->gotFinish()) {
    std::printf("FAIL simulation stopped by $finish or an assertion at core cycle %llu %s\n",
                (unsigned long long)core_cycle, failure_note.c_str());
    failures++;
    std::printf("%u passed, %u failed\n", checks - (failures - 1), failures);
    std::exit(1);
  }
}

void Env::step_core() {
  uint64_t start = core_cycle;
  while (core_cycle == start) half_step();
  if (core_cycle > watchdog_cycles) {
    std::printf("FAIL cycle watchdog: %llu core cycles %s\n", (unsigned long long)core_cycle, failure_note.c_str());
    failures++;
    std::printf("%u passed, %u failed\n", checks - (failures - 1), failures);
    std::exit(1);
  }
}

void Env::run_core(uint64_t cycles) {
  for (uint64_t k = 0; k < cycles; ++k) step_core();
}

bool Env::run_until(const std::function<bool()>& cond, uint64_t limit) {
  for (uint64_t k = 0; k < limit; ++k) {
    if (cond()) return true;
    step_core();
  }
  return cond();
}

void Env::run_to_ps(uint64_t ps) {
  while (std::min(next_core_ps_, next_ing_ps_) < ps) half_step();
  if (ps > time_ps) {
    time_ps = ps;
    ctx->time(time_ps);
  }
}

void Env::check(bool ok, const std::string& what) {
  checks++;
  if (!ok) {
    failures++;
    failed = true;
  }
  if (ok ? checks_printed < 2000 : failures <= 200) {
    const std::string note = ok || failure_note.empty() ? "" : " [" + failure_note + "]";
    std::printf("%s @%llu%s: %s\n", ok ? "ok  " : "FAIL", (unsigned long long)core_cycle, note.c_str(), what.c_str());
    if (ok) checks_printed++;
  }
}

int Env::finish(const std::string& name) {
  if (axi.stats.protocol_errors) check(false, "axi protocol errors: " + std::to_string(axi.stats.protocol_errors));
  if (axi.stats.strobe_errors)
    check(false, "W beats with WSTRB against the AXI4 master rule: " + std::to_string(axi.stats.strobe_errors));
  std::printf("%s: %llu core cycles, %llu ingress cycles\n", name.c_str(), (unsigned long long)core_cycle,
              (unsigned long long)ing_cycle);
  std::printf("%u passed, %u failed\n", checks - failures, failures ? failures : 0);
  return failures ? 1 : 0;
}

}  // namespace prs_tb
