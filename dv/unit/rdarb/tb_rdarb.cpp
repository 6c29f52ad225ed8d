#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <map>
#include <random>
#include <set>
#include <string>
#include <type_traits>
#include <vector>

#include "Valp_rdarb.h"
#include "verilated.h"
#include "unit_tb.h"

// BUILD CONSTANTS (interface specification, build parameters)
#if TB_LARGE
static const int NUM_BANKS = 8, BANK_W = 3, NUM_THREADS = 2, RL_SLOTS = 8;
static const int INT_SLOTS = 6, FP_SLOTS = 2, INT_WB = 6, FP_WB = 3;
static const int INT_BANK_REGS = 36, FP_BANK_REGS = 32;
static const int NUM_CKPTS = 16, CKPT_W = 4;
#else
static const int NUM_BANKS = 4, BANK_W = 2, NUM_THREADS = 1, RL_SLOTS = 4;
static const int INT_SLOTS = 3, FP_SLOTS = 1, INT_WB = 3, FP_WB = 2;
static const int INT_BANK_REGS = 40, FP_BANK_REGS = 32;
static const int NUM_CKPTS = 8, CKPT_W = 3;
#endif
static const int ENTRY_W = 6;
static const int TAG_W = BANK_W + ENTRY_W;
static const uint32_t ZERO_TAG = (1u << TAG_W) - 1;
static const int RD_PORTS = 2;
static const int PORT_SEL_W = BANK_W + 1;
static const int THREAD_W = 1;
static const int EV_W = 5;
static const int HINT_NONE = 0, HINT_BUS = 1, HINT_EXEC = 2;
static const int FP_FILLS = FP_SLOTS * 2;

#if TB_FP
static const bool IS_FP = true;
static const int SLOTS = FP_SLOTS, OPS = 3, WB_PORTS = FP_WB, BANK_REGS = FP_BANK_REGS;
#else
static const bool IS_FP = false;
static const int SLOTS = INT_SLOTS, OPS = 2, WB_PORTS = INT_WB, BANK_REGS = INT_BANK_REGS;
#endif
static const int OPNDS = SLOTS * OPS;
static const int ROT_STEPS = SLOTS | 1;
static const int ATTEMPT_BOUND = IS_FP ? 2 * ROT_STEPS + 1 : ROT_STEPS + 1;

// PORT ACCESS
template <typename T>
static void setf(T& port, int lsb, int width, uint64_t value) { field_put(port, lsb, width, value); }
template <typename T>
static uint64_t getf(const T& port, int lsb, int width) { return field_get(port, lsb, width); }

static int bank_of(uint32_t tag) { return (int)(tag >> ENTRY_W); }
static int entry_of(uint32_t tag) { return (int)(tag & ((1u << ENTRY_W) - 1)); }

// TRAFFIC PROFILE
struct Profile {
    int slot_pct = 70;         // slot valid
    int opnd_pct = 85;         // operand valid
    int bank_lo = 0;           // banks used by tags
    int bank_hi = NUM_BANKS - 1;
    int entry_span = 8;        // entries used per bank
    int zero_pct = 5;
    int bus_pct = 10;
    int exec_pct = 10;
    int bus_match_pct = 60;    // bus hint finds its result
    int bus_noise = 2;         // other results per cycle
    int wb1_pct = 10;          // tag placed in WB1
    int cache_pct = 15;
    int queue_pct = 10;
    int churn = 1;             // cache and queue replacements per cycle
    int rdok_off_pct = 0;      // bank not readable
    int written_off_pct = 0;
    int free_pct = 0;          // frees of requested tags
    int retry_prompt_pct = 90; // replayed micro-op presented two cycles later
    int retry_random_pct = 5;  // retry bit on a new micro-op
    int split_pct = 0;         // FP slot with three sources in one bank
    bool follow_rule = false;  // no new three-source micro-op in a slot whose replay waits
    int cut_in_pct = 0;        // new micro-op in a slot whose replay waits, which retries later
    bool check_bound = false;
};

// ISSUE AND MODEL STATE
struct Opnd {
    bool v = false;
    uint32_t tag = 0;
    int hint = HINT_NONE;
};
struct Slot {
    bool v = false;
    bool retry = false;
    int tid = 0;
    Opnd op[3];
    int uop = -1;
};

enum Src { S_NONE, S_EXEC, S_ZERO, S_BUS, S_WB1, S_CACHE, S_QUEUE, S_BANK, S_BLOCKED };

struct Expect {
    bool valid = false;
    // R1
    uint32_t replay = 0;
    std::vector<bool> served, served_cache;
    std::vector<uint32_t> tag;
    std::vector<bool> rd_en;
    std::vector<int> rd_entry;
    uint32_t bank_req = 0;
    bool err = false;
    std::vector<bool> fill_valid;
    std::vector<uint32_t> fill_tag;
    std::vector<int> fill_tid;
    uint32_t fill_first = 0;  // FP slots with a first attempt of a three-source micro-op
    // R2
    std::vector<bool> data_valid;
    std::vector<int> src;
    std::vector<uint64_t> early;  // value fixed in R0
    std::vector<uint64_t> bus_data;
    std::vector<uint64_t> bank_data;  // filled at the R1 check
    int ev_req = 0, ev_bypass = 0, ev_cache = 0, ev_queue = 0, ev_replay = 0, ev_array = 0;
    Slot slots[8];
};

struct CacheEntry {
    uint64_t data;
};

// Fill entry of the FP cache, two per FP read slot
struct FillEntry {
    bool valid = false;
    uint32_t tag = 0;
    uint64_t data = 0;
    int tid = 0;
};

class Bench {
  public:
    Bench(const std::string& name, uint32_t seed, const Profile& prof)
        : name_(name), rng_(seed), prof_(prof) {
        dut_ = new Valp_rdarb;
        mem_.assign(NUM_BANKS * 64, 0);
        for (auto& m : mem_) m = rnd64();
        written_.assign(1u << TAG_W, true);
        pending_.resize(SLOTS);
    }
    ~Bench() {
        dut_->final();
        delete dut_;
    }

    uint64_t rnd64() { return ((uint64_t)rng_() << 32) ^ rng_(); }
    int pct(int p) { return (int)(rng_() % 100) < p; }
    int rint(int lo, int hi) { return lo + (int)(rng_() % (uint32_t)(hi - lo + 1)); }

    uint32_t random_tag() {
        int b = rint(prof_.bank_lo, prof_.bank_hi);
        int span = prof_.entry_span < BANK_REGS ? prof_.entry_span : BANK_REGS;
        int e = rint(0, span - 1);
        return ((uint32_t)b << ENTRY_W) | (uint32_t)e;
    }

    void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
        if (errors_ < 10) {
            va_list ap;
            va_start(ap, fmt);
            fprintf(stderr, "[%s cycle %d] ", name_.c_str(), cycle_);
            vfprintf(stderr, fmt, ap);
            fprintf(stderr, "\n");
            va_end(ap);
        }
        errors_++;
    }

    // RESET
    void reset(int cycles, bool traffic) {
        dut_->rst_n = 0;
        for (int c = 0; c < cycles; c++) {
            if (traffic) drive_random_inputs();
            dut_->clk = 0;
            dut_->eval();
            check_idle();
            dut_->clk = 1;
            dut_->eval();
            check_idle();
            cycle_++;
        }
        dut_->clk = 0;
        dut_->eval();
        dut_->rst_n = 1;
        exp1_ = Expect();
        exp2_ = Expect();
        since_reset_ = 0;
        wb1_.clear();
        cache_.clear();
        for (auto& f : fills_) f = FillEntry();
        queue_.clear();
        for (auto& p : pending_) p = Slot();
    }

    void check_idle() {
        if (getf(dut_->op_replay, 0, SLOTS)) fail("replay during reset");
        if (getf(dut_->op_data_valid, 0, OPNDS)) fail("data valid during reset");
        if (getf(dut_->ra_rd_en, 0, NUM_BANKS * RD_PORTS)) fail("read enable during reset");
        if (getf(dut_->ra_fill_valid, 0, FP_FILLS)) fail("fill during reset");
        if (getf(dut_->ra_served_valid, 0, OPNDS)) fail("served during reset");
        if (dut_->ra_bank_req || dut_->ra_err_novalue) fail("request or error during reset");
        if (getf(dut_->ra_fill_first, 0, FP_FILLS / 2)) fail("first attempt flag during reset");
        if (dut_->ra_ev_req || dut_->ra_ev_array || dut_->ra_ev_replay) fail("events during reset");
        for (int i = 0; i < OPNDS; i++) {
            if (getf(dut_->ra_opnd_sel, i * PORT_SEL_W, PORT_SEL_W)) {
                fail("operand %d port select during reset", i);
                break;
            }
        }
    }

    // INPUTS
    void clear_inputs() {
        dut_->op_valid = 0;
        dut_->op_retry = 0;
        dut_->op_opnd_valid = 0;
        for (int i = 0; i < OPNDS; i++) {
            setf(dut_->op_tag, i * TAG_W, TAG_W, 0);
            setf(dut_->op_hint, i * 2, 2, 0);
        }
        dut_->wb_valid = 0;
        dut_->wb_ready = 1;
        dut_->wb_wb1_valid = 0;
        dut_->al_free_valid = 0;
        dut_->pm_bank_rd_ok = (1u << NUM_BANKS) - 1;
    }

    // Raw random inputs, used while reset is asserted
    void drive_random_inputs() {
        dut_->op_valid = rng_() & ((1u << SLOTS) - 1);
        dut_->op_retry = rng_() & ((1u << SLOTS) - 1);
        setf(dut_->op_opnd_valid, 0, OPNDS, rnd64());
        for (int i = 0; i < OPNDS; i++) {
            setf(dut_->op_tag, i * TAG_W, TAG_W, random_tag());
            setf(dut_->op_hint, i * 2, 2, rng_() % 3);
        }
        dut_->wb_valid = rng_() & ((1u << WB_PORTS) - 1);
        dut_->wb_ready = rng_() & 1;
        dut_->al_free_valid = 0;
    }

    Slot new_slot(int s) {
        Slot sl;
        sl.v = pct(prof_.slot_pct);
        if (!sl.v) return sl;
        sl.retry = pct(prof_.retry_random_pct);
        sl.tid = (NUM_THREADS > 1) ? (int)(rng_() & 1) : 0;
        sl.uop = next_uop_++;
        bool split = IS_FP && pct(prof_.split_pct);
        uint32_t btag = random_tag();
        for (int o = 0; o < OPS; o++) {
            Opnd& op = sl.op[o];
            if (split) {
                op.v = true;
                uint32_t t;
                bool dup;
                do {
                    t = (btag & ~((1u << ENTRY_W) - 1)) | (uint32_t)rint(0, BANK_REGS - 1);
                    dup = false;
                    for (int q = 0; q < o; q++) dup |= (sl.op[q].tag == t);
                } while (dup);
                op.tag = t;
                op.hint = HINT_NONE;
                continue;
            }
            op.v = pct(prof_.opnd_pct);
            op.tag = pct(prof_.zero_pct) ? ZERO_TAG : random_tag();
            int h = rint(0, 99);
            op.hint = h < prof_.bus_pct ? HINT_BUS : (h < prof_.bus_pct + prof_.exec_pct ? HINT_EXEC : HINT_NONE);
            // occasional reserved hint value, read as none
            if (h == 99 && prof_.bus_pct + prof_.exec_pct < 99) op.hint = 3;
        }
        (void)s;
        return sl;
    }

    void place_sources(Slot* slots) {
        // bus results: matched bus hints and noise
        acc_.clear();
        std::set<uint32_t> on_bus;
        for (int s = 0; s < SLOTS; s++) {
            for (int o = 0; o < OPS; o++) {
                const Opnd& op = slots[s].op[o];
                if (slots[s].v && op.v && op.hint == HINT_BUS && op.tag != ZERO_TAG &&
                    pct(prof_.bus_match_pct) && (int)acc_.size() < WB_PORTS && !on_bus.count(op.tag)) {
                    acc_.push_back({op.tag, rnd64()});
                    on_bus.insert(op.tag);
                }
            }
        }
        for (int n = 0; n < prof_.bus_noise && (int)acc_.size() < WB_PORTS; n++) {
            uint32_t t = random_tag();
            if (!on_bus.count(t) && pct(50)) {
                acc_.push_back({t, rnd64()});
                on_bus.insert(t);
            }
        }
        // other sources of requested tags
        for (int s = 0; s < SLOTS; s++) {
            for (int o = 0; o < OPS; o++) {
                const Opnd& op = slots[s].op[o];
                if (!slots[s].v || !op.v || op.tag == ZERO_TAG) continue;
                if (pct(prof_.wb1_pct) && (int)wb1_.size() < WB_PORTS && !wb1_has(op.tag))
                    wb1_.push_back({op.tag, rnd64()});
                if (pct(prof_.cache_pct) && !cache_.count(op.tag)) cache_[op.tag] = {rnd64()};
                if (pct(prof_.queue_pct) && !queue_.count(op.tag)) queue_[op.tag] = rnd64();
            }
        }
    }

    // the cache: use-based entries and fill entries
    bool cached(uint32_t tag, uint64_t* data) {
        auto c = cache_.find(tag);
        if (c != cache_.end()) {
            *data = c->second.data;
            return true;
        }
        for (auto& f : fills_) {
            if (f.valid && f.tag == tag && std::find(frees_.begin(), frees_.end(), tag) == frees_.end()) {
                *data = f.data;
                return true;
            }
        }
        return false;
    }

    bool wb1_has(uint32_t tag) {
        for (auto& w : wb1_)
            if (w.first == tag) return true;
        return false;
    }

    void drive(Slot* slots) {
        clear_inputs();
        uint32_t valid = 0, retry = 0;
        for (int s = 0; s < SLOTS; s++) {
            if (slots[s].v) valid |= 1u << s;
            if (slots[s].retry) retry |= 1u << s;
            setf(dut_->op_tid, s * THREAD_W, THREAD_W, (uint64_t)slots[s].tid);
            for (int o = 0; o < OPS; o++) {
                int i = s * OPS + o;
                setf(dut_->op_opnd_valid, i, 1, slots[s].op[o].v);
                setf(dut_->op_tag, i * TAG_W, TAG_W, slots[s].op[o].tag);
                setf(dut_->op_hint, i * 2, 2, (uint64_t)slots[s].op[o].hint);
            }
        }
        dut_->op_valid = valid;
        dut_->op_retry = retry;
        uint32_t av = 0;
        for (int k = 0; k < (int)acc_.size(); k++) {
            av |= 1u << k;
            setf(dut_->wb_acc_tag, k * TAG_W, TAG_W, acc_[k].first);
        }
        // In a quarter of the cycles without an accepted result the buffer
        // is not ready and the valid bits carry noise, which must be ignored.
        uint64_t noise_state = (uint64_t)cycle_ * 2 + 1;
        const uint64_t noise = redir_mix(noise_state);
        const bool ready = av != 0 || noise % 4 != 0;
        dut_->wb_ready = ready;
        dut_->wb_valid = ready ? av : (uint32_t)(noise >> 8) & ((1u << WB_PORTS) - 1);
        uint32_t wv = 0;
        for (int k = 0; k < (int)wb1_.size(); k++) {
            wv |= 1u << k;
            setf(dut_->wb_wb1_tag, k * TAG_W, TAG_W, wb1_[k].first);
            setf(dut_->wb_wb1_data, k * 64, 64, wb1_[k].second);
        }
        // unused WB1 lanes carry junk
        for (int k = (int)wb1_.size(); k < WB_PORTS; k++) {
            setf(dut_->wb_wb1_tag, k * TAG_W, TAG_W, random_tag());
            setf(dut_->wb_wb1_data, k * 64, 64, rnd64());
        }
        dut_->wb_wb1_valid = wv;
        dut_->pm_bank_rd_ok = rdok_;
        uint32_t fv = 0;
        for (int r = 0; r < (int)frees_.size() && r < RL_SLOTS; r++) {
            fv |= 1u << r;
            setf(dut_->al_free_tag, r * TAG_W, TAG_W, frees_[r]);
        }
        dut_->al_free_valid = fv;
        for (uint32_t t = 0; t < (1u << TAG_W); t++) setf(dut_->al_written, (int)t, 1, written_[t]);
        bool act[NUM_THREADS];
        for (int t = 0; t < NUM_THREADS; t++) act[t] = (redir_ >> t) & 1;
        const RedirPorts redir = redir_encode(act, NUM_THREADS, NUM_CKPTS, CKPT_W, 20, (uint64_t)cycle_ * 2);
        dut_->redir_valid = redir.valid;
        dut_->redir_kind = redir.kind;
        dut_->redir_ckpt = redir.ckpt;
        dut_->ck_thread_live = redir.live;
    }

    // Cache and queue answer the lookup tags the arbiter drives
    void answer_lookups() {
        for (int i = 0; i < OPNDS; i++) {
            uint32_t rt = (uint32_t)getf(dut_->ra_rc_tag, i * TAG_W, TAG_W);
            uint32_t qt = (uint32_t)getf(dut_->ra_wq_tag, i * TAG_W, TAG_W);
            uint64_t cd = 0;
            bool ch = cached(rt, &cd);
            setf(dut_->rc_hit, i, 1, ch);
            setf(dut_->rc_data, i * 64, 64, ch ? cd : rnd64());
            auto q = queue_.find(qt);
            setf(dut_->wb_wq_hit, i, 1, q != queue_.end());
            setf(dut_->wb_wq_data, i * 64, 64, q != queue_.end() ? q->second : rnd64());
        }
        // bank read in R1 from the registered port addresses, and the
        // register file's select of each operand's port
        for (int b = 0; b < NUM_BANKS; b++) {
            for (int p = 0; p < RD_PORTS; p++) {
                int k = b * RD_PORTS + p;
                bool en = getf(dut_->ra_rd_en, k, 1);
                int e = (int)getf(dut_->ra_rd_entry, k * ENTRY_W, ENTRY_W);
                port_data_[k] = (en && e < BANK_REGS) ? mem_[b * 64 + e] : rnd64();
            }
        }
        for (int i = 0; i < OPNDS; i++)
            setf(dut_->rf_opnd_data, i * 64, 64, port_data_[getf(dut_->ra_opnd_sel, i * PORT_SEL_W, PORT_SEL_W)]);
    }

    // Value of fill lane f, read on the port it names
    uint64_t fill_value(int f) { return port_data_[getf(dut_->ra_fill_sel, f * PORT_SEL_W, PORT_SEL_W)]; }

    // REFERENCE MODEL OF ONE R0 CYCLE
    Expect model(Slot* slots) {
        Expect x;
        x.valid = true;
        x.served.assign(OPNDS, false);
        x.served_cache.assign(OPNDS, false);
        x.tag.assign(OPNDS, 0);
        x.rd_en.assign(NUM_BANKS * RD_PORTS, false);
        x.rd_entry.assign(NUM_BANKS * RD_PORTS, 0);
        x.fill_valid.assign(FP_FILLS, false);
        x.fill_tag.assign(FP_FILLS, 0);
        x.fill_tid.assign(FP_FILLS, 0);
        x.data_valid.assign(OPNDS, false);
        x.src.assign(OPNDS, S_NONE);
        x.early.assign(OPNDS, 0);
        x.bus_data.assign(OPNDS, 0);
        x.bank_data.assign(OPNDS, 0);
        for (int s = 0; s < SLOTS; s++) x.slots[s] = slots[s];

        // source of every operand
        for (int s = 0; s < SLOTS; s++) {
            for (int o = 0; o < OPS; o++) {
                int i = s * OPS + o;
                const Opnd& op = slots[s].op[o];
                x.tag[i] = op.tag;
                if (!slots[s].v || !op.v) continue;
                x.ev_req++;
                int src;
                if (op.hint == HINT_EXEC) {
                    src = S_EXEC;
                } else if (op.tag == ZERO_TAG) {
                    src = S_ZERO;
                } else if (op.hint == HINT_BUS) {
                    src = S_BUS;
                    bool hit = false;
                    for (auto& a : acc_)
                        if (a.first == op.tag) {
                            hit = true;
                            x.bus_data[i] = a.second;
                        }
                    if (!hit) x.replay |= 1u << s;
                } else if (wb1_has(op.tag)) {
                    src = S_WB1;
                    for (auto& w : wb1_)
                        if (w.first == op.tag) x.early[i] = w.second;
                } else if (cached(op.tag, &x.early[i])) {
                    src = S_CACHE;
                } else if (queue_.count(op.tag)) {
                    src = S_QUEUE;
                    x.early[i] = queue_[op.tag];
                } else if ((rdok_ >> bank_of(op.tag)) & 1) {
                    src = S_BANK;
                } else {
                    src = S_BLOCKED;
                    x.replay |= 1u << s;
                    x.bank_req |= 1u << bank_of(op.tag);
                }
                if (op.hint != HINT_EXEC && op.hint != HINT_BUS && op.tag != ZERO_TAG &&
                    !wb1_has(op.tag) && !written_[op.tag])
                    x.err = true;
                x.src[i] = src;
            }
        }

        // slot order: retried first, then from the rotation pointer on
        int pointer = since_reset_ % ROT_STEPS;
        std::vector<int> order;
        for (int pass = 0; pass < 4; pass++) {
            bool want_retry = pass < 2;
            bool want_after = (pass % 2) == 0;
            for (int s = 0; s < SLOTS; s++) {
                if (slots[s].retry == want_retry && (s >= pointer) == want_after) order.push_back(s);
            }
        }

        // ports: first two tags of a bank in that order, later readers share
        std::vector<std::vector<uint32_t>> granted(NUM_BANKS);
        std::vector<bool> got(OPNDS, false);
        std::vector<int> port_of(OPNDS, -1);
        for (int s : order) {
            for (int o = 0; o < OPS; o++) {
                int i = s * OPS + o;
                if (x.src[i] != S_BANK) continue;
                uint32_t t = slots[s].op[o].tag;
                auto& g = granted[bank_of(t)];
                int found = -1;
                for (int k = 0; k < (int)g.size(); k++)
                    if (g[k] == t) found = k;
                if (found < 0 && (int)g.size() < RD_PORTS) {
                    g.push_back(t);
                    found = (int)g.size() - 1;
                }
                if (found >= 0) {
                    got[i] = true;
                    port_of[i] = found;
                } else {
                    x.replay |= 1u << s;
                }
            }
        }
        for (int b = 0; b < NUM_BANKS; b++) {
            for (int k = 0; k < (int)granted[b].size(); k++) {
                x.rd_en[b * RD_PORTS + k] = true;
                x.rd_entry[b * RD_PORTS + k] = entry_of(granted[b][k]);
                x.ev_array++;
            }
        }

        // first attempts of three-source micro-ops, which the cache checks
        // against the slot rule
        if (IS_FP) {
            for (int s = 0; s < SLOTS; s++) {
                const Slot& sl = slots[s];
                if (sl.v && !sl.retry && sl.op[0].v && sl.op[1].v && sl.op[2].v) x.fill_first |= 1u << s;
            }
        }

        // split FP slots fill what they read
        if (IS_FP) {
            for (int s = 0; s < SLOTS; s++) {
                const Slot& sl = slots[s];
                if (!sl.v) continue;
                bool split = true;
                for (int o = 0; o < 3; o++) split &= (x.src[s * 3 + o] == S_BANK);
                if (!split) continue;
                uint32_t a = sl.op[0].tag, b = sl.op[1].tag, c = sl.op[2].tag;
                if (!(bank_of(a) == bank_of(b) && bank_of(a) == bank_of(c) && a != b && a != c && b != c))
                    continue;
                int f = s * 2;
                for (int o = 0; o < 3; o++) {
                    if (!got[s * 3 + o]) continue;
                    bool freed = false;
                    for (uint32_t ft : frees_) freed |= (ft == sl.op[o].tag);
                    x.fill_valid[f] = !freed;
                    x.fill_tag[f] = sl.op[o].tag;
                    x.fill_tid[f] = sl.tid;
                    f++;
                }
            }
        }

        // delivery
        for (int s = 0; s < SLOTS; s++) {
            if (!slots[s].v) continue;
            bool rep = (x.replay >> s) & 1;
            if (rep) x.ev_replay++;
            for (int o = 0; o < OPS; o++) {
                int i = s * OPS + o;
                if (x.src[i] == S_NONE || rep) continue;
                bool zero = slots[s].op[o].tag == ZERO_TAG;
                x.served[i] = !zero;
                x.served_cache[i] = x.src[i] == S_CACHE;
                x.data_valid[i] = x.src[i] != S_EXEC;
                if (!zero && (x.src[i] == S_EXEC || x.src[i] == S_BUS || x.src[i] == S_WB1)) x.ev_bypass++;
                if (x.src[i] == S_CACHE) x.ev_cache++;
                if (x.src[i] == S_QUEUE) x.ev_queue++;
            }
        }
        // a replayed slot's hits are not served, so the fill hold stays
        for (int s = 0; s < SLOTS; s++) {
            if (!((x.replay >> s) & 1)) continue;
            for (int o = 0; o < OPS; o++) {
                x.served[s * OPS + o] = false;
                x.served_cache[s * OPS + o] = false;
            }
        }
        return x;
    }

    // CHECKS
    void check_r1(Expect& x) {
        uint32_t replay = (uint32_t)getf(dut_->op_replay, 0, SLOTS);
        uint32_t bank_req = (uint32_t)getf(dut_->ra_bank_req, 0, NUM_BANKS);
        if (!x.valid) {
            if (replay || getf(dut_->ra_rd_en, 0, NUM_BANKS * RD_PORTS) ||
                getf(dut_->ra_served_valid, 0, OPNDS) || getf(dut_->ra_fill_valid, 0, FP_FILLS) || bank_req ||
                dut_->ra_err_novalue || getf(dut_->ra_fill_first, 0, FP_FILLS / 2))
                fail("R1 activity with no request");
            return;
        }
        if (replay != x.replay) fail("replay %x expected %x", replay, x.replay);
        if (bank_req != x.bank_req) fail("bank request %x expected %x", bank_req, x.bank_req);
        if ((bool)dut_->ra_err_novalue != x.err) fail("no-value error %d expected %d", dut_->ra_err_novalue, x.err);
        uint32_t first = (uint32_t)getf(dut_->ra_fill_first, 0, FP_FILLS / 2);
        if (first != x.fill_first) fail("first attempt flags %x expected %x", first, x.fill_first);
        for (int k = 0; k < NUM_BANKS * RD_PORTS; k++) {
            bool en = getf(dut_->ra_rd_en, k, 1);
            int e = (int)getf(dut_->ra_rd_entry, k * ENTRY_W, ENTRY_W);
            if (en != x.rd_en[k]) fail("bank %d port %d enable %d expected %d", k / 2, k % 2, en, (int)x.rd_en[k]);
            else if (en && e != x.rd_entry[k])
                fail("bank %d port %d entry %d expected %d", k / 2, k % 2, e, x.rd_entry[k]);
        }
        for (int i = 0; i < OPNDS; i++) {
            bool sv = getf(dut_->ra_served_valid, i, 1);
            bool sc = getf(dut_->ra_served_cache, i, 1);
            if (sv != x.served[i]) fail("operand %d served %d expected %d", i, sv, (int)x.served[i]);
            if (sc != x.served_cache[i]) fail("operand %d served from cache %d expected %d", i, sc, (int)x.served_cache[i]);
            if (sv && getf(dut_->ra_served_tag, i * TAG_W, TAG_W) != x.tag[i]) fail("operand %d served tag", i);
        }
        for (int f = 0; f < FP_FILLS; f++) {
            bool fv = getf(dut_->ra_fill_valid, f, 1);
            if (fv != x.fill_valid[f]) {
                fail("fill %d valid %d expected %d", f, fv, (int)x.fill_valid[f]);
            } else if (fv) {
                uint32_t t = (uint32_t)getf(dut_->ra_fill_tag, f * TAG_W, TAG_W);
                if (t != x.fill_tag[f]) fail("fill %d tag %x expected %x", f, t, x.fill_tag[f]);
                if ((int)getf(dut_->ra_fill_tid, f * THREAD_W, THREAD_W) != x.fill_tid[f]) fail("fill %d thread", f);
                uint64_t d = fill_value(f);
                uint64_t want = mem_[bank_of(t) * 64 + entry_of(t)];
                if (d != want) fail("fill %d data %016llx expected %016llx", f, (unsigned long long)d, (unsigned long long)want);
                fills_seen_++;
            }
        }
        // the bank value delivered is the one read in R1
        for (int i = 0; i < OPNDS; i++)
            if (x.src[i] == S_BANK) x.bank_data[i] = mem_[bank_of(x.tag[i]) * 64 + entry_of(x.tag[i])];
        // the bus-hinted value now sits in WB1
    }

    void check_r2(const Expect& x) {
        uint64_t dv = getf(dut_->op_data_valid, 0, OPNDS);
        if (!x.valid) {
            if (dv) fail("R2 data with no request");
            if (dut_->ra_ev_req || dut_->ra_ev_array || dut_->ra_ev_bypass || dut_->ra_ev_cache ||
                dut_->ra_ev_queue || dut_->ra_ev_replay)
                fail("events with no request");
            return;
        }
        for (int i = 0; i < OPNDS; i++) {
            bool v = (dv >> i) & 1;
            if (v != x.data_valid[i]) {
                fail("operand %d data valid %d expected %d (source %d)", i, v, (int)x.data_valid[i], x.src[i]);
                continue;
            }
            if (!v) continue;
            uint64_t d = getf(dut_->op_data, i * 64, 64);
            uint64_t want = 0;
            switch (x.src[i]) {
                case S_ZERO: want = 0; break;
                case S_BUS: want = x.bus_data[i]; break;
                case S_BANK: want = x.bank_data[i]; break;
                default: want = x.early[i]; break;
            }
            if (d != want)
                fail("operand %d data %016llx expected %016llx (source %d)", i, (unsigned long long)d,
                     (unsigned long long)want, x.src[i]);
            delivered_[x.src[i]]++;
        }
        if ((int)dut_->ra_ev_req != x.ev_req) fail("request events %d expected %d", dut_->ra_ev_req, x.ev_req);
        if ((int)dut_->ra_ev_array != x.ev_array) fail("array events %d expected %d", dut_->ra_ev_array, x.ev_array);
        if ((int)dut_->ra_ev_bypass != x.ev_bypass) fail("bypass events %d expected %d", dut_->ra_ev_bypass, x.ev_bypass);
        if ((int)dut_->ra_ev_cache != x.ev_cache) fail("cache events %d expected %d", dut_->ra_ev_cache, x.ev_cache);
        if ((int)dut_->ra_ev_queue != x.ev_queue) fail("queue events %d expected %d", dut_->ra_ev_queue, x.ev_queue);
        if ((int)dut_->ra_ev_replay != x.ev_replay) fail("replay events %d expected %d", dut_->ra_ev_replay, x.ev_replay);
    }

    // ONE CYCLE
    // slots: the requests of this cycle; the caller may have set directed ones
    void step(Slot* slots, bool random_sources) {
        if (random_sources) place_sources(slots);
        drive(slots);
        dut_->clk = 0;
        dut_->eval();
        answer_lookups();
        dut_->eval();

        check_r1(exp1_);
        check_r2(exp2_);
        Expect x = model(slots);

        // issue side: a replay seen now is retried two cycles after its attempt
        uint32_t replay = (uint32_t)getf(dut_->op_replay, 0, SLOTS);
        for (int s = 0; s < SLOTS; s++) {
            if (exp1_.valid && ((replay >> s) & 1)) {
                Slot r = exp1_.slots[s];
                r.retry = true;
                attempts_[r.uop]++;
                pending_[s] = r;
            } else if (exp1_.valid && exp1_.slots[s].v) {
                int n = attempts_[exp1_.slots[s].uop] + 1;
                attempts_.erase(exp1_.slots[s].uop);
                if (n > max_attempts_) max_attempts_ = n;
            }
        }
        for (int s = 0; s < SLOTS; s++) {
            if (slots[s].v && attempts_.count(slots[s].uop) &&
                attempts_[slots[s].uop] + 1 > ATTEMPT_BOUND && prof_.check_bound)
                fail("slot %d micro-op %d on attempt %d, bound %d", s, slots[s].uop,
                     attempts_[slots[s].uop] + 1, ATTEMPT_BOUND);
        }

        // state at the clock edge
        edge_updates();
        dut_->clk = 1;
        dut_->eval();
        exp2_ = exp1_;
        exp1_ = x;
        cycle_++;
        since_reset_++;
    }

    void edge_updates() {
        // frees take the register out of the cache and the queue
        std::set<uint32_t> freed(frees_.begin(), frees_.end());
        for (uint32_t t : freed) {
            cache_.erase(t);
            queue_.erase(t);
        }
        std::vector<bool> kept_at_start(FP_FILLS / 2 + 1, false);
        for (int f = 0; f < FP_FILLS; f++) kept_at_start[f / 2] = kept_at_start[f / 2] || fills_[f].valid;
        for (auto& f : fills_)
            if (f.valid && freed.count(f.tag)) f.valid = false;
        // a redirect releases the fills of its thread; a first attempt that
        // finds its slot keeping fills takes the slot over
        std::vector<bool> takeover(FP_FILLS / 2 + 1, false);
        for (int s = 0; s < FP_FILLS / 2; s++) {
            for (int k = 0; k < 2; k++) {
                FillEntry& f = fills_[s * 2 + k];
                if (f.valid && ((redir_ >> f.tid) & 1)) f.valid = false;
            }
            takeover[s] = kept_at_start[s] && getf(dut_->ra_fill_first, s, 1);
            if (takeover[s]) {
                takeovers_++;
                fills_[s * 2].valid = fills_[s * 2 + 1].valid = false;
            }
        }
        const uint32_t redir_recent = redir_ | redir_q1_ | redir_q2_;
        redir_q2_ = redir_q1_;
        redir_q1_ = redir_;
        // a slot's fills are released when its three operands are served
        // and their tags cover every fill the slot keeps
        for (int s = 0; s < FP_FILLS / 2; s++) {
            bool all = true, kept = false;
            for (int o = 0; o < 3; o++) all = all && getf(dut_->ra_served_valid, s * 3 + o, 1);
            for (int k = 0; k < 2; k++) {
                FillEntry& f = fills_[s * 2 + k];
                if (!f.valid) continue;
                kept = true;
                bool seen = false;
                for (int o = 0; o < 3; o++)
                    seen = seen || getf(dut_->ra_served_tag, (s * 3 + o) * TAG_W, TAG_W) == f.tag;
                all = all && seen;
            }
            if (kept && all) {
                fills_[s * 2].valid = false;
                fills_[s * 2 + 1].valid = false;
            }
        }
        // fills, taken only into a slot that kept none at the start of the
        // cycle, and dropped when freed in the same cycle
        for (int f = 0; f < FP_FILLS; f++) {
            if (!getf(dut_->ra_fill_valid, f, 1)) continue;
            uint32_t t = (uint32_t)getf(dut_->ra_fill_tag, f * TAG_W, TAG_W);
            if (freed.count(t)) {
                fills_dropped_++;
                continue;
            }
            int tid = (int)getf(dut_->ra_fill_tid, f * THREAD_W, THREAD_W);
            if ((redir_recent >> tid) & 1) {
                fills_late_++;
                continue;
            }
            if (kept_at_start[f / 2] && !takeover[f / 2]) {
                fills_refused_++;
                continue;
            }
            fills_[f] = {true, t, fill_value(f), tid};
        }
        // replacement and drain, also of entries hit in this cycle
        for (int n = 0; n < prof_.churn; n++) {
            if (!cache_.empty() && pct(50)) {
                auto it = cache_.begin();
                std::advance(it, rng_() % cache_.size());
                cache_.erase(it);
            }
            if (!queue_.empty() && pct(50)) {
                auto it = queue_.begin();
                std::advance(it, rng_() % queue_.size());
                queue_.erase(it);
            }
        }
        // bank writes
        for (int n = 0; n < 2; n++) mem_[rint(0, NUM_BANKS - 1) * 64 + rint(0, BANK_REGS - 1)] = rnd64();
        // WB1 holds this cycle's accepted results
        wb1_ = acc_;
        acc_.clear();
    }

    // random next-cycle conditions
    void roll_conditions(Slot* slots) {
        rdok_ = (1u << NUM_BANKS) - 1;
        for (int b = 0; b < NUM_BANKS; b++)
            if (pct(prof_.rdok_off_pct)) rdok_ &= ~(1u << b);
        frees_.clear();
        if (prof_.free_pct) {
            for (int s = 0; s < SLOTS; s++)
                for (int o = 0; o < OPS; o++)
                    if (slots[s].v && slots[s].op[o].v && slots[s].op[o].tag != ZERO_TAG && pct(prof_.free_pct) &&
                        (int)frees_.size() < RL_SLOTS)
                        frees_.push_back(slots[s].op[o].tag);
            // frees of the registers requested one cycle earlier
            for (int s = 0; s < SLOTS && exp1_.valid; s++)
                for (int o = 0; o < OPS; o++)
                    if (exp1_.slots[s].v && pct(prof_.free_pct) && (int)frees_.size() < RL_SLOTS &&
                        exp1_.slots[s].op[o].tag != ZERO_TAG)
                        frees_.push_back(exp1_.slots[s].op[o].tag);
        }
        // the cache and the queue drop a freed register in the cycle of the free
        for (uint32_t t : frees_) {
            cache_.erase(t);
            queue_.erase(t);
        }
        if (prof_.written_off_pct) {
            for (int n = 0; n < 4; n++) {
                uint32_t t = random_tag();
                written_[t] = !pct(prof_.written_off_pct * 4);
            }
        }
    }

    void random_cycle() {
        Slot slots[8];
        uint32_t shown = (uint32_t)getf(dut_->op_replay, 0, SLOTS);
        for (int s = 0; s < SLOTS; s++) {
            if (pending_[s].v && prof_.cut_in_pct && pct(prof_.cut_in_pct)) {
                // the waiting micro-op steps aside for a new one and retries later
                if (deferred_[s].v) attempts_.erase(deferred_[s].uop);
                deferred_[s] = pending_[s];
                slots[s] = new_slot(s);
            } else if (!pending_[s].v && deferred_[s].v) {
                slots[s] = deferred_[s];
                deferred_[s] = Slot();
            } else if (pending_[s].v && pct(prof_.retry_prompt_pct)) {
                slots[s] = pending_[s];
            } else {
                // a micro-op dropped by the issue side is taken as squashed,
                // which releases its slot's fills as a redirect would
                if (pending_[s].v) {
                    attempts_.erase(pending_[s].uop);
                    if (IS_FP) fills_[s * 2].valid = fills_[s * 2 + 1].valid = false;
                }
                slots[s] = new_slot(s);
                // the issue rule: while a replayed three-source micro-op
                // waits in the slot, a new micro-op there has two sources
                bool waits = exp1_.valid && ((shown >> s) & 1) && exp1_.slots[s].v && exp1_.slots[s].op[0].v &&
                             exp1_.slots[s].op[1].v && exp1_.slots[s].op[2].v;
                if (IS_FP && prof_.follow_rule && waits) slots[s].op[2].v = false;
            }
            pending_[s] = Slot();
        }
        roll_conditions(slots);
        step(slots, true);
    }

    // finish the pipeline with idle cycles
    void drain() {
        Slot idle[8];
        for (int c = 0; c < 3; c++) {
            acc_.clear();
            frees_.clear();
            for (auto& p : pending_) p = Slot();
            step(idle, false);
        }
    }

    Valp_rdarb* dut_;
    std::string name_;
    std::mt19937 rng_;
    Profile prof_;
    int cycle_ = 0;
    int since_reset_ = 0;
    int errors_ = 0;
    int next_uop_ = 0;
    int max_attempts_ = 0;
    int fills_seen_ = 0;
    int fills_dropped_ = 0;
    int fills_refused_ = 0;  // slot still kept the fills of another micro-op
    int fills_late_ = 0;     // fills of a thread redirected in the last three cycles
    int takeovers_ = 0;      // slots taken over by a first attempt
    uint32_t redir_ = 0;     // redirects of this cycle, by thread
    uint32_t redir_q1_ = 0;
    uint32_t redir_q2_ = 0;
    std::map<int, int> delivered_;
    std::map<int, int> attempts_;  // replays so far of micro-ops in flight
    Expect exp1_, exp2_;
    std::vector<uint64_t> mem_;
    uint64_t port_data_[NUM_BANKS * RD_PORTS] = {};
    std::vector<bool> written_;
    std::vector<std::pair<uint32_t, uint64_t>> acc_, wb1_;
    std::map<uint32_t, CacheEntry> cache_;
    std::vector<FillEntry> fills_ = std::vector<FillEntry>(FP_FILLS);
    std::map<uint32_t, uint64_t> queue_;
    std::vector<uint32_t> frees_;
    uint32_t rdok_ = (1u << NUM_BANKS) - 1;
    std::vector<Slot> pending_;
    std::vector<Slot> deferred_ = std::vector<Slot>(8);
};

// CASES
static bool finish(Bench& b, const std::string& name, bool extra_ok, const char* why) {
    if (!extra_ok) {
        fprintf(stderr, "[%s] %s\n", name.c_str(), why);
        b.errors_++;
    }
    printf("%s %s (cycles %d, errors %d, max attempts %d, fills %d, fills dropped %d, refused %d, "
           "taken over %d)\n",
           b.errors_ ? "FAIL" : "PASS", name.c_str(), b.cycle_, b.errors_, b.max_attempts_, b.fills_seen_,
           b.fills_dropped_, b.fills_refused_, b.takeovers_);
    return b.errors_ == 0;
}

static Slot make_slot(int tid, std::initializer_list<std::pair<uint32_t, int>> ops, bool retry = false) {
    Slot s;
    s.v = true;
    s.tid = tid;
    s.retry = retry;
    int o = 0;
    for (auto& p : ops) {
        s.op[o].v = true;
        s.op[o].tag = p.first;
        s.op[o].hint = p.second;
        o++;
    }
    return s;
}

static uint32_t mk(int bank, int entry) { return ((uint32_t)bank << ENTRY_W) | (uint32_t)entry; }

static bool run_case(const std::string& cls, const std::string& what, uint32_t seed) {
    std::string name = cls + "_" + what;
    Profile p;
    int cycles = 4000;

    if (what == "random_mix") {
        cycles = 20000;
    } else if (what == "heavy_conflicts") {
        p.bank_lo = 0;
        p.bank_hi = 1;
        p.entry_span = 12;
        p.slot_pct = 100;
        p.opnd_pct = 100;
        p.bus_pct = 0;
        p.exec_pct = 0;
        p.zero_pct = 0;
        p.wb1_pct = p.cache_pct = p.queue_pct = 0;
    } else if (what == "same_tag_sharing") {
        p.bank_lo = 0;
        p.bank_hi = 1;
        p.entry_span = 2;
        p.slot_pct = 100;
        p.opnd_pct = 100;
        p.zero_pct = 0;
        p.bus_pct = p.exec_pct = 0;
    } else if (what == "bus_hints") {
        p.bus_pct = 60;
        p.bus_match_pct = 50;
        p.bus_noise = 3;
    } else if (what == "blocked_banks") {
        p.rdok_off_pct = 20;
    } else if (what == "novalue") {
        p.written_off_pct = 20;
    } else if (what == "bounded_retry") {
        p.bank_lo = 0;
        p.bank_hi = 0;
        p.entry_span = BANK_REGS;
        p.slot_pct = 100;
        p.opnd_pct = 100;
        p.bus_pct = p.exec_pct = p.zero_pct = 0;
        p.wb1_pct = p.cache_pct = p.queue_pct = 0;
        p.churn = 0;
        p.retry_prompt_pct = 100;
        p.retry_random_pct = 0;
        p.split_pct = IS_FP ? 50 : 0;
        p.bus_noise = 0;
        p.follow_rule = true;
        p.check_bound = true;
    } else if (what == "split_fill") {
        p.split_pct = 70;
        p.bank_lo = 0;
        p.bank_hi = 1;
        p.bus_pct = p.exec_pct = p.zero_pct = 0;
        p.wb1_pct = p.cache_pct = p.queue_pct = 0;
        p.churn = 4;
        p.retry_prompt_pct = 100;
        p.retry_random_pct = 0;
        p.follow_rule = true;
        p.check_bound = true;
    } else if (what == "split_back_to_back" || what == "split_cache_off" || what == "split_squash") {
        // three-source micro-ops in every slot and every cycle the rule
        // allows, all sources of a micro-op in one bank, retried two cycles
        // after each attempt (so the oldest first)
        p.split_pct = 100;
        p.slot_pct = 100;
        p.bank_lo = 0;
        p.bank_hi = what == "split_back_to_back" ? 0 : 1;
        p.bus_pct = p.exec_pct = p.zero_pct = 0;
        p.wb1_pct = p.queue_pct = 0;
        p.cache_pct = what == "split_cache_off" ? 0 : 20;  // cached sources, or none
        p.churn = what == "split_cache_off" ? 0 : 4;
        p.bus_noise = 0;
        p.retry_prompt_pct = what == "split_squash" ? 70 : 100;
        p.retry_random_pct = 0;
        p.follow_rule = true;
        p.check_bound = true;
    } else if (what == "slot_takeover") {
        // new three-source micro-ops cut in ahead of waiting retries
        p.split_pct = 80;
        p.slot_pct = 100;
        p.bank_lo = 0;
        p.bank_hi = 1;
        p.bus_pct = p.exec_pct = p.zero_pct = 0;
        p.wb1_pct = p.queue_pct = 0;
        p.cache_pct = 10;
        p.churn = 2;
        p.bus_noise = 0;
        p.retry_prompt_pct = 100;
        p.retry_random_pct = 0;
        p.cut_in_pct = 30;
    } else if (what == "redirect_retry") {
        // directed below
    } else if (what == "frees_racing_fills") {
        p.split_pct = 80;
        p.bank_lo = 0;
        p.bank_hi = 0;
        p.bus_pct = p.exec_pct = p.zero_pct = 0;
        p.free_pct = 8;
        p.churn = 0;
    } else if (what == "reset_mid_traffic" || what == "first_cycle_after_reset" || what == "source_order" ||
               what == "replaced_in_r0") {
        // directed below
    } else {
        printf("FAIL %s (unknown case)\n", name.c_str());
        return false;
    }

    Bench b(name, seed, p);
    b.clear_inputs();
    b.reset(3, true);

    if (what == "first_cycle_after_reset") {
        // every source kind on the first cycle after reset
        for (int round = 0; round < 20; round++) {
            Slot s[8];
            for (int k = 0; k < SLOTS; k++) s[k] = b.new_slot(k);
            b.roll_conditions(s);
            b.step(s, true);
            b.drain();
            b.reset(1 + round % 3, true);
        }
        return finish(b, name, b.delivered_.size() >= 3, "too few source kinds seen");
    }

    if (what == "reset_mid_traffic") {
        for (int round = 0; round < 30; round++) {
            int n = b.rint(1, 60);
            for (int c = 0; c < n; c++) b.random_cycle();
            b.reset(b.rint(1, 4), true);
        }
        b.drain();
        return finish(b, name, true, "");
    }

    if (what == "redirect_retry") {
        // A three-source micro-op of thread 0 with its sources in one bank,
        // retried in its slot two cycles after each attempt, while thread 0
        // is redirected in every cycle by younger branches. The cache keeps
        // none of its fills until the redirects stop, so it is replayed far
        // more often than the bound, which counts from the first attempt
        // clear of redirects.
        Slot u = make_slot(0, {{mk(0, 1), HINT_NONE}, {mk(0, 2), HINT_NONE}, {mk(0, 3), HINT_NONE}});
        u.uop = 1000000;
        b.cache_.clear();
        b.queue_.clear();
        const int stop = 6 * ATTEMPT_BOUND;
        int attempts = 0, clear_attempts = 0;
        bool served = false;
        for (int c = 0; c < stop + 4 * ATTEMPT_BOUND && !served; c++) {
            b.redir_ = c < stop ? 1u : 0u;
            Slot s[8];
            if (c % 2 == 0) {
                s[0] = u;
                s[0].retry = attempts > 0;
                attempts++;
                if (c >= stop + 2) clear_attempts++;
            }
            b.acc_.clear();
            b.wb1_.clear();
            b.frees_.clear();
            b.pending_[0] = Slot();
            b.step(s, false);
            if (c % 2 == 1 && attempts > 0 && !b.pending_[0].v) served = true;
        }
        b.redir_ = 0;
        b.pending_[0] = Slot();
        b.drain();
        bool ok = served && attempts > ATTEMPT_BOUND && clear_attempts <= ATTEMPT_BOUND;
        if (!ok)
            fprintf(stderr, "[%s] served %d after %d attempts, %d clear of redirects\n", name.c_str(), served,
                    attempts, clear_attempts);
        return finish(b, name, ok, "not served within the bound once the redirects stopped");
    }

    if (what == "source_order") {
        // one tag in WB1, the cache and the queue: WB1 wins, then cache, then queue
        uint32_t t = mk(1, 3);
        for (int level = 0; level < 4; level++) {
            Slot s[8];
            s[0] = make_slot(0, {{t, HINT_NONE}});
            b.acc_.clear();
            b.wb1_.clear();
            b.cache_.clear();
            b.queue_.clear();
            if (level < 1) b.wb1_.push_back({t, 0x1111});
            if (level < 2) b.cache_[t] = {0x2222};
            if (level < 3) b.queue_[t] = 0x3333;
            b.step(s, false);
            Slot idle[8];
            b.step(idle, false);
            b.step(idle, false);
        }
        // zero tag with each hint, execution hint on a cached tag
        {
            Slot s[8];
            s[0] = make_slot(0, {{ZERO_TAG, HINT_NONE}, {ZERO_TAG, HINT_BUS}});
            if (SLOTS > 1) s[1] = make_slot(0, {{ZERO_TAG, HINT_EXEC}, {t, HINT_EXEC}});
            b.cache_[t] = {0x4444};
            b.step(s, false);
            b.drain();
        }
        // bus hint with and without its result on the bus
        {
            Slot s[8];
            s[0] = make_slot(0, {{mk(2, 1), HINT_BUS}});
            b.acc_.push_back({mk(2, 1), 0x5555});
            b.step(s, false);
            s[0] = make_slot(0, {{mk(2, 2), HINT_BUS}});
            b.step(s, false);
            b.drain();
        }
        // same tag on every operand takes one port
        {
            Slot s[8];
            for (int k = 0; k < SLOTS; k++) {
                s[k].v = true;
                for (int o = 0; o < OPS; o++) s[k].op[o] = {true, mk(0, 5), HINT_NONE};
            }
            b.cache_.clear();
            b.queue_.clear();
            b.step(s, false);
            b.drain();
        }
        for (int c = 0; c < cycles; c++) b.random_cycle();
        b.drain();
        return finish(b, name, b.delivered_[S_WB1] && b.delivered_[S_CACHE] && b.delivered_[S_QUEUE] &&
                                   b.delivered_[S_BANK] && b.delivered_[S_ZERO] && b.delivered_[S_BUS],
                      "a source kind was never delivered");
    }

    if (what == "replaced_in_r0") {
        // every cache and queue entry is replaced or drained at the end of
        // the cycle that reads it
        Profile q = p;
        q.cache_pct = 40;
        q.queue_pct = 40;
        b.prof_ = q;
        for (int c = 0; c < cycles; c++) {
            b.random_cycle();
            b.cache_.clear();
            b.queue_.clear();
        }
        b.drain();
        return finish(b, name, b.delivered_[S_CACHE] > 100 && b.delivered_[S_QUEUE] > 100,
                      "too few cache or queue deliveries");
    }

    for (int c = 0; c < cycles; c++) b.random_cycle();
    b.drain();

    bool extra = true;
    const char* why = "";
    if (what == "split_fill" || what == "frees_racing_fills" || what == "split_back_to_back" ||
        what == "split_cache_off" || what == "split_squash") {
        extra = b.fills_seen_ > 50;
        why = "too few fills";
        if (what == "frees_racing_fills" && b.fills_dropped_ == 0) {
            extra = false;
            why = "no fill met a free in the cache";
        }
    }
    if (what == "slot_takeover") {
        extra = b.fills_seen_ > 50 && b.takeovers_ > 20;
        why = "too few fills or slot take-overs";
    }
    if (what == "split_back_to_back" && b.fills_refused_ != 0) {
        extra = false;
        why = "a fill of a micro-op that followed the issue rule was refused";
    }
    if (what == "bounded_retry" || what == "heavy_conflicts") {
        extra = b.max_attempts_ > 1;
        why = "no replay seen";
    }
    return finish(b, name, extra, why);
}

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    if (argc < 3) {
        fprintf(stderr, "usage: %s CASE SEED\n", argv[0]);
        return 2;
    }
    std::string cls = IS_FP ? "fp" : "int";
    bool ok = run_case(cls, argv[1], (uint32_t)strtoul(argv[2], nullptr, 0));
    return ok ? 0 : 1;
}
