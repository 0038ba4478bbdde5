#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vprs_axi_tb.h"
#include "../../tb/prs_coverage.h"

namespace {

constexpr int RD_PORTS = 4;
constexpr int WR_PORTS = 3;
constexpr int NUM_IDS = 16;
constexpr int WORDS = 8;
constexpr int ENTRIES = 8;
constexpr int PAGES = 256;
constexpr int ERR_PAGES = 4;
constexpr uint64_t BASE = 0x8300000000ull;
constexpr int RAM_AXI_WBUF = 17;
constexpr int SEV_MAJOR = 2;
constexpr int RSN_AXI_RESP = 13;
constexpr uint64_t WATCHDOG_CYCLES = 2000000;
constexpr uint64_t STALL_CYCLES = 6000;

using Beat = std::array<uint32_t, WORDS>;

struct Phase {
    const char* name;
    int cycles;
    double rd_rate;
    double wr_rate;
    int len_min;
    int len_max;
    double ar_stall;
    double aw_stall;
    double w_stall;
    double r_gap;
    double b_gap;
    double data_gap;
    int lat_min;
    int lat_max;
    double err_rate;
    int capture;  // 0 low, 1 high, 2 toggling
    int frames;
    bool random_cfg;
    int reserve;
    int dfft_limit;
    bool measure;
    int ecc;  // 0 none, 1 single-bit, 2 double-bit
    bool reset_mid;
    unsigned rd_mask;
    unsigned wr_mask;
    double partial = 0.2;  // share of single-beat writes with partial strobes
};

struct RdReq {
    int port;
    uint64_t addr;
    int len;
    int slot;
    int frame;
    uint16_t offset;
    int err;
    int page;
    uint32_t seen = 0;
    int delivered = 0;
    bool on_bus = false;
};

struct WrReq {
    int port;
    uint64_t addr;
    int len;
    int slot;
    int frame;
    int burst;
    int err;
    int page;
    std::vector<Beat> data;
    int last_byte = 31;  // every beat writes bytes 0 to last_byte
    bool accepted = false;
    int beats_offered = 0;

    uint32_t strobe() const { return last_byte == 31 ? 0xFFFFFFFFu : (1u << (last_byte + 1)) - 1; }
};

struct MemRd {
    int id;
    uint64_t addr;
    int len;
    int beat;
    uint64_t ready;
    int err;
};

struct MemAw {
    int id;
    uint64_t addr;
    int len;
    uint64_t uid;
};

struct MemW {
    Beat data;
    uint32_t strb;
    bool last;
};

struct MemB {
    int id;
    int resp;
    uint64_t ready;
    uint64_t uid;
};

struct PortCfg {
    int prio;
    int limit;
    int qos;
};

std::mt19937_64 rng;
uint64_t cycle = 0;
int checks = 0;
int failures = 0;

double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
int irand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return uniform() < p; }

void fail(const std::string& msg) {
    failures++;
    if (failures <= 30) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, msg.c_str());
}

void check(bool ok, const std::string& msg) {
    checks++;
    if (!ok) fail(msg);
}

uint32_t pattern(uint64_t beat_addr, int word) {
    uint64_t x = beat_addr * 0x9E3779B97F4A7C15ull + (uint64_t)word * 0xBF58476D1CE4E5B9ull;
    x ^= x >> 31;
    x *= 0x94D049BB133111EBull;
    x ^= x >> 29;
    return (uint32_t)x;
}

int page_err(int page) {
    if (page < PAGES) return 0;
    return (page - PAGES) < 2 ? 2 : 3;
}

uint64_t page_addr(int page) { return BASE + (uint64_t)page * 4096; }

std::string hex32(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%08X", value);
    return text;
}

class Bench {
public:
    explicit Bench(VerilatedContext* context) : top(new Vprs_axi_tb(context)) {}

    std::unique_ptr<Vprs_axi_tb> top;

    // settings
    PortCfg rd_cfg[RD_PORTS];
    PortCfg wr_cfg[WR_PORTS];
    int reserve = 8;
    int dfft_limit = 6;
    bool capture = false;
    uint64_t capture_since = 0;

    // memory content and page use
    std::unordered_map<uint64_t, Beat> memory;
    int page_reads[PAGES + ERR_PAGES] = {};
    int page_writes[PAGES + ERR_PAGES] = {};
    bool page_poisoned[PAGES + ERR_PAGES] = {};

    // requests
    uint64_t next_uid = 1;
    std::map<uint64_t, RdReq> reads;
    std::map<uint64_t, WrReq> writes;
    bool rd_offered[RD_PORTS] = {};
    uint64_t rd_offer_uid[RD_PORTS] = {};
    uint16_t rd_next_offset[RD_PORTS] = {};
    std::unordered_map<uint32_t, std::pair<uint64_t, int>> rd_beat_of[RD_PORTS];
    std::deque<uint64_t> wr_list[WR_PORTS];
    bool wdat_offered[WR_PORTS] = {};
    std::unordered_map<uint64_t, std::pair<uint64_t, int>> pending_wbeats;
    std::deque<uint64_t> rd_accepted;

    // memory model
    std::vector<MemRd> mem_reads;
    bool r_valid = false;
    int r_index = -1;
    std::deque<MemAw> mem_aws;
    std::deque<MemW> mem_ws;
    std::vector<MemB> mem_bs;
    bool b_valid = false;
    int b_index = -1;
    bool ar_ready = false;
    bool aw_ready = false;
    bool w_ready = false;
    std::deque<uint64_t> b_sent[WR_PORTS];
    std::set<int> held_frames;  // write responses of these frames are not returned

    // accounting
    std::map<int, int> frame_count;
    std::multiset<uint32_t> err_expected;
    int rd_held[RD_PORTS] = {};
    int wr_held[WR_PORTS] = {};
    int rd_held_max[RD_PORTS] = {};
    int wr_held_max[WR_PORTS] = {};
    uint64_t last_progress = 0;
    uint64_t r_beats = 0;
    uint64_t w_beats = 0;
    uint64_t reads_done = 0;
    uint64_t writes_done = 0;
    uint64_t err_pulses = 0;
    std::map<int, int> id_owner_rd;
    std::map<int, int> id_owner_wr;
    uint64_t last_answered[WR_PORTS] = {};
    uint64_t wr_reordered = 0;

    // ecc
    bool inj_arm = false;
    bool inj_double = false;
    int inj_port = 0;
    bool inj_seen = false;
    std::pair<uint64_t, int> p0_beat_prev{0, -1};
    std::pair<uint64_t, int> corrupt_beat{0, -1};
    uint64_t table_full_cycles = 0;
    uint64_t ecc_corr_events = 0;
    uint64_t ecc_uncorr_events = 0;
    uint64_t poison_responses = 0;
    uint64_t corrupt_landed = 0;
    int ecc_expect_slot = -1;
    int ecc_expect_frame = -1;
    bool in_reset = false;

    const Phase* ph = nullptr;
    int frame_base = 0xFFFC;

    static uint32_t tag_key(int slot, int frame) { return ((uint32_t)slot << 16) | (uint32_t)frame; }

    Beat mem_read(uint64_t addr) {
        uint64_t key = addr >> 5;
        auto it = memory.find(key);
        if (it != memory.end()) return it->second;
        Beat beat;
        for (int w = 0; w < WORDS; w++) beat[w] = pattern(key, w);
        return beat;
    }

    int limit_of(int limit) { return limit == 0 ? NUM_IDS : std::min(limit, NUM_IDS); }

    void default_cfg() {
        for (int p = 0; p < RD_PORTS; p++) rd_cfg[p] = {1, 16, 0};
        wr_cfg[0] = {3, 16, 0};
        wr_cfg[1] = {1, 16, 0};
        wr_cfg[2] = {2, 4, 0};
        for (int p = 0; p < RD_PORTS; p++) rd_cfg[p].qos = 1 + p;
        for (int p = 0; p < WR_PORTS; p++) wr_cfg[p].qos = 8 + p;
        reserve = 8;
        dfft_limit = 6;
    }

    void random_cfg() {
        for (int p = 0; p < RD_PORTS; p++) rd_cfg[p] = {irand(0, 3), irand(0, 17), irand(0, 15)};
        for (int p = 0; p < WR_PORTS; p++) wr_cfg[p] = {irand(0, 3), irand(0, 17), irand(0, 15)};
        // a limit of 1 or 2 somewhere keeps the limit logic busy
        rd_cfg[irand(0, RD_PORTS - 1)].limit = irand(1, 2);
        wr_cfg[irand(1, WR_PORTS - 1)].limit = irand(1, 3);
        reserve = irand(0, 16);
        dfft_limit = irand(0, 8);
    }

    // ---------------------------------------------------------------- requesters
    int pick_page(bool for_write) {
        for (int attempt = 0; attempt < 8; attempt++) {
            int page = (ph->err_rate > 0 && chance(ph->err_rate)) ? PAGES + irand(0, ERR_PAGES - 1)
                                                                   : irand(0, PAGES - 1);
            if (page_poisoned[page] || page_writes[page]) continue;
            if (for_write && page_reads[page]) continue;
            return page;
        }
        return -1;
    }

    int pick_frame() { return (frame_base + irand(0, ph->frames - 1)) & 0xFFFF; }

    void make_read(int port, int frame = -1) {
        int page = pick_page(false);
        if (page < 0) return;
        RdReq req;
        req.port = port;
        req.len = irand(ph->len_min, ph->len_max);
        int start = irand(0, 128 - (req.len + 1));
        req.addr = page_addr(page) + (uint64_t)start * 32;
        req.slot = irand(0, 3);
        req.frame = frame >= 0 ? frame : pick_frame();
        req.offset = rd_next_offset[port];
        rd_next_offset[port] = (uint16_t)(rd_next_offset[port] + req.len + 1);
        req.err = page_err(page);
        req.page = page;
        uint64_t uid = next_uid++;
        for (int b = 0; b <= req.len; b++) {
            uint16_t off = (uint16_t)(req.offset + b);
            if (rd_beat_of[port].count(off)) fail("testbench offset reuse");
            rd_beat_of[port][off] = {uid, b};
        }
        page_reads[page]++;
        reads[uid] = req;
        rd_offered[port] = true;
        rd_offer_uid[port] = uid;
    }

    void make_write(int port, int frame = -1) {
        int page = pick_page(true);
        if (page < 0) return;
        WrReq req;
        req.port = port;
        req.len = irand(ph->len_min, ph->len_max);
        int start = irand(0, 128 - (req.len + 1));
        req.addr = page_addr(page) + (uint64_t)start * 32;
        req.slot = irand(0, 3);
        req.frame = frame >= 0 ? frame : pick_frame();
        req.err = page_err(page);
        req.page = page;
        req.burst = irand(0, 255);
        uint64_t uid = next_uid++;
        for (int b = 0; b <= req.len; b++) {
            Beat beat;
            for (int w = 0; w < WORDS; w++) beat[w] = (uint32_t)rng();
            req.data.push_back(beat);
            pending_wbeats[(req.addr >> 5) + b] = {uid, b};
        }
        // partial strobes only in single-beat bursts, as in the exponent-table writes
        if (req.len == 0 && chance(ph->partial)) req.last_byte = irand(0, 30);
        page_writes[page]++;
        writes[uid] = req;
        wr_list[port].push_back(uid);
    }

    bool wr_request_waiting(int port, uint64_t* uid) {
        for (uint64_t u : wr_list[port]) {
            if (!writes[u].accepted) {
                *uid = u;
                return true;
            }
        }
        return false;
    }

    bool wr_data_waiting(int port, uint64_t* uid) {
        for (uint64_t u : wr_list[port]) {
            if (writes[u].beats_offered <= writes[u].len) {
                *uid = u;
                return true;
            }
        }
        return false;
    }

    // ---------------------------------------------------------------- drive
    void set_beat(VlWide<8>& dst, const Beat& src) {
        for (int w = 0; w < WORDS; w++) dst[w] = src[w];
    }

    Beat get_beat(const VlWide<8>& src) {
        Beat beat;
        for (int w = 0; w < WORDS; w++) beat[w] = src[w];
        return beat;
    }

    void drive() {
        Vprs_axi_tb& t = *top;
        bool generate = !draining && !in_reset;
        bool force = force_offer;
        force_offer = false;

        // read requesters
        unsigned rd_valid = 0;
        for (int p = 0; p < RD_PORTS; p++) {
            if (!rd_offered[p] && generate && (force || ((ph->rd_mask >> p & 1) && chance(ph->rd_rate)))) make_read(p);
            if (rd_offered[p]) {
                const RdReq& r = reads[rd_offer_uid[p]];
                rd_valid |= 1u << p;
                t.rd_addr[p] = r.addr;
                t.rd_len[p] = r.len;
                t.rd_slot[p] = r.slot;
                t.rd_frame[p] = r.frame;
                t.rd_offset[p] = r.offset;
            } else if (in_reset) {
                // junk offered during reset must not be taken
                rd_valid |= (unsigned)chance(0.5) << p;
                t.rd_addr[p] = BASE;
                t.rd_len[p] = 0;
                t.rd_frame[p] = 0;
            }
        }
        t.rd_valid = rd_valid;

        // write requesters, data may run ahead of its request
        unsigned wr_valid = 0;
        unsigned wdat_valid = 0;
        unsigned wdat_last = 0;
        for (int p = 0; p < WR_PORTS; p++) {
            uint64_t uid;
            if (generate && wr_list[p].size() < 12 && (force || ((ph->wr_mask >> p & 1) && chance(ph->wr_rate)))) {
                if (!wr_request_waiting(p, &uid)) make_write(p);
            }
            if (wr_request_waiting(p, &uid)) {
                const WrReq& w = writes[uid];
                wr_valid |= 1u << p;
                t.wr_addr[p] = w.addr;
                t.wr_len[p] = w.len;
                t.wr_slot[p] = w.slot;
                t.wr_frame[p] = w.frame;
                t.wr_burst[p] = w.burst;
                t.wr_last_byte[p] = w.last_byte;
            } else if (in_reset) {
                wr_valid |= (unsigned)chance(0.5) << p;
                t.wr_addr[p] = BASE;
                t.wr_len[p] = 0;
                t.wr_frame[p] = 0;
            }
            if (!wdat_offered[p] && wr_data_waiting(p, &uid) && !chance(ph->data_gap)) wdat_offered[p] = true;
            if (wdat_offered[p] && wr_data_waiting(p, &uid)) {
                const WrReq& w = writes[uid];
                int b = w.beats_offered;
                wdat_valid |= 1u << p;
                set_beat(t.wdat_data[p], w.data[b]);
                if (b == w.len) wdat_last |= 1u << p;
            } else {
                wdat_offered[p] = false;
            }
        }
        t.wr_valid = wr_valid;
        t.wdat_valid = wdat_valid;
        t.wdat_last = wdat_last;

        // settings
        for (int p = 0; p < RD_PORTS; p++) {
            t.rd_prio[p] = rd_cfg[p].prio;
            t.rd_limit[p] = rd_cfg[p].limit;
            t.rd_qos[p] = rd_cfg[p].qos;
        }
        for (int p = 0; p < WR_PORTS; p++) {
            t.wr_prio[p] = wr_cfg[p].prio;
            t.wr_limit[p] = wr_cfg[p].limit;
            t.wr_qos[p] = wr_cfg[p].qos;
        }
        t.cube_reserve = reserve;
        t.dfft_capture_limit = dfft_limit;
        t.capture = capture;
        t.inj_arm = inj_arm;
        t.inj_double = inj_double;
        t.inj_ram = RAM_AXI_WBUF;
        t.inj_inst = inj_port;

        // memory: address and data ready
        ar_ready = !chance(ph->ar_stall);
        aw_ready = !chance(ph->aw_stall);
        w_ready = !chance(ph->w_stall);
        t.m_axi_arready = ar_ready && !in_reset;
        t.m_axi_awready = aw_ready && !in_reset;
        t.m_axi_wready = w_ready && !in_reset;

        // memory: read data, any ready burst, so beats interleave across ids
        if (!r_valid && !in_reset && !chance(ph->r_gap)) {
            std::vector<int> ready;
            for (int i = 0; i < (int)mem_reads.size(); i++)
                if (mem_reads[i].ready <= cycle) ready.push_back(i);
            if (!ready.empty()) {
                r_index = ready[irand(0, (int)ready.size() - 1)];
                r_valid = true;
            }
        }
        t.m_axi_rvalid = r_valid;
        if (r_valid) {
            const MemRd& m = mem_reads[r_index];
            t.m_axi_rid = m.id;
            set_beat(t.m_axi_rdata, mem_read(m.addr + (uint64_t)m.beat * 32));
            t.m_axi_rresp = m.err;
            t.m_axi_rlast = m.beat == m.len;
        }

        // memory: write responses in any order
        if (!b_valid && !in_reset && !chance(ph->b_gap)) {
            std::vector<int> ready;
            for (int i = 0; i < (int)mem_bs.size(); i++) {
                auto w = writes.find(mem_bs[i].uid);
                if (w != writes.end() && held_frames.count(w->second.frame)) continue;
                if (mem_bs[i].ready <= cycle) ready.push_back(i);
            }
            if (!ready.empty()) {
                b_index = ready[irand(0, (int)ready.size() - 1)];
                b_valid = true;
            }
        }
        t.m_axi_bvalid = b_valid;
        if (b_valid) {
            t.m_axi_bid = mem_bs[b_index].id;
            t.m_axi_bresp = mem_bs[b_index].resp;
        }
    }

    // ---------------------------------------------------------------- observe outputs
    void observe() {
        Vprs_axi_tb& t = *top;
        if (in_reset) {
            check(t.rd_ready == 0 && t.wr_ready == 0, "request accepted during reset");
            return;
        }

        // read data to the requesters
        for (int p = 0; p < RD_PORTS; p++) {
            if (!(t.rdat_valid >> p & 1)) continue;
            last_progress = cycle;
            uint16_t off = t.rdat_offset[p];
            auto it = rd_beat_of[p].find(off);
            check(it != rd_beat_of[p].end(), "read beat at port " + std::to_string(p) + " with unknown offset " +
                                                   std::to_string(off));
            if (it == rd_beat_of[p].end()) continue;
            uint64_t uid = it->second.first;
            int b = it->second.second;
            RdReq& r = reads[uid];
            check(!(r.seen >> b & 1), "read beat delivered twice");
            r.seen |= 1u << b;
            r.delivered++;
            check(t.rdat_slot[p] == (unsigned)r.slot && t.rdat_frame[p] == (unsigned)r.frame, "read beat tag");
            check((bool)(t.rdat_last >> p & 1) == (b == r.len), "read beat last flag");
            check((bool)(t.rdat_err >> p & 1) == (r.err != 0), "read beat err flag");
            Beat want = mem_read(r.addr + (uint64_t)b * 32);
            Beat got = get_beat(t.rdat_data[p]);
            check(want == got, "read data at " + std::to_string(r.addr + b * 32));
            rd_beat_of[p].erase(it);
            if (r.delivered == r.len + 1) {
                reads_done++;
                page_reads[r.page]--;
                if (r.err)
                    err_expected.insert(tag_key(r.slot, r.frame));
                else
                    frame_count[r.frame]--;
                reads.erase(uid);
            }
        }

        // write responses to the requesters, in the order the memory sent them
        for (int p = 0; p < WR_PORTS; p++) {
            if (!(t.wrsp_valid >> p & 1)) continue;
            last_progress = cycle;
            check(!b_sent[p].empty(), "write response at port " + std::to_string(p) + " with none sent");
            if (b_sent[p].empty()) continue;
            uint64_t uid = b_sent[p].front();
            b_sent[p].pop_front();
            if (uid < last_answered[p]) wr_reordered++;
            last_answered[p] = std::max(last_answered[p], uid);
            WrReq& w = writes[uid];
            check(t.wrsp_slot[p] == (unsigned)w.slot && t.wrsp_frame[p] == (unsigned)w.frame, "write response tag");
            check((int)t.wrsp_burst[p] == w.burst, "write response burst identity");
            check((bool)(t.wrsp_err >> p & 1) == (w.err != 0), "write response err flag");
            bool poisoned = inj_double && corrupt_beat.second >= 0 && corrupt_beat.first == uid;
            check((bool)(t.wrsp_poison >> p & 1) == poisoned,
                  std::string("write response poison flag, expected ") + (poisoned ? "1" : "0"));
            if (t.wrsp_poison >> p & 1) poison_responses++;
            writes_done++;
            page_writes[w.page]--;
            if (w.err)
                err_expected.insert(tag_key(w.slot, w.frame));
            else
                frame_count[w.frame]--;
            auto pos = std::find(wr_list[p].begin(), wr_list[p].end(), uid);
            if (pos != wr_list[p].end()) wr_list[p].erase(pos);
            writes.erase(uid);
        }

        // error reports
        check(t.seq_err_valid == t.regs_err_valid, "error pulse and error event together");
        if (t.seq_err_valid) {
            err_pulses++;
            uint32_t key = tag_key(t.seq_err_slot, t.seq_err_frame);
            auto it = err_expected.find(key);
            check(it != err_expected.end(), "error pulse for a burst without an error response");
            if (it != err_expected.end()) err_expected.erase(it);
            frame_count[t.seq_err_frame]--;
            check(t.regs_err_sev == SEV_MAJOR && t.regs_err_reason == RSN_AXI_RESP &&
                      t.regs_err_frame == t.seq_err_frame,
                  "error event fields");
        }

        // in-flight table against the model
        if (t.inflight_valid == (1u << ENTRIES) - 1) table_full_cycles++;
        std::map<int, int> seen;
        for (int e = 0; e < ENTRIES; e++) {
            if (!(t.inflight_valid >> e & 1)) continue;
            check(!seen.count(t.inflight_frame[e]), "frame twice in the in-flight table");
            seen[t.inflight_frame[e]] = t.inflight_count[e];
        }
        std::map<int, int> model;
        for (auto& kv : frame_count) {
            check(kv.second >= 0, "model frame count below zero");
            if (kv.second > 0) model[kv.first] = kv.second;
        }
        if (seen != model) {
            std::string msg = "in-flight table dut";
            for (auto& kv : seen) msg += " " + std::to_string(kv.first) + ":" + std::to_string(kv.second);
            msg += " model";
            for (auto& kv : model) msg += " " + std::to_string(kv.first) + ":" + std::to_string(kv.second);
            fail(msg);
        }
        checks++;

        // ecc events
        if (t.ecc_corr || t.ecc_uncorr) {
            check(t.ecc_ram == RAM_AXI_WBUF && t.ecc_tag_valid, "ecc event ram and tag");
            check((int)t.ecc_inst == inj_port, "ecc event names the injected buffer");
            check((int)t.ecc_slot == ecc_expect_slot && (int)t.ecc_frame == ecc_expect_frame, "ecc event tag");
            if (t.ecc_corr) ecc_corr_events++;
            if (t.ecc_uncorr) ecc_uncorr_events++;
        }
        if (t.inj_done && inj_arm) {
            check(p0_beat_prev.second >= 0, "injection without a buffer write");
            inj_seen = true;
            inj_arm = false;
            corrupt_beat = p0_beat_prev;
            if (writes.count(corrupt_beat.first)) {
                ecc_expect_slot = writes[corrupt_beat.first].slot;
                ecc_expect_frame = writes[corrupt_beat.first].frame;
            }
        }
    }

    // ---------------------------------------------------------------- handshakes
    void handshakes() {
        Vprs_axi_tb& t = *top;
        p0_beat_prev = {0, -1};
        if (in_reset) return;

        for (int p = 0; p < RD_PORTS; p++) {
            if ((t.rd_valid >> p & 1) && (t.rd_ready >> p & 1)) {
                uint64_t uid = rd_offer_uid[p];
                rd_offered[p] = false;
                frame_count[reads[uid].frame]++;
                rd_accepted.push_back(uid);
                last_progress = cycle;
            }
        }
        for (int p = 0; p < WR_PORTS; p++) {
            uint64_t uid;
            if ((t.wr_valid >> p & 1) && (t.wr_ready >> p & 1) && wr_request_waiting(p, &uid)) {
                writes[uid].accepted = true;
                frame_count[writes[uid].frame]++;
                last_progress = cycle;
            }
            if ((t.wdat_valid >> p & 1) && (t.wdat_ready >> p & 1) && wr_data_waiting(p, &uid)) {
                WrReq& w = writes[uid];
                if (p == inj_port) p0_beat_prev = {uid, w.beats_offered};
                w.beats_offered++;
                if (chance(ph->data_gap)) wdat_offered[p] = false;
            }
        }

        // address read
        if (t.m_axi_arvalid && t.m_axi_arready) {
            last_progress = cycle;
            int id = t.m_axi_arid;
            uint64_t addr = t.m_axi_araddr;
            int len = t.m_axi_arlen;
            int slot = t.m_axi_aruser >> 16 & 3;
            int frame = t.m_axi_aruser & 0xFFFF;
            check(t.m_axi_arsize == 5 && t.m_axi_arburst == 1 && t.m_axi_arcache == 3 && t.m_axi_arprot == 0,
                  "ar attributes");
            check((addr & 0xFFF) + (uint64_t)(len + 1) * 32 <= 4096, "ar crosses 4 KB");
            bool found = false;
            for (auto it = rd_accepted.begin(); it != rd_accepted.end(); ++it) {
                RdReq& r = reads[*it];
                if (r.addr == addr && r.len == len && r.slot == slot && r.frame == frame &&
                    rd_cfg[r.port].qos == (int)t.m_axi_arqos) {
                    found = true;
                    r.on_bus = true;
                    id_owner_rd[id] = r.port;
                    rd_held[r.port]++;
                    rd_held_max[r.port] = std::max(rd_held_max[r.port], rd_held[r.port]);
                    check(rd_held[r.port] <= limit_of(rd_cfg[r.port].limit), "read limit of port " +
                                                                                  std::to_string(r.port));
                    rd_accepted.erase(it);
                    break;
                }
            }
            check(found, "ar matches no accepted read request");
            for (auto& m : mem_reads) check(m.id != id, "ar id reused while outstanding");
            int lat = irand(ph->lat_min, ph->lat_max);
            mem_reads.push_back({id, addr, len, 0, cycle + lat, page_err((int)((addr - BASE) >> 12))});
        }

        // read data
        if (r_valid && t.m_axi_rready) {
            last_progress = cycle;
            r_beats++;
            MemRd& m = mem_reads[r_index];
            if (m.beat == m.len) {
                auto owner = id_owner_rd.find(m.id);
                if (owner != id_owner_rd.end()) {
                    rd_held[owner->second]--;
                    id_owner_rd.erase(owner);
                }
                mem_reads.erase(mem_reads.begin() + r_index);
            } else {
                m.beat++;
            }
            r_valid = false;
        }

        // address write
        if (t.m_axi_awvalid && t.m_axi_awready) {
            last_progress = cycle;
            int id = t.m_axi_awid;
            uint64_t addr = t.m_axi_awaddr;
            int len = t.m_axi_awlen;
            check(t.m_axi_awsize == 5 && t.m_axi_awburst == 1 && t.m_axi_awcache == 3 && t.m_axi_awprot == 0,
                  "aw attributes");
            check((addr & 0xFFF) + (uint64_t)(len + 1) * 32 <= 4096, "aw crosses 4 KB");
            auto it = pending_wbeats.find(addr >> 5);
            uint64_t uid = 0;
            check(it != pending_wbeats.end() && it->second.second == 0, "aw matches no write request");
            if (it != pending_wbeats.end()) {
                uid = it->second.first;
                WrReq& w = writes[uid];
                check(w.len == len, "aw length");
                check((int)(t.m_axi_awuser >> 16 & 3) == w.slot && (int)(t.m_axi_awuser & 0xFFFF) == w.frame,
                      "aw user tag");
                check((int)t.m_axi_awqos == wr_cfg[w.port].qos, "aw qos");
                id_owner_wr[id] = w.port;
                wr_held[w.port]++;
                wr_held_max[w.port] = std::max(wr_held_max[w.port], wr_held[w.port]);
                check(wr_held[w.port] <= limit_of(wr_cfg[w.port].limit), "write limit of port " +
                                                                              std::to_string(w.port));
                if (capture && ph->capture == 1) {
                    check(wr_held[1] <= dfft_limit, "doppler write-back limit during capture");
                    check(wr_held[1] + wr_held[2] <= std::max(0, NUM_IDS - reserve), "capture reserve");
                }
            }
            for (auto& a : mem_aws) check(a.id != id, "aw id reused while outstanding");
            for (auto& b : mem_bs) check(b.id != id, "aw id reused while outstanding");
            mem_aws.push_back({id, addr, len, uid});
            mem_aws.back().len = len;
            aw_count_pending.push_back(0);
        }

        // write data, matched to addresses in order
        if (t.m_axi_wvalid && t.m_axi_wready) {
            last_progress = cycle;
            w_beats++;
            mem_ws.push_back({get_beat(t.m_axi_wdata), t.m_axi_wstrb, (bool)t.m_axi_wlast});
        }
        apply_writes();

        // write response
        if (b_valid && t.m_axi_bready) {
            last_progress = cycle;
            MemB b = mem_bs[b_index];
            mem_bs.erase(mem_bs.begin() + b_index);
            b_valid = false;
            auto owner = id_owner_wr.find(b.id);
            if (owner != id_owner_wr.end()) {
                wr_held[owner->second]--;
                id_owner_wr.erase(owner);
            }
            if (writes.count(b.uid)) b_sent[writes[b.uid].port].push_back(b.uid);
        }
    }

    std::deque<int> aw_count_pending;

    void apply_writes() {
        while (!mem_aws.empty() && !mem_ws.empty()) {
            MemAw& a = mem_aws.front();
            int& beat = aw_count_pending.front();
            MemW wb = mem_ws.front();
            mem_ws.pop_front();
            uint64_t addr = a.addr + (uint64_t)beat * 32;
            check(wb.last == (beat == a.len), "wlast position");
            auto it = pending_wbeats.find(addr >> 5);
            check(it != pending_wbeats.end(), "write beat lands twice or unexpected at " + std::to_string(addr));
            if (it != pending_wbeats.end()) {
                uint64_t uid = it->second.first;
                int b = it->second.second;
                WrReq& w = writes[uid];
                bool corrupt_ok = (corrupt_beat.first == uid && corrupt_beat.second == b && inj_double);
                // a beat read uncorrectable keeps the strobes of its request, and only data bits 0 and 1
                // of the buffer word, which the injection flips, may differ
                check(wb.strb == w.strobe(), "write strobes at " + std::to_string(addr) + ": got " +
                                                 hex32(wb.strb) + " expected " + hex32(w.strobe()) +
                                                 (corrupt_ok ? " (uncorrectable beat)" : ""));
                Beat want = w.data[b];
                if (corrupt_ok) {
                    want[0] = (want[0] & ~3u) | (wb.data[0] & 3u);
                    corrupt_landed++;
                }
                check(wb.data == want, "write data at " + std::to_string(addr));
                if (!w.err) {
                    Beat cur = mem_read(addr);
                    for (int byte = 0; byte < 32; byte++) {
                        if (!(wb.strb >> byte & 1)) continue;
                        int word = byte / 4;
                        int sh = (byte % 4) * 8;
                        cur[word] = (cur[word] & ~(0xFFu << sh)) | (wb.data[word] & (0xFFu << sh));
                    }
                    memory[addr >> 5] = cur;
                    if (corrupt_ok) page_poisoned[w.page] = true;
                }
                pending_wbeats.erase(it);
            }
            if (beat == a.len) {
                int lat = irand(ph->lat_min, ph->lat_max);
                int resp = page_err((int)((a.addr - BASE) >> 12));
                mem_bs.push_back({a.id, resp, cycle + lat, a.uid});
                mem_aws.pop_front();
                aw_count_pending.pop_front();
            } else {
                beat++;
            }
        }
    }

    // ---------------------------------------------------------------- clocking
    bool draining = false;
    bool force_offer = false;

    void tick() {
        Vprs_axi_tb& t = *top;
        drive();
        t.core_clk = 0;
        t.eval();
        observe();
        handshakes();
        t.core_clk = 1;
        t.eval();
        cycle++;
        if (ph->capture == 2 && chance(1.0 / 400)) set_capture(!capture);
    }

    void set_capture(bool value) {
        if (value != capture) capture_since = cycle;
        capture = value;
    }

    bool idle() {
        for (int p = 0; p < RD_PORTS; p++)
            if (rd_offered[p]) return false;
        for (int p = 0; p < WR_PORTS; p++)
            if (!wr_list[p].empty()) return false;
        return reads.empty() && writes.empty() && mem_reads.empty() && mem_bs.empty() && err_expected.empty();
    }

    void reset_all(int cycles) {
        in_reset = true;
        top->core_rst_n = 0;
        // requesters, memory and accounting restart with the block
        for (int p = 0; p < RD_PORTS; p++) {
            rd_offered[p] = false;
            rd_beat_of[p].clear();
            rd_held[p] = 0;
        }
        for (int p = 0; p < WR_PORTS; p++) {
            wr_list[p].clear();
            wdat_offered[p] = false;
            b_sent[p].clear();
            wr_held[p] = 0;
        }
        for (auto& kv : reads) page_reads[kv.second.page]--;
        for (auto& kv : writes) {
            page_writes[kv.second.page]--;
            page_poisoned[kv.second.page] = true;
        }
        reads.clear();
        writes.clear();
        pending_wbeats.clear();
        rd_accepted.clear();
        mem_reads.clear();
        mem_aws.clear();
        aw_count_pending.clear();
        mem_ws.clear();
        mem_bs.clear();
        r_valid = b_valid = false;
        frame_count.clear();
        err_expected.clear();
        id_owner_rd.clear();
        id_owner_wr.clear();
        inj_arm = false;
        for (int i = 0; i < cycles; i++) tick();
        top->core_rst_n = 1;
        in_reset = false;
        // every port offers a request in the first cycle after reset
        force_offer = true;
    }
};

bool run_phase(Bench& bench, const Phase& phase) {
    bench.ph = &phase;
    int fail_before = failures;
    if (phase.random_cfg)
        bench.random_cfg();
    else
        bench.default_cfg();
    if (phase.reserve >= 0) bench.reserve = phase.reserve;
    if (phase.dfft_limit >= 0) bench.dfft_limit = phase.dfft_limit;
    bench.set_capture(phase.capture == 1);
    for (int p = 0; p < RD_PORTS; p++) bench.rd_held_max[p] = 0;
    for (int p = 0; p < WR_PORTS; p++) bench.wr_held_max[p] = 0;
    bench.frame_base = (bench.frame_base + 3) & 0xFFFF;
    bench.draining = false;
    uint64_t start = cycle;
    uint64_t r0 = bench.r_beats;
    uint64_t w0 = bench.w_beats;
    uint64_t reads0 = bench.reads_done;
    uint64_t writes0 = bench.writes_done;
    uint64_t errs0 = bench.err_pulses;
    uint64_t full0 = bench.table_full_cycles;
    uint64_t measure_start = start + 2000;
    uint64_t mr = 0;
    uint64_t mw = 0;
    bench.last_progress = cycle;
    bench.ecc_corr_events = bench.ecc_uncorr_events = 0;
    bench.poison_responses = bench.corrupt_landed = 0;
    if (phase.ecc) {
        bench.inj_arm = true;
        bench.inj_double = phase.ecc == 2;
        bench.inj_port = 0;
        while (bench.inj_port < WR_PORTS - 1 && !(phase.wr_mask >> bench.inj_port & 1)) bench.inj_port++;
        bench.inj_seen = false;
        bench.corrupt_beat = {0, -1};
    }
    while (cycle - start < (uint64_t)phase.cycles) {
        if (cycle == measure_start) {
            mr = bench.r_beats;
            mw = bench.w_beats;
        }
        if (phase.reset_mid && cycle - start == (uint64_t)phase.cycles / 2) {
            bench.reset_all(5);
            std::printf("  core reset in mid-traffic at cycle %llu\n", (unsigned long long)cycle);
        }
        bench.tick();
        if (cycle > WATCHDOG_CYCLES) {
            fail("watchdog: cycle limit");
            return false;
        }
    }
    double r_rate = 0;
    double w_rate = 0;
    if (phase.measure) {
        uint64_t span = cycle - measure_start;
        r_rate = (double)(bench.r_beats - mr) / span;
        w_rate = (double)(bench.w_beats - mw) / span;
    }
    bench.draining = true;
    uint64_t drain_start = cycle;
    while (!bench.idle()) {
        bench.tick();
        if (cycle - bench.last_progress > STALL_CYCLES) {
            fail(std::string("watchdog: no progress while draining phase ") + phase.name);
            return false;
        }
        if (cycle - drain_start > 100000) {
            fail(std::string("watchdog: drain of phase ") + phase.name);
            return false;
        }
    }
    for (int i = 0; i < 8; i++) bench.tick();
    check(bench.frame_count.empty() ||
              std::all_of(bench.frame_count.begin(), bench.frame_count.end(),
                          [](const std::pair<const int, int>& kv) { return kv.second == 0; }),
          "frames still counted after drain");
    check(bench.pending_wbeats.empty(), "write beats never landed");
    bench.frame_count.clear();

    std::printf("phase %-14s cycles %7llu reads %6llu writes %6llu err %4llu held rd", phase.name,
                (unsigned long long)(cycle - start), (unsigned long long)(bench.reads_done - reads0),
                (unsigned long long)(bench.writes_done - writes0), (unsigned long long)(bench.err_pulses - errs0));
    for (int p = 0; p < RD_PORTS; p++) std::printf(" %d", bench.rd_held_max[p]);
    std::printf(" wr");
    for (int p = 0; p < WR_PORTS; p++) std::printf(" %d", bench.wr_held_max[p]);
    std::printf(" table full %llu\n", (unsigned long long)(bench.table_full_cycles - full0));
    if (phase.measure) {
        std::printf("  throughput R %.3f W %.3f beats per cycle (target 0.9 each)\n", r_rate, w_rate);
        check(r_rate >= 0.9, "read throughput below 0.9 beats per cycle");
        check(w_rate >= 0.9, "write throughput below 0.9 beats per cycle");
    }
    if (phase.capture == 1) {
        check(bench.wr_held_max[1] <= bench.dfft_limit, "doppler write-back held more than its capture limit");
        std::printf("  capture: reserve %d dfft limit %d, port 1 max %d, ports 1+2 bounded by %d\n", bench.reserve,
                    bench.dfft_limit, bench.wr_held_max[1], NUM_IDS - bench.reserve);
    }
    if (phase.ecc) {
        check(bench.inj_seen, "ecc injection never happened");
        if (phase.ecc == 1) check(bench.ecc_corr_events == 1 && bench.ecc_uncorr_events == 0, "single-bit ecc event");
        if (phase.ecc == 2) check(bench.ecc_uncorr_events == 1 && bench.ecc_corr_events == 0, "double-bit ecc event");
        if (phase.ecc == 2) {
            check(bench.corrupt_landed == 1, "uncorrectable beat reached the memory");
            check(bench.poison_responses == 1, "one poisoned write response");
            check(bench.err_pulses == errs0, "poisoned burst reported as an axi error");
        } else {
            check(bench.poison_responses == 0, "poisoned write response after a corrected read");
        }
        std::printf("  ecc: corrected %llu uncorrectable %llu poisoned responses %llu\n",
                    (unsigned long long)bench.ecc_corr_events, (unsigned long long)bench.ecc_uncorr_events,
                    (unsigned long long)bench.poison_responses);
        bench.corrupt_beat = {0, -1};
    } else {
        check(bench.ecc_corr_events == 0 && bench.ecc_uncorr_events == 0, "ecc event without injection");
        check(bench.poison_responses == 0, "poisoned write response without injection");
    }
    return failures == fail_before;
}

// Four frames hold write and read bursts that the memory does not answer, and a fifth frame offers a
// write and a read while the address channels stall half of the time. Each of its requests must be
// taken at most kNewFrameCycles after it is offered, and the table must show all five frames.
constexpr int kNewFrameCycles = 2;

bool run_held_frames(Bench& bench) {
    int fail_before = failures;
    Phase hold = {"held-frames", 0, 0, 0, 0, 3, 0.5, 0.5, 0.5, 1.0, 1.0, 0.0, 1, 4, 0, 0, 1, false, -1, -1, false,
                  0, false, 0x0, 0x0};
    Phase release = hold;
    release.r_gap = release.b_gap = 0.0;
    bench.ph = &hold;
    bench.default_cfg();
    bench.set_capture(false);
    bench.draining = false;
    bench.frame_base = (bench.frame_base + 17) & 0xFFFF;
    uint64_t start = cycle;

    // four frames, each with one write on port 0 or 1 and one read on port 0 to 2
    for (int f = 0; f < 4; f++) {
        int frame = (bench.frame_base + f) & 0xFFFF;
        bench.make_write(f % 2, frame);
        bench.make_read(f % 3, frame);
        uint64_t offered = cycle;
        while (bench.rd_offered[f % 3] || bench.top->inflight_valid == 0 || bench.wr_list[f % 2].empty() ||
               !bench.writes[bench.wr_list[f % 2].back()].accepted) {
            bench.tick();
            if (cycle - offered > 200) {
                fail("held-frames: request of frame " + std::to_string(frame) + " not taken");
                return false;
            }
        }
    }
    for (int i = 0; i < 100; i++) bench.tick();
    int held = 0;
    for (int e = 0; e < ENTRIES; e++) held += bench.top->inflight_valid >> e & 1;
    check(held == 4, "held-frames: four frames in the in-flight table, saw " + std::to_string(held));
    check(bench.mem_bs.size() + bench.mem_aws.size() >= 1 && !bench.mem_reads.empty(),
          "held-frames: bursts of the four frames outstanding at the memory");

    // the fifth frame
    int fifth = (bench.frame_base + 4) & 0xFFFF;
    bench.make_write(2, fifth);
    bench.make_read(3, fifth);
    uint64_t offered = cycle;
    uint64_t wr_taken = 0, rd_taken = 0;
    while ((!wr_taken || !rd_taken) && cycle - offered < 1000) {
        bench.tick();
        if (!rd_taken && !bench.rd_offered[3]) rd_taken = cycle;
        if (!wr_taken && !bench.wr_list[2].empty() && bench.writes[bench.wr_list[2].back()].accepted) wr_taken = cycle;
    }
    check(wr_taken && wr_taken - offered <= kNewFrameCycles,
          "held-frames: write of the fifth frame taken after " + std::to_string(wr_taken - offered) + " cycles");
    check(rd_taken && rd_taken - offered <= kNewFrameCycles,
          "held-frames: read of the fifth frame taken after " + std::to_string(rd_taken - offered) + " cycles");
    for (int i = 0; i < 50; i++) bench.tick();
    held = 0;
    for (int e = 0; e < ENTRIES; e++) held += bench.top->inflight_valid >> e & 1;
    check(held == 5, "held-frames: five frames in the in-flight table, saw " + std::to_string(held));

    // the memory answers again and everything drains
    bench.ph = &release;
    bench.draining = true;
    bench.last_progress = cycle;
    while (!bench.idle()) {
        bench.tick();
        if (cycle - bench.last_progress > STALL_CYCLES) {
            fail("watchdog: no progress while draining held-frames");
            return false;
        }
    }
    for (int i = 0; i < 8; i++) bench.tick();
    bench.frame_count.clear();
    std::printf("phase %-14s cycles %7llu fifth frame taken after %llu (write) and %llu (read) cycles\n", "held-frames",
                (unsigned long long)(cycle - start), (unsigned long long)(wr_taken - offered),
                (unsigned long long)(rd_taken - offered));
    return failures == fail_before;
}

// With the ring limit above 4, eight frames hold ring writes whose responses are kept back, so the
// table is full. A ring write of a ninth frame must wait until one of them has its responses, and then
// take the freed entry. The specification bounds only the wait of a new frame at a ring limit of 4 or
// less, so the limit here, 16 cycles after an entry frees, is the testbench's own.
constexpr int kFreedEntryCycles = 16;

int table_frames(Bench& bench, std::set<int>* frames = nullptr) {
    int held = 0;
    for (int e = 0; e < ENTRIES; e++) {
        if (!(bench.top->inflight_valid >> e & 1)) continue;
        held++;
        if (frames) frames->insert(bench.top->inflight_frame[e]);
    }
    return held;
}

bool run_full_table(Bench& bench) {
    int fail_before = failures;
    Phase full = {"table-full", 0, 0, 0, 0, 3, 0, 0, 0, 0, 0, 0.0, 1, 4, 0, 0, 1, false, -1, -1, false, 0, false,
                  0x0, 0x0};
    bench.ph = &full;
    bench.default_cfg();
    bench.wr_cfg[2].limit = 16;
    bench.set_capture(false);
    bench.draining = true;
    bench.frame_base = (bench.frame_base + 32) & 0xFFFF;
    uint64_t start = cycle;

    // eight frames, one ring write each
    std::set<int> frames;
    for (int f = 0; f < ENTRIES; f++) {
        int frame = (bench.frame_base + f) & 0xFFFF;
        frames.insert(frame);
        bench.held_frames.insert(frame);
        bench.make_write(2, frame);
    }
    check(bench.wr_list[2].size() == (size_t)ENTRIES, "table-full: eight ring writes made");
    uint64_t filled = 0;
    while (cycle - start < 1000) {
        bench.tick();
        bool all_accepted = true;
        for (uint64_t uid : bench.wr_list[2]) all_accepted &= bench.writes[uid].accepted;
        if (all_accepted && bench.mem_bs.size() == (size_t)ENTRIES) {
            filled = cycle;
            break;
        }
    }
    check(filled != 0, "table-full: all eight ring writes issued");
    for (int i = 0; i < 20; i++) bench.tick();
    std::set<int> seen;
    int held = table_frames(bench, &seen);
    check(held == ENTRIES && seen == frames, "table-full: eight frames in the in-flight table, saw " +
                                                 std::to_string(held));

    // the ninth frame waits while the table is full
    int ninth = (bench.frame_base + ENTRIES) & 0xFFFF;
    bench.held_frames.insert(ninth);
    bench.make_write(2, ninth);
    check(bench.wr_list[2].size() == (size_t)ENTRIES + 1, "table-full: ring write of the ninth frame made");
    uint64_t ninth_uid = bench.wr_list[2].back();
    bool taken_while_full = false;
    for (int i = 0; i < 200; i++) {
        bench.tick();
        seen.clear();
        held = table_frames(bench, &seen);
        taken_while_full |= bench.writes[ninth_uid].accepted || seen.count(ninth);
        if (held != ENTRIES || seen != frames) break;
    }
    check(held == ENTRIES && seen == frames, "table-full: the eight frames stay in the table while their responses are held");
    check(!taken_while_full, "table-full: ring write of a ninth frame not taken while the table is full");

    // one frame in the middle gets its responses, and the ninth takes its entry
    int freed = (bench.frame_base + 3) & 0xFFFF;
    bench.held_frames.erase(freed);
    uint64_t released = cycle, entry_free = 0, ninth_taken = 0;
    while (cycle - released < 1000 && !ninth_taken) {
        bench.tick();
        seen.clear();
        held = table_frames(bench, &seen);
        if (!entry_free && held < ENTRIES) entry_free = cycle;
        check(entry_free || !bench.writes[ninth_uid].accepted, "table-full: ninth frame taken before an entry was free");
        if (bench.writes[ninth_uid].accepted) ninth_taken = cycle;
    }
    check(entry_free != 0 && !seen.count(freed), "table-full: the answered frame leaves the table");
    check(ninth_taken != 0 && ninth_taken - entry_free <= kFreedEntryCycles,
          "table-full: ninth frame taken " + std::to_string(ninth_taken - entry_free) +
              " cycles after an entry was freed");
    for (int i = 0; i < 10; i++) bench.tick();
    seen.clear();
    held = table_frames(bench, &seen);
    std::set<int> expect = frames;
    expect.erase(freed);
    expect.insert(ninth);
    check(held == ENTRIES && seen == expect, "table-full: the ninth frame holds the freed entry");

    // everything answers and drains
    bench.held_frames.clear();
    bench.last_progress = cycle;
    while (!bench.idle()) {
        bench.tick();
        if (cycle - bench.last_progress > STALL_CYCLES) {
            fail("watchdog: no progress while draining table-full");
            return false;
        }
    }
    for (int i = 0; i < 8; i++) bench.tick();
    check(table_frames(bench) == 0, "table-full: table empty after the drain");
    bench.frame_count.clear();
    std::printf("phase %-14s cycles %7llu ninth frame taken %llu cycles after an entry was freed\n", "table-full",
                (unsigned long long)(cycle - start), (unsigned long long)(ninth_taken - entry_free));
    return failures == fail_before;
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    uint64_t seed = 1;
    const char* arg = context->commandArgsPlusMatch("seed=");
    if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 0);
    rng.seed(seed);
    std::printf("axi unit test, seed %llu\n", (unsigned long long)seed);

    Bench bench(context.get());
    // name cycles rd wr lmin lmax ar aw w r b data latmin latmax err capture frames rcfg reserve dlimit meas ecc
    // reset rdmask wrmask
    const Phase phases[] = {
        {"basic", 10000, 0.3, 0.3, 0, 15, 0, 0, 0, 0, 0, 0.1, 2, 20, 0, 0, 3, false, -1, -1, false, 0, false, 0xF, 0x7},
        {"stall", 20000, 0.5, 0.5, 0, 15, 0.3, 0.3, 0.3, 0.3, 0.3, 0.3, 1, 40, 0, 0, 3, false, -1, -1, false, 0, false,
         0xF, 0x7},
        {"latency300", 15000, 0.6, 0.6, 0, 15, 0.2, 0.2, 0.2, 0.2, 0.2, 0.1, 290, 310, 0, 0, 3, false, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"errors", 15000, 0.4, 0.4, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 1, 60, 0.15, 0, 3, false, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"config", 15000, 0.6, 0.6, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 1, 80, 0.05, 0, 3, true, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"capture", 15000, 0.3, 0.9, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.0, 100, 200, 0, 1, 3, false, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"capture-tight", 15000, 0.3, 0.9, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.0, 100, 200, 0.02, 1, 3, false, 12, 2,
         false, 0, false, 0xF, 0x7},
        {"capture-toggle", 15000, 0.5, 0.8, 0, 15, 0.2, 0.2, 0.2, 0.2, 0.2, 0.1, 1, 120, 0.02, 2, 3, true, -1, -1,
         false, 0, false, 0xF, 0x7},
        {"frames", 10000, 0.6, 0.6, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 20, 100, 0.02, 0, 7, false, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"ecc-single", 3000, 0.0, 0.5, 0, 15, 0, 0, 0, 0, 0, 0.0, 2, 20, 0, 0, 2, false, -1, -1, false, 1, false, 0x0,
         0x1},
        {"ecc-double", 3000, 0.0, 0.5, 0, 15, 0, 0, 0, 0, 0, 0.0, 2, 20, 0, 0, 2, false, -1, -1, false, 2, false, 0x0,
         0x1},
        {"ecc-double-ring", 3000, 0.0, 0.5, 0, 15, 0, 0, 0, 0, 0, 0.0, 2, 20, 0, 0, 2, false, -1, -1, false, 2, false,
         0x0, 0x4},
        {"ecc-double-dfft", 3000, 0.0, 0.5, 0, 15, 0.2, 0.2, 0.2, 0, 0, 0.0, 2, 20, 0, 0, 2, false, -1, -1, false, 2,
         false, 0x0, 0x2},
        {"ecc-double-part", 3000, 0.0, 0.5, 0, 0, 0.2, 0.2, 0.2, 0, 0, 0.0, 2, 20, 0, 0, 2, false, -1, -1, false, 2,
         false, 0x0, 0x1, 1.0},
        {"reset", 10000, 0.5, 0.5, 0, 15, 0.2, 0.2, 0.2, 0.2, 0.2, 0.1, 1, 60, 0.02, 0, 3, false, -1, -1, false, 0, true,
         0xF, 0x7},
        {"reorder", 15000, 0.4, 0.6, 0, 15, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 1, 500, 0.02, 0, 3, false, -1, -1, false, 0,
         false, 0xF, 0x7},
        {"throughput", 12000, 1.0, 1.0, 15, 15, 0, 0, 0, 0, 0, 0.0, 20, 20, 0, 0, 3, false, -1, -1, true, 0, false, 0xF,
         0x7},
    };

    // the reset starts high and falls, so that flops with an asynchronous reset see its edge
    bench.top->core_clk = 0;
    bench.top->core_rst_n = 1;
    bench.top->eval();
    bench.ph = &phases[0];
    bench.default_cfg();
    bench.reset_all(10);

    int passed = 0;
    int total = 0;
    for (const Phase& phase : phases) {
        total++;
        uint64_t reordered = bench.wr_reordered;
        if (run_phase(bench, phase)) passed++;
        if (std::string(phase.name) == "reorder") {
            std::printf("  write responses out of request order: %llu\n",
                        (unsigned long long)(bench.wr_reordered - reordered));
            check(bench.wr_reordered - reordered > 100, "reorder phase returns write responses out of order");
        }
        if (cycle > WATCHDOG_CYCLES) break;
    }
    total++;
    if (run_held_frames(bench)) passed++;
    total++;
    if (run_full_table(bench)) passed++;
    bench.top->final();
    prs_tb::write_coverage(context.get());
    std::printf("axi: %d of %d phases passed, %d checks, %d failures, %llu cycles\n", passed, total, checks, failures,
                (unsigned long long)cycle);
    std::printf("%s\n", failures == 0 && passed == total ? "PASS" : "FAIL");
    return failures == 0 && passed == total ? 0 : 1;
}
