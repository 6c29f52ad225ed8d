// Unit testbench of the writeback buffer and the register arrays of one class.
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <algorithm>
#include <type_traits>
#include <vector>

#include "Vwbuf_harness.h"
#include "verilated.h"
#include "unit_tb.h"

// BUILD CONSTANTS
// Sizes come from the build tables of the architecture, passed by run.sh.
#if !defined(CFG_NUM_BANKS) || !defined(CFG_BANK_W) || !defined(CFG_BANK_REGS) || \
    !defined(CFG_WB_PORTS) || !defined(CFG_OPNDS) || !defined(CFG_RL_SLOTS)
#error "build constants missing"
#endif

static const int NUM_BANKS = CFG_NUM_BANKS;
static const int BANK_W = CFG_BANK_W;
static const int ENTRY_W = 6;
static const int TAG_W = BANK_W + ENTRY_W;
static const int BANK_REGS = CFG_BANK_REGS;
static const int WB_PORTS = CFG_WB_PORTS;
static const int OPNDS = CFG_OPNDS;
static const int RL_SLOTS = CFG_RL_SLOTS;
static const int OCC_W = 6;
static const int WQ_ENTRIES = 8;
static const int WR_PORTS = 2;
static const int RD_PORTS = 2;
static const int PORT_SEL_W = CFG_BANK_W + 1;
static const int DATA_W = 64;
static const int ZERO_TAG = (1 << TAG_W) - 1;

// BIT FIELDS
template <typename T>
static void put(T& sig, int lsb, int width, uint64_t value) { field_put(sig, lsb, width, value); }
template <typename T>
static uint64_t get(const T& sig, int lsb, int width) { return field_get(sig, lsb, width); }
template <typename T>
static void clear(T& sig) { field_clear(sig); }

static int bank_of(int tag) { return tag >> ENTRY_W; }
static int entry_of(int tag) { return tag & ((1 << ENTRY_W) - 1); }
static int make_tag(int bank, int entry) { return (bank << ENTRY_W) | entry; }

// TEST CASES
struct CaseCfg {
    const char* name;
    int cycles;
    int bus_pct;         // chance that a bus lane carries a result
    int target_bank;     // -1: any bank
    int retain_pct;      // per cycle, chance that one bank starts retention
    int gate_pct;        // per cycle, chance that an idle bank is gated
    int free_pct;        // per cycle, chance of a free burst
    int free_queued_pct; // chance that a free picks a queued tag
    int exit_delay;      // retained bank exit, cycles after its request
    int reset_every;     // 0: no reset in mid-traffic
    int zero_pct;        // chance that a lane names the zero register
};

static const CaseCfg CASES[] = {
    {"random_mix", 4000, 60, -1, 2, 2, 30, 20, 3, 0, 1},
    {"one_bank_flood", 3000, 100, 0, 0, 0, 100, 0, 0, 0, 0},
    {"closed_bank_then_open", 3000, 90, 1, 0, 0, 25, 0, 40, 0, 0},
    {"waking_bank", 3000, 70, -1, 0, 8, 30, 10, 2, 0, 0},
    {"free_queued", 3000, 80, -1, 6, 0, 60, 80, 12, 0, 0},
    {"reset_mid_traffic", 3000, 80, -1, 2, 2, 30, 20, 3, 397, 0},
    {"first_cycle_after_reset", 1500, 100, -1, 1, 1, 30, 20, 2, 41, 0},
    {"write_unpowered", 0, 0, -1, 0, 0, 0, 0, 0, 0, 0},
};

// REFERENCE MODEL
enum RegState { REG_FREE, REG_AWAITING, REG_DONE, REG_HELD };

struct Reg {
    RegState state;
    uint64_t value;
    long alloc_cycle;
    long accept_cycle;
    long reuse_cycle;
};

// PW_CLOSE_LAST is the last closing cycle, in which the arrays take the
// writes of the cycle before and take no new ones.
enum PowerState { PW_ON, PW_CLOSING, PW_CLOSE_LAST, PW_RETAINED, PW_EXITING, PW_GATING, PW_GATED, PW_WAKING };

struct Bank {
    PowerState state;
    int timer;
    bool to_gate;
    long exit_at;  // retained bank leaves at this cycle, -1 if not asked
    bool draining; // emptied by frees so that it can be gated
};

struct Lane {
    int port;
    int tag;
    uint64_t value;
};

class Bench {
  public:
    Bench(const CaseCfg& cfg, uint32_t seed) : cfg_(cfg), rng_(seed) {
        dut_.reset(new Vwbuf_harness);
        regs_.resize(1 << TAG_W);
        banks_.resize(NUM_BANKS);
    }

    int run();
    int run_write_unpowered();

  private:
    const CaseCfg& cfg_;
    std::mt19937_64 rng_;
    std::unique_ptr<Vwbuf_harness> dut_;
    std::vector<Reg> regs_;
    std::vector<Bank> banks_;
    long cycle_ = 0;
    long errors_ = 0;
    long accepted_ = 0;
    long enqueued_ = 0;
    long ready_low_ = 0;
    long probes_ = 0;

    // Expectations for the current cycle, made in the cycle before. Ready is
    // checked against the queue occupancy seen this cycle, because which
    // entries drained in the cycle before is left free.
    int ready_need_ = -1;  // overflow of the last batch and the next, -1 after reset
    std::vector<Lane> exp_wb1_;
    std::vector<int> exp_count_;
    std::vector<std::set<int>> must_have_;
    std::vector<std::set<int>> may_have_;
    std::vector<std::set<int>> queued_;
    std::vector<std::set<int>> queued_prev_;  // drained entries reach the array a cycle later
    std::vector<int> exp_count_min_;
    bool first_after_reset_ = true;

    // Inputs of the current cycle
    std::vector<Lane> bus_;
    std::set<int> frees_;
    std::vector<int> awaiting_;

    int rand_int(int n) { return (int)(rng_() % (uint64_t)n); }
    bool chance(int pct) { return rand_int(100) < pct; }

    void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

    bool wr_ok(int b) const {
        return banks_[b].state == PW_ON || banks_[b].state == PW_CLOSING;
    }
    bool closing(int b) const {
        return banks_[b].state == PW_CLOSING || banks_[b].state == PW_CLOSE_LAST;
    }
    bool powered(int b) const { return wr_ok(b) || banks_[b].state == PW_CLOSE_LAST; }
    bool ack(int b) const {
        return !(banks_[b].state == PW_GATED || banks_[b].state == PW_WAKING);
    }
    bool iso(int b) const { return !powered(b); }
    bool allocatable(int b) const {
        return !banks_[b].draining && (banks_[b].state == PW_ON || banks_[b].state == PW_WAKING);
    }

    void tick();
    void apply_reset(int cycles);
    void model_reset();
    void choose_inputs();
    void drive_inputs();
    void check_outputs();
    void probe();
    void predict();
    void step_power();
    void drive_directed(int lane_tag, uint64_t lane_data, int free_tag, int awaiting_tag,
                        int unpowered_bank);
    uint64_t read_entry(int tag);
};

void Bench::error(const char* fmt, ...) {
    if (errors_ < 20) {
        va_list args;
        va_start(args, fmt);
        std::fprintf(stdout, "ERROR cycle %ld: ", cycle_);
        std::vfprintf(stdout, fmt, args);
        std::fprintf(stdout, "\n");
        va_end(args);
    }
    errors_++;
}

void Bench::tick() {
    // Ten time units per cycle, so checker messages name the cycle
    dut_->contextp()->timeInc(5);
    dut_->clk = 1;
    dut_->eval();
    dut_->contextp()->timeInc(5);
    dut_->clk = 0;
    dut_->eval();
}

void Bench::model_reset() {
    for (auto& reg : regs_) {
        reg.state = REG_FREE;
        reg.reuse_cycle = 0;
        reg.alloc_cycle = 0;
        reg.accept_cycle = 0;
        reg.value = 0;
    }
    // Every bank powers up through the wake sequence after reset
    for (auto& bank : banks_) {
        bank.state = PW_WAKING;
        bank.timer = 1 + rand_int(3);
        bank.to_gate = false;
        bank.exit_at = -1;
        bank.draining = false;
    }
    ready_need_ = -1;
    exp_wb1_.clear();
    exp_count_.assign(NUM_BANKS, 0);
    exp_count_min_.assign(NUM_BANKS, 0);
    queued_prev_.assign(NUM_BANKS, std::set<int>());
    must_have_.assign(NUM_BANKS, std::set<int>());
    may_have_.assign(NUM_BANKS, std::set<int>());
    queued_.assign(NUM_BANKS, std::set<int>());
    first_after_reset_ = true;
}

void Bench::apply_reset(int cycles) {
    dut_->rst_n = 0;
    dut_->eval();
    model_reset();
    for (int i = 0; i < cycles; i++) {
        // Nothing may be accepted while reset is asserted
        if (dut_->wb_ready) error("ready high in reset");
        bus_.clear();
        frees_.clear();
        awaiting_.assign(NUM_BANKS, 0);
        drive_inputs();
        put(dut_->wb_valid, 0, WB_PORTS, (1u << WB_PORTS) - 1);
        dut_->eval();
        tick();
    }
    dut_->rst_n = 1;
    dut_->eval();
}

void Bench::choose_inputs() {
    // ALLOCATION
    std::vector<int> free_tags;
    int awaiting_total = 0;
    for (int b = 0; b < NUM_BANKS; b++) {
        for (int e = 0; e < BANK_REGS; e++) {
            Reg& reg = regs_[make_tag(b, e)];
            if (reg.state == REG_HELD && reg.reuse_cycle <= cycle_) reg.state = REG_FREE;
            if (reg.state == REG_AWAITING) awaiting_total++;
            if (reg.state != REG_FREE || !allocatable(b)) continue;
            if (cfg_.target_bank >= 0 && b != cfg_.target_bank) continue;
            free_tags.push_back(make_tag(b, e));
        }
    }
    int allocs = awaiting_total < 3 * WB_PORTS ? RL_SLOTS : rand_int(RL_SLOTS + 1);
    for (int i = 0; i < allocs && !free_tags.empty(); i++) {
        int index = rand_int((int)free_tags.size());
        Reg& reg = regs_[free_tags[index]];
        free_tags[index] = free_tags.back();
        free_tags.pop_back();
        reg.state = REG_AWAITING;
        reg.alloc_cycle = cycle_;
    }

    // RESULTS
    // A result comes only for a register counted as awaiting in an earlier cycle
    bus_.clear();
    std::vector<int> ready_tags;
    for (int tag = 0; tag < (1 << TAG_W); tag++) {
        if (regs_[tag].state == REG_AWAITING && regs_[tag].alloc_cycle < cycle_) {
            ready_tags.push_back(tag);
        }
    }
    std::set<int> used;
    for (int port = 0; port < WB_PORTS; port++) {
        if (!chance(cfg_.bus_pct)) continue;
        if (chance(cfg_.zero_pct)) {
            bus_.push_back({port, ZERO_TAG, rng_()});
            continue;
        }
        if (ready_tags.empty()) continue;
        int pick = -1;
        for (int tries = 0; tries < 8 && pick < 0; tries++) {
            int tag = ready_tags[rand_int((int)ready_tags.size())];
            if (cfg_.target_bank >= 0 && bank_of(tag) != cfg_.target_bank && chance(80)) continue;
            if (!used.count(tag)) pick = tag;
        }
        if (pick < 0) continue;
        used.insert(pick);
        bus_.push_back({port, pick, rng_()});
    }

    // FREES
    frees_.clear();
    std::vector<int> done_tags;
    std::vector<int> drain_tags;
    for (int tag = 0; tag < (1 << TAG_W); tag++) {
        if (tag == ZERO_TAG || bank_of(tag) >= NUM_BANKS) continue;
        RegState state = regs_[tag].state;
        if (state == REG_DONE) done_tags.push_back(tag);
        if (banks_[bank_of(tag)].draining && (state == REG_DONE || state == REG_AWAITING)) {
            drain_tags.push_back(tag);
        }
    }
    if (chance(cfg_.free_pct)) {
        int count = 1 + rand_int(RL_SLOTS);
        for (int i = 0; i < count; i++) {
            int tag = -1;
            int kind = rand_int(100);
            if (kind < cfg_.free_queued_pct) {
                std::vector<int> queued;
                for (int b = 0; b < NUM_BANKS; b++)
                    for (int q : queued_[b]) queued.push_back(q);
                if (!queued.empty()) tag = queued[rand_int((int)queued.size())];
            } else if (kind < cfg_.free_queued_pct + 10 && !exp_wb1_.empty()) {
                tag = exp_wb1_[rand_int((int)exp_wb1_.size())].tag;
            } else if (kind < cfg_.free_queued_pct + 40 && !drain_tags.empty()) {
                tag = drain_tags[rand_int((int)drain_tags.size())];
            } else if (kind < 97 && !done_tags.empty()) {
                tag = done_tags[rand_int((int)done_tags.size())];
            } else {
                int candidate = make_tag(rand_int(NUM_BANKS), rand_int(BANK_REGS));
                if (regs_[candidate].state == REG_AWAITING) tag = candidate;
            }
            if (tag < 0 || tag == ZERO_TAG) continue;
            if (regs_[tag].state != REG_DONE && regs_[tag].state != REG_AWAITING) continue;
            // A result is never presented after its register is released, and
            // the free follows the release, so a free never meets its result
            // on the bus.
            bool on_bus = false;
            for (const Lane& lane : bus_) on_bus |= lane.tag == tag;
            if (on_bus) continue;
            frees_.insert(tag);
        }
    }

    // AWAITING COUNTS
    awaiting_.assign(NUM_BANKS, 0);
    for (int tag = 0; tag < (1 << TAG_W); tag++) {
        if (tag != ZERO_TAG && bank_of(tag) < NUM_BANKS && regs_[tag].state == REG_AWAITING) {
            awaiting_[bank_of(tag)]++;
        }
    }
}

void Bench::drive_inputs() {
    clear(dut_->wb_valid);
    clear(dut_->wb_tag);
    clear(dut_->wb_data);
    for (const Lane& lane : bus_) {
        put(dut_->wb_valid, lane.port, 1, 1);
        put(dut_->wb_tag, lane.port * TAG_W, TAG_W, lane.tag);
        put(dut_->wb_data, lane.port * DATA_W, DATA_W, lane.value);
    }
    clear(dut_->al_free_valid);
    clear(dut_->al_free_tag);
    int slot = 0;
    for (int tag : frees_) {
        put(dut_->al_free_valid, slot, 1, 1);
        put(dut_->al_free_tag, slot * TAG_W, TAG_W, tag);
        slot++;
    }
    clear(dut_->al_bank_awaiting);
    clear(dut_->pm_bank_wr_ok);
    clear(dut_->pm_bank_closing);
    clear(dut_->pm_bank_on);
    clear(dut_->pm_switch_ack);
    clear(dut_->pm_iso);
    for (int b = 0; b < NUM_BANKS; b++) {
        put(dut_->al_bank_awaiting, b * OCC_W, OCC_W, awaiting_.empty() ? 0 : awaiting_[b]);
        put(dut_->pm_bank_wr_ok, b, 1, wr_ok(b));
        put(dut_->pm_bank_closing, b, 1, closing(b));
        put(dut_->pm_bank_on, b, 1, powered(b));
        put(dut_->pm_switch_ack, b, 1, ack(b));
        put(dut_->pm_iso, b, 1, iso(b));
    }
    clear(dut_->ra_wq_tag);
    clear(dut_->ra_rd_en);
    clear(dut_->ra_rd_entry);
}

void Bench::check_outputs() {
    // WB1 STAGE
    uint64_t valid = get(dut_->wb_wb1_valid, 0, WB_PORTS);
    uint64_t exp_valid = 0;
    for (const Lane& lane : exp_wb1_) {
        exp_valid |= 1ull << lane.port;
        uint64_t tag = get(dut_->wb_wb1_tag, lane.port * TAG_W, TAG_W);
        uint64_t data = get(dut_->wb_wb1_data, lane.port * DATA_W, DATA_W);
        if ((int)tag != lane.tag || data != lane.value) {
            error("WB1 lane %d holds tag %" PRIu64 ", model tag %d", lane.port, tag, lane.tag);
        }
    }
    if (valid != exp_valid) error("WB1 valid 0x%" PRIx64 ", model 0x%" PRIx64, valid, exp_valid);
}

void Bench::probe() {
    // QUEUE LOOKUP OF EVERY TAG
    std::vector<int> tags;
    for (int b = 0; b < NUM_BANKS; b++)
        for (int e = 0; e < (1 << ENTRY_W); e++) tags.push_back(make_tag(b, e));
    if (NUM_BANKS < (1 << BANK_W)) tags.push_back(ZERO_TAG);

    std::vector<std::set<int>> seen(NUM_BANKS);
    for (size_t base = 0; base < tags.size(); base += OPNDS) {
        clear(dut_->ra_wq_tag);
        for (int k = 0; k < OPNDS && base + k < tags.size(); k++) {
            put(dut_->ra_wq_tag, k * TAG_W, TAG_W, tags[base + k]);
        }
        dut_->eval();
        for (int k = 0; k < OPNDS && base + k < tags.size(); k++) {
            int tag = tags[base + k];
            if (!get(dut_->wb_wq_hit, k, 1)) continue;
            uint64_t data = get(dut_->wb_wq_data, k * DATA_W, DATA_W);
            const Reg& reg = regs_[tag];
            if (reg.state != REG_DONE || reg.accept_cycle > cycle_ - 2) {
                error("queue hit on tag %d, which holds no queued result", tag);
            } else if (data != reg.value) {
                error("queue data of tag %d is 0x%016" PRIx64 ", model 0x%016" PRIx64, tag, data,
                      reg.value);
            }
            if (tag != ZERO_TAG) seen[bank_of(tag)].insert(tag);
        }
    }
    clear(dut_->ra_wq_tag);

    // QUEUE CONTENTS PER BANK
    // Which entries of one bank drain first is left free, so the observed set
    // must lie between what had to stay and what could stay.
    uint64_t bank_req = get(dut_->wb_bank_req, 0, NUM_BANKS);
    for (int b = 0; b < NUM_BANKS; b++) {
        if ((int)seen[b].size() < exp_count_min_[b] || (int)seen[b].size() > exp_count_[b]) {
            error("bank %d has %zu queued results, model %d to %d", b, seen[b].size(), exp_count_min_[b],
                  exp_count_[b]);
        }
        for (int tag : must_have_[b]) {
            if (!seen[b].count(tag)) error("tag %d was not queued", tag);
        }
        for (int tag : seen[b]) {
            if (!may_have_[b].count(tag)) error("tag %d is queued but should not be", tag);
        }
        if (((bank_req >> b) & 1) != (uint64_t)!seen[b].empty()) {
            error("wb_bank_req[%d] %d with %zu queued", b, (int)((bank_req >> b) & 1), seen[b].size());
        }
        queued_prev_[b] = queued_[b];
        queued_[b] = seen[b];
    }

    // READY
    int seen_total = 0;
    for (int b = 0; b < NUM_BANKS; b++) seen_total += (int)seen[b].size();
    bool exp_ready = ready_need_ >= 0 && seen_total + ready_need_ <= WQ_ENTRIES;
    if ((bool)dut_->wb_ready != exp_ready) {
        error("wb_ready %d, model %d with %d queued", (int)dut_->wb_ready, exp_ready, seen_total);
    }
    if (!dut_->wb_ready) ready_low_++;

    // BANK READS OF EVERY WRITTEN RESULT NOT IN THE QUEUE
    // A result written from WB1 is in the array from the third cycle after
    // the bus, and a drained entry from the second cycle after it left the
    // queue. Until then it sits in the write register of the arrays.
    std::vector<std::vector<int>> pending(NUM_BANKS);
    for (int b = 0; b < NUM_BANKS; b++) {
        if (iso(b)) continue;  // checked again once the bank is back on
        for (int e = 0; e < BANK_REGS; e++) {
            int tag = make_tag(b, e);
            const Reg& reg = regs_[tag];
            if (reg.state == REG_DONE && reg.accept_cycle <= cycle_ - 3 && !seen[b].count(tag) &&
                !queued_prev_[b].count(tag)) {
                pending[b].push_back(tag);
            }
        }
    }
    bool more = true;
    size_t round = 0;
    while (more) {
        more = false;
        clear(dut_->ra_rd_en);
        clear(dut_->ra_rd_entry);
        for (int b = 0; b < NUM_BANKS; b++) {
            for (int p = 0; p < RD_PORTS; p++) {
                size_t index = round * RD_PORTS + p;
                if (index >= pending[b].size()) continue;
                put(dut_->ra_rd_en, b * RD_PORTS + p, 1, 1);
                put(dut_->ra_rd_entry, (b * RD_PORTS + p) * ENTRY_W, ENTRY_W,
                    entry_of(pending[b][index]));
                more = true;
            }
        }
        if (!more) break;
        for (int b = 0; b < NUM_BANKS; b++) {
            for (int p = 0; p < RD_PORTS; p++) {
                size_t index = round * RD_PORTS + p;
                if (index >= pending[b].size()) continue;
                int tag = pending[b][index];
                // the arrays hand out one port per operand, so each port is
                // read through operand 0 in turn
                put(dut_->ra_opnd_sel, 0, PORT_SEL_W, b * RD_PORTS + p);
                dut_->eval();
                uint64_t data = get(dut_->rf_opnd_data, 0, DATA_W);
                probes_++;
                if (data != regs_[tag].value) {
                    error("bank read of tag %d is 0x%016" PRIx64 ", model 0x%016" PRIx64, tag, data,
                          regs_[tag].value);
                }
            }
        }
        round++;
    }
    clear(dut_->ra_rd_en);
    clear(dut_->ra_rd_entry);
    dut_->eval();
}

void Bench::predict() {
    bool ready = dut_->wb_ready;

    // WB1 BATCH THIS CYCLE, WRITES AND QUEUE
    // A free cancels no write. A freed result in WB1 still takes its port,
    // and a freed queue entry may still drain in the free's cycle, but
    // neither is queued or kept after it.
    std::vector<std::vector<int>> wb1(NUM_BANKS);
    for (const Lane& lane : exp_wb1_) wb1[bank_of(lane.tag)].push_back(lane.tag);
    int occupancy = 0;
    for (int b = 0; b < NUM_BANKS; b++) {
        int eligible = 0;
        int freed = 0;
        std::set<int> kept;
        for (int tag : queued_[b]) {
            bool newer = false;
            for (int t : wb1[b]) newer |= (t == tag);
            if (newer) continue;
            eligible++;
            if (frees_.count(tag)) freed++;
            else kept.insert(tag);
        }
        int written = 0;
        int drained = 0;
        must_have_[b].clear();
        if (wr_ok(b)) {
            written = std::min((int)wb1[b].size(), WR_PORTS);
            drained = std::min(eligible, WR_PORTS - written);
        }
        for (size_t i = written; i < wb1[b].size(); i++) {
            if (!frees_.count(wb1[b][i])) must_have_[b].insert(wb1[b][i]);
        }
        // Which entries drain is free, so the kept count lies in a range
        int kept_most = (int)kept.size() - std::max(0, drained - freed);
        int kept_least = (int)kept.size() - std::min(drained, (int)kept.size());
        exp_count_[b] = kept_most + (int)must_have_[b].size();
        exp_count_min_[b] = kept_least + (int)must_have_[b].size();
        enqueued_ += (long)must_have_[b].size();
        may_have_[b] = kept;
        for (int tag : must_have_[b]) may_have_[b].insert(tag);
        occupancy += exp_count_[b];
    }
    if (occupancy > WQ_ENTRIES) error("queue needs %d entries", occupancy);

    // READY FOR THE NEXT CYCLE
    int over = 0;
    std::vector<int> per_bank(NUM_BANKS, 0);
    std::vector<Lane> next_wb1;
    for (const Lane& lane : bus_) {
        if (!ready || lane.tag == ZERO_TAG) continue;
        int b = bank_of(lane.tag);
        bool safe = wr_ok(b) && !closing(b);
        if (!safe || per_bank[b] >= WR_PORTS) over++;
        per_bank[b]++;
        next_wb1.push_back(lane);
    }
    int unsafe_awaiting = 0;
    for (int b = 0; b < NUM_BANKS; b++) {
        if (!(wr_ok(b) && !closing(b))) unsafe_awaiting += awaiting_[b];
    }
    int worst = std::max(WB_PORTS - WR_PORTS, std::min(WB_PORTS, unsafe_awaiting));
    ready_need_ = over + worst;

    // REGISTER STATES AT THE EDGE
    for (const Lane& lane : next_wb1) {
        Reg& reg = regs_[lane.tag];
        reg.state = REG_DONE;
        reg.value = lane.value;
        reg.accept_cycle = cycle_;
        accepted_++;
    }
    for (int tag : frees_) {
        regs_[tag].state = REG_HELD;
        regs_[tag].reuse_cycle = cycle_ + 2;
    }
    exp_wb1_ = next_wb1;
}

void Bench::step_power() {
    for (int b = 0; b < NUM_BANKS; b++) {
        Bank& bank = banks_[b];
        bool requested = !queued_[b].empty();
        switch (bank.state) {
            case PW_ON: {
                bool idle = true;
                for (int e = 0; e < BANK_REGS && idle; e++) {
                    RegState s = regs_[make_tag(b, e)].state;
                    idle = s != REG_AWAITING && s != REG_DONE;
                }
                for (const Lane& lane : exp_wb1_) idle &= bank_of(lane.tag) != b;
                idle &= queued_[b].empty();
                if (!bank.draining && b != cfg_.target_bank && chance(cfg_.gate_pct)) {
                    bool other = false;
                    for (const Bank& any : banks_) other |= any.draining || any.state != PW_ON;
                    bank.draining = !other;
                }
                if (idle && bank.draining) {
                    bank.draining = false;
                    bank.state = PW_CLOSING;
                    bank.to_gate = true;
                    bank.timer = 2 + rand_int(2);
                } else if (idle && b != cfg_.target_bank && chance(cfg_.gate_pct)) {
                    bank.state = PW_CLOSING;
                    bank.to_gate = true;
                    bank.timer = 2 + rand_int(2);
                } else if (chance(cfg_.retain_pct) ||
                           (cfg_.target_bank == (int)b && cfg_.exit_delay > 20 && chance(3))) {
                    bank.state = PW_CLOSING;
                    bank.to_gate = false;
                    bank.timer = 2 + rand_int(2);
                }
                break;
            }
            case PW_CLOSING:
                if (--bank.timer <= 0) bank.state = PW_CLOSE_LAST;
                break;
            case PW_CLOSE_LAST:
                bank.state = bank.to_gate ? PW_GATING : PW_RETAINED;
                bank.timer = 1;
                bank.exit_at = -1;
                break;
            case PW_RETAINED:
                if (requested && bank.exit_at < 0) bank.exit_at = cycle_ + rand_int(cfg_.exit_delay + 1);
                if ((bank.exit_at >= 0 && cycle_ >= bank.exit_at) || chance(2)) {
                    bank.state = PW_EXITING;
                    bank.timer = 1 + rand_int(2);
                }
                break;
            case PW_EXITING:
                if (--bank.timer <= 0) bank.state = PW_ON;
                break;
            case PW_GATING:
                bank.state = PW_GATED;
                break;
            case PW_GATED:
                if (chance(10)) {
                    bank.state = PW_WAKING;
                    bank.timer = 2 + rand_int(6);
                }
                break;
            case PW_WAKING:
                if (--bank.timer <= 0) bank.state = PW_ON;
                break;
        }
    }
}

int Bench::run() {
    dut_->clk = 0;
    dut_->rst_n = 1;
    bus_.clear();
    frees_.clear();
    awaiting_.assign(NUM_BANKS, 0);
    drive_inputs();
    dut_->eval();
    apply_reset(3);

    for (cycle_ = 0; cycle_ < cfg_.cycles; cycle_++) {
        if (cfg_.reset_every > 0 && cycle_ > 0 && cycle_ % cfg_.reset_every == 0) {
            apply_reset(1 + rand_int(3));
        }
        choose_inputs();
        if (first_after_reset_) {
            // Present results, frees and lookups in the first cycle after reset
            for (int port = 0; port < WB_PORTS; port++) {
                bool taken = false;
                for (const Lane& lane : bus_) taken |= lane.port == port;
                if (!taken) bus_.push_back({port, make_tag(rand_int(NUM_BANKS), rand_int(BANK_REGS)), rng_()});
            }
            for (Lane& lane : bus_) {
                if (lane.tag != ZERO_TAG && regs_[lane.tag].state != REG_AWAITING) {
                    regs_[lane.tag].state = REG_AWAITING;
                    regs_[lane.tag].alloc_cycle = cycle_ - 1;
                    awaiting_[bank_of(lane.tag)]++;
                }
            }
        }
        drive_inputs();
        dut_->eval();
        check_outputs();
        if (first_after_reset_ && dut_->wb_ready) error("ready high in the first cycle after reset");
        probe();
        predict();
        step_power();
        first_after_reset_ = false;
        tick();
    }
    dut_->final();
    if (dut_->contextp()->gotError()) {
        std::printf("assertion failures reported above\n");
        errors_++;
    }

    std::printf("%s: cycles %d accepted %ld queued %ld ready-low %ld bank-reads %ld errors %ld\n",
                cfg_.name, cfg_.cycles, accepted_, enqueued_, ready_low_, probes_, errors_);
    if (accepted_ == 0 || probes_ == 0) {
        std::printf("no traffic checked\n");
        return 1;
    }
    return errors_ == 0 ? 0 : 1;
}

// WRITE TO A BANK THAT IS NOT POWERED
// Error injection: the bank keeps its write enable and acknowledge while
// pm_bank_on is low. The arrays document such a write as lost and the checker
// flags it, so the entry must still read back the value written before.
void Bench::drive_directed(int lane_tag, uint64_t lane_data, int free_tag, int awaiting_tag,
                           int unpowered_bank) {
    bus_.clear();
    frees_.clear();
    awaiting_.assign(NUM_BANKS, 0);
    if (lane_tag >= 0) bus_.push_back({0, lane_tag, lane_data});
    if (free_tag >= 0) frees_.insert(free_tag);
    if (awaiting_tag >= 0) awaiting_[bank_of(awaiting_tag)] = 1;
    drive_inputs();
    if (unpowered_bank >= 0) put(dut_->pm_bank_on, unpowered_bank, 1, 0);
    dut_->eval();
}

uint64_t Bench::read_entry(int tag) {
    int b = bank_of(tag);
    clear(dut_->ra_rd_en);
    clear(dut_->ra_rd_entry);
    put(dut_->ra_rd_en, b * RD_PORTS, 1, 1);
    put(dut_->ra_rd_entry, b * RD_PORTS * ENTRY_W, ENTRY_W, entry_of(tag));
    put(dut_->ra_opnd_sel, 0, PORT_SEL_W, b * RD_PORTS);
    dut_->eval();
    uint64_t data = get(dut_->rf_opnd_data, 0, DATA_W);
    clear(dut_->ra_rd_en);
    clear(dut_->ra_rd_entry);
    dut_->eval();
    probes_++;
    return data;
}

int Bench::run_write_unpowered() {
    dut_->clk = 0;
    dut_->rst_n = 1;
    bus_.clear();
    frees_.clear();
    awaiting_.assign(NUM_BANKS, 0);
    drive_inputs();
    dut_->eval();
    apply_reset(3);
    for (auto& bank : banks_) bank.state = PW_ON;

    int bank = rand_int(NUM_BANKS);
    int tag = make_tag(bank, rand_int(BANK_REGS));
    uint64_t first = rng_();
    uint64_t second = ~first;

    // settle with every bank on and no traffic
    for (cycle_ = 0; cycle_ < 4; cycle_++) {
        drive_directed(-1, 0, -1, cycle_ == 3 ? tag : -1, -1);
        tick();
    }

    // FIRST RESULT, BANK POWERED
    drive_directed(-1, 0, -1, tag, -1);
    if (!dut_->wb_ready) error("wb_ready low with every bank on and an empty queue");
    drive_directed(tag, first, -1, -1, -1);
    tick();
    cycle_++;
    for (int i = 0; i < 3; i++, cycle_++) {
        drive_directed(-1, 0, -1, -1, -1);
        tick();
    }
    uint64_t data = read_entry(tag);
    if (data != first) {
        error("bank read of tag %d is 0x%016" PRIx64 " after a powered write, model 0x%016" PRIx64,
              tag, data, first);
    }
    accepted_++;
    if (dut_->contextp()->gotError()) error("assertion failure before the unpowered write");

    // FREE AND REALLOCATE
    drive_directed(-1, 0, tag, -1, -1);
    tick();
    cycle_++;
    for (int i = 0; i < 3; i++, cycle_++) {
        drive_directed(-1, 0, -1, i == 2 ? tag : -1, -1);
        tick();
    }

    // SECOND RESULT, WRITTEN IN WB1 WHILE pm_bank_on IS LOW
    drive_directed(-1, 0, -1, tag, -1);
    if (!dut_->wb_ready) error("wb_ready low before the second result");
    drive_directed(tag, second, -1, -1, bank);
    tick();
    cycle_++;
    drive_directed(-1, 0, -1, -1, bank);
    if (!get(dut_->wb_wb1_valid, 0, 1) || (int)get(dut_->wb_wb1_tag, 0, TAG_W) != tag) {
        error("the second result of tag %d is not in WB1", tag);
    }
    tick();
    cycle_++;
    drive_directed(-1, 0, -1, -1, bank);
    tick();
    cycle_++;
    accepted_++;

    // bank back on, nothing queued, old value kept
    drive_directed(-1, 0, -1, -1, -1);
    put(dut_->ra_wq_tag, 0, TAG_W, tag);
    dut_->eval();
    if (get(dut_->wb_wq_hit, 0, 1)) error("the second result of tag %d was queued, not written", tag);
    clear(dut_->ra_wq_tag);
    dut_->eval();
    data = read_entry(tag);
    if (data != first) {
        error("bank read of tag %d is 0x%016" PRIx64 " after an unpowered write, model 0x%016" PRIx64
              " (write lost)", tag, data, first);
    }
    tick();
    dut_->final();
    if (!dut_->contextp()->gotError()) error("the checker did not flag the unpowered write");

    std::printf("%s: bank %d tag %d accepted %ld bank-reads %ld errors %ld\n", cfg_.name, bank, tag,
                accepted_, probes_, errors_);
    return errors_ == 0 ? 0 : 1;
}

int main(int argc, char** argv) {
    if (argc < 3) {
        std::fprintf(stderr, "usage: %s CASE SEED\n", argv[0]);
        return 2;
    }
    const CaseCfg* cfg = nullptr;
    for (const CaseCfg& c : CASES) {
        if (std::strcmp(c.name, argv[1]) == 0) cfg = &c;
    }
    if (!cfg) {
        std::fprintf(stderr, "unknown case %s\n", argv[1]);
        return 2;
    }
    uint32_t seed = (uint32_t)std::strtoul(argv[2], nullptr, 0);

    std::setvbuf(stdout, nullptr, _IOLBF, 0);

    // Random initial state of every flop and array word
    Verilated::randReset(2);
    Verilated::randSeed(seed);
    Verilated::commandArgs(argc, argv);

    // A failed assertion is counted at the end, so the model checks keep running
    Verilated::fatalOnError(false);

    Bench bench(*cfg, seed);
    if (std::strcmp(cfg->name, "write_unpowered") == 0) return bench.run_write_unpowered();
    return bench.run();
}
