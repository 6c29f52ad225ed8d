#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_rename.h"
#include "verilated.h"
#include "unit_tb.h"

// BUILD CONSTANTS
#ifdef ALP_SMALL
static const int W = 4, T = 1, TAG_W = 8, NBANK = 4, INT_BR = 40, FP_BR = 32;
static const int NCKPT = 8, CKPT_W = 3, RESERVE = 0, WALK_STEPS = 16;
static const int INT_WB = 3, FP_WB = 2, RL = 4;
#else
static const int W = 8, T = 2, TAG_W = 9, NBANK = 8, INT_BR = 36, FP_BR = 32;
static const int NCKPT = 16, CKPT_W = 4, RESERVE = 2, WALK_STEPS = 8;
static const int INT_WB = 6, FP_WB = 3, RL = 8;
#endif
static const int NSRC = 3, LREG_W = 5, ENTRY_W = 6, CPG = 2, BRR = 2;
static const int COUNT_MAX = 7, CREDIT_MAX = 15, MAP_N = 64;
static const int ZERO = (1 << TAG_W) - 1;
static const int TAGS = 1 << TAG_W;

// BIT ACCESS
template <typename V>
static uint64_t gb(const V &v, int lo, int w) { return field_get(v, lo, w); }
template <typename V>
static void sb(V &v, int lo, int w, uint64_t x) { field_put(v, lo, w, x); }
template <typename V>
static void clr(V &v) { field_clear(v); }

// STIMULUS TYPES
struct Slot {
    bool v = false, dv = false, dfp = false;
    int dl = 0;
    bool sv[NSRC] = {}, sfp[NSRC] = {};
    int sl[NSRC] = {};
    bool mv = false, zr = false, br = false;
};
struct Group {
    uint64_t id = 0;
    int tid = 0;
    Slot s[W];
    bool move_en = true, zero_en = true;
};
struct OutSlot {
    bool v = false;
    int stag[NSRC];
    bool srdy[NSRC];
    bool dv = false;
    int dtag = ZERO, prev = ZERO;
    bool elim = false, ckv = false;
    int ckid = 0;
};
struct Expect {
    int tid = 0;
    OutSlot s[W];
    bool alloc_v[2][W] = {}, share_v[2][W] = {};
    int alloc_t[2][W] = {}, share_t[2][W] = {};
    bool use_v[2][W * NSRC] = {};
    int use_t[W * NSRC] = {};
    bool saturated = false;  // a move fell back to a copy on the count
    std::map<int, int> after;  // count after the group of each root and new register
    std::vector<int> move_roots;  // root of every counted move
    int chain_elims = 0;  // moves eliminated onto the new register of a failed move
    int chain_copies = 0;  // moves onto such a register that copy on the count
    Group g;
};

static int failures = 0;
static uint64_t cyc = 0;
#define CHECK(c, ...)                                                 \
    do {                                                              \
        if (!(c)) {                                                   \
            if (failures < 20) {                                      \
                printf("  cycle %llu: ", (unsigned long long)cyc);    \
                printf(__VA_ARGS__);                                  \
                printf("\n");                                         \
            }                                                         \
            failures++;                                               \
        }                                                             \
    } while (0)

// ALLOCATOR MODEL
// Events of a cycle (releases, and rename's events while its group is on the
// output register) are pending for one cycle and then stored. Rename sees the
// stored counts only. Candidates exclude the offers held from RN2 entry until
// the group's events are pending, and tags freed in the current cycle.
struct Alloc {
    int fp, bank_regs;
    int stored[TAGS], pend[TAGS], delta[TAGS];
    int unstored_inc[TAGS], pend_inc[TAGS], delta_inc[TAGS];  // rename increments not stored yet
    bool written[TAGS], held[TAGS], block[TAGS], valid_tag[TAGS];
    std::vector<int> offer, held_rn2, held_out;
    int rot = 0;
    void reset(int is_fp) {
        fp = is_fp;
        bank_regs = is_fp ? FP_BR : INT_BR;
        held_rn2.clear();
        held_out.clear();
        for (int t = 0; t < TAGS; t++) {
            stored[t] = pend[t] = delta[t] = 0;
            unstored_inc[t] = pend_inc[t] = delta_inc[t] = 0;
            written[t] = held[t] = block[t] = false;
            valid_tag[t] = (t != ZERO) && ((t >> ENTRY_W) < NBANK) &&
                           ((t & ((1 << ENTRY_W) - 1)) < bank_regs);
        }
        offer.clear();
    }
    int stored_word(int t) const {
        int c = stored[t];
        return c < 0 ? 0 : (c > 7 ? 7 : c);
    }
    // Count that the rename check starts from: stored, plus every rename
    // increment the allocator has not stored, with no release subtracted.
    int check_base(int t) const {
        if (t == ZERO) return 0;
        return stored_word(t) + unstored_inc[t];
    }
    void add_inc(int t) {
        delta[t]++;
        delta_inc[t]++;
    }
    void make_offer(int limit) {
        offer.clear();
        rot = (rot + 1) % NBANK;
        for (int bi = 0; bi < NBANK && (int)offer.size() < limit; bi++) {
            int b = (bi + rot) % NBANK, per = 0;
            for (int e = 0; e < bank_regs && per < 2 && (int)offer.size() < limit; e++) {
                int t = (b << ENTRY_W) | e;
                if (stored[t] + pend[t] == 0 && !held[t] && !block[t]) {
                    offer.push_back(t);
                    per++;
                }
            }
        }
    }
    int free_count() const {
        int n = 0;
        for (int t = 0; t < TAGS; t++)
            if (valid_tag[t] && stored[t] + pend[t] == 0) n++;
        return n;
    }
    // end of cycle
    void edge(bool took, const std::vector<int> &offered, bool rn2_out) {
        for (int t = 0; t < TAGS; t++) {
            int before = stored[t] + pend[t];
            stored[t] += pend[t];
            pend[t] = delta[t];
            delta[t] = 0;
            unstored_inc[t] -= pend_inc[t];
            pend_inc[t] = delta_inc[t];
            delta_inc[t] = 0;
            int after = stored[t] + pend[t];
            if (t != ZERO) {
                CHECK(after >= 0, "%s tag %d count below zero", fp ? "fp" : "int", t);
                CHECK(after <= COUNT_MAX, "%s tag %d count %d past the maximum", fp ? "fp" : "int", t,
                      after);
            }
            block[t] = (before > 0 && after == 0);
            held[t] = false;
        }
        held_out = rn2_out ? held_rn2 : std::vector<int>();
        held_rn2 = took ? offered : std::vector<int>();
        for (int t : held_rn2) held[t] = true;
        for (int t : held_out) held[t] = true;
    }
};

// REORDER BUFFER ENTRY
struct Uop {
    uint64_t uid;
    int tid;
    bool dv, fp;
    int lreg, tag, prev;
    bool alloc, done, br, ck_live;
    int ckid;
};

// SCENARIO KNOBS
struct Knobs {
    int cycles = 4000;
    int threads_mask = (1 << T) - 1;
    double p_slot = 0.95, p_dst = 0.8, p_fp = 0.25, p_src = 0.7, p_move = 0.15, p_zero = 0.05,
           p_branch = 0.08;
    int lregs = 10;
    double p_mispredict = 0.01, p_flush = 0.002;
    double p_commit = 0.9;
    double p_short_offer = 0.05;
    double p_toggle_en = 0.0;
    int credit_init = CREDIT_MAX, credit_delay_max = 2;
    int exec_min = 3, exec_span = 4;
    int reset_at = -1;
    bool hold_commit[2] = {false, false};
    bool sat_mispredict = false;  // mispredict whenever RN2 saturates
    bool full_groups = false;
    int flush_tid = 0;
    int measure_from = 200;
    int flush_every = 0;
    double p_branch_t[2] = {-1, -1};
    bool check_pick = false;  // both threads holding must alternate
    bool wait_sequence = false;  // thread 0's groups in order, then thread 1's
    bool turn_script = false;  // the groups of script in order, then the contested pair
    int turn_delay = 0;  // cycles from the last group of the script to the first returned credit
    int turn_tail = 2;  // groups of the script presented one a cycle from cycle A
    bool turn_resolve = false;  // resolve thread 1's youngest checkpoint in cycle R
    bool cover_check = false;  // a covered waiting group must enter RN2
    bool stray_rn2 = false;  // redirects that do not act while a group is in RN2
};

struct Bench {
    std::unique_ptr<Vtb_rename> top;
    std::mt19937_64 rng;
    Knobs k;
    std::vector<std::vector<Group>> directed;
    uint64_t next_gid = 1, next_uid = 1;

    // model state
    int map[2][MAP_N], commit_map[2][MAP_N], ckmap[1 << 5][MAP_N];
    Alloc al[2];
    std::deque<Group> accepted[2];
    bool rn2_valid = false;
    Group rn2_group;
    std::vector<int> rn2_offer[2];
    std::vector<int> rn2_base[2];  // check base of every tag, taken with the group
    bool ahead_valid = false;  // group in RN2 this cycle that goes on to the output
    int ahead_tid = 0;
    std::map<int, int> ahead_after;
    std::set<int> rn2_chained;  // roots the group in RN2 took from the group ahead
    std::map<int, int> rn2_ahead_after;  // their counts after the group ahead
    int rn2_ck[CPG];
    bool exp_valid = false;
    Expect exp;
    std::deque<Uop> rob[2];
    std::deque<std::pair<int, int>> squash_q;  // class, tag
    struct Result {
        uint64_t due, uid;
        int fp, tag, tid;
    };
    std::vector<Result> results;
    std::set<uint64_t> dead_uids;
    struct Live {
        int tid;
        uint64_t seq;
    };
    std::map<int, Live> live_ck;
    uint64_t ck_seq = 0;
    int credits_issue = 0, credits_dut = 0, grants_left = 0;
    std::deque<uint64_t> credit_returns;
    bool move_en = true, zero_en = true;
    bool proto_expect = false;

    // allocator hold register
    // The allocator loads the offer's tags into its own register in every
    // cycle, with no enable and no reset, and rename reads that copy in the
    // cycle after. Slots left out of the offer hold zero, as the offer port
    // was driven. The flops start from the zero tag pattern.
    int offer_tag[2][W];
    int held_tag[2][W];

    // measurements
    uint64_t uops_out = 0, groups_out[2] = {0, 0}, measure_cycles = 0, out_in_window[2] = {0, 0};
    uint64_t chained_checks = 0, chained_sats = 0;
    uint64_t chained_credits = 0;  // eliminations onto a root the group ahead left at COUNT_MAX
    uint64_t walk_cycles = 0, walk_other_out = 0, saturations = 0, sat_kills = 0, mispredicts = 0,
             flushes = 0, takes = 0;
    int walk_tid = -1;
    int min_free = NCKPT;
    uint64_t both_held_cycles = 0;

    // thread 1 behind a waiting thread 0
    uint64_t seq_t0_done = UINT64_MAX, seq_t1_cycles = 0, seq_ready_low = 0, seq_late = 0;
    std::map<uint64_t, uint64_t> accept_cycle;

    // contested checkpoints at a credit stall
    std::vector<std::pair<int, Group>> script;
    uint64_t turn_a = UINT64_MAX, turn_r = UINT64_MAX, turn_first_take = UINT64_MAX;
    uint64_t turn_takes_early = 0;
    int turn_first_tid = -1;
    bool cyc_of_a_seen = false;
    std::vector<int> turn_take_tid;  // thread taken in R+1, R+2, ..., or -1

    // checkpoints resolved or freed, with the cycle and the owner
    struct Freed {
        uint64_t cyc;
        int tid;
    };
    std::map<int, Freed> freed_ck;
    uint64_t cover_cycles = 0, cover_lost = 0;

    // moves onto the new register of a failed move, seen at the output
    uint64_t chain_elims_out = 0, chain_copies_out = 0;

    // redirects that do not act, driven while a group of the thread is in RN2
    uint64_t stray_reserved = 0, stray_mispredict = 0;
    std::set<uint64_t> stray_mis_cycles;

    // thread pick of the last cycle
    bool last_both_held = false, last_pick_valid = false;
    int last_pick_tid = 0;

    explicit Bench(uint64_t seed) : top(new Vtb_rename), rng(seed) {
        for (int c = 0; c < 2; c++)
            for (int i = 0; i < W; i++) {
                offer_tag[c][i] = 0;
                held_tag[c][i] = ZERO;
            }
    }

    bool coin(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
    int rnd(int n) { return (int)(rng() % (uint64_t)n); }

    void model_reset() {
        for (int t = 0; t < 2; t++)
            for (int e = 0; e < MAP_N; e++) map[t][e] = commit_map[t][e] = ZERO;
        al[0].reset(0);
        al[1].reset(1);
        for (int t = 0; t < 2; t++) {
            accepted[t].clear();
            rob[t].clear();
        }
        rn2_valid = exp_valid = ahead_valid = false;
        squash_q.clear();
        results.clear();
        live_ck.clear();
        credits_issue = 0;
        credits_dut = 0;
        grants_left = k.credit_init;
        credit_returns.clear();
        move_en = zero_en = true;
        proto_expect = false;
        last_both_held = last_pick_valid = false;
    }

    Group random_group(int tid) {
        Group g;
        g.tid = tid;
        g.id = next_gid++;
        for (int i = 0; i < W; i++) {
            Slot &s = g.s[i];
            s.v = k.full_groups || coin(k.p_slot);
            if (!s.v) continue;
            s.dv = coin(k.p_dst);
            s.dfp = coin(k.p_fp);
            s.dl = s.dfp ? rnd(k.lregs) : 1 + rnd(k.lregs);
            for (int j = 0; j < NSRC; j++) {
                s.sv[j] = coin(k.p_src);
                s.sfp[j] = coin(k.p_fp);
                s.sl[j] = s.sfp[j] ? rnd(k.lregs) : rnd(k.lregs + 1);
            }
            if (s.dv && coin(k.p_move)) {
                s.mv = true;
                s.sv[0] = true;
                if (coin(0.9)) s.sfp[0] = s.dfp;
                s.sl[0] = s.sfp[0] ? rnd(k.lregs) : rnd(k.lregs + 1);
            }
            s.zr = s.dv && !s.mv && coin(k.p_zero);
            s.br = coin(k.p_branch_t[tid] >= 0 ? k.p_branch_t[tid] : k.p_branch);
        }
        return g;
    }

    // A register allocated in the group starts at zero before its own count.
    std::map<int, bool> base_new;
    int base_of(int c, int tag) {
        if (base_new.count(tag | (c << 16))) return 0;
        return rn2_base[c].empty() ? al[c].check_base(tag) : rn2_base[c][tag];
    }

    // REFERENCE RENAME
    // Slot by slot on the thread map, so in-group order, chained moves and
    // the count check follow directly from the rules.
    bool ready_of(int fp, int tag, const std::set<int> &fresh, const std::vector<int> wb[2]) {
        if (tag == ZERO) return true;
        if (fresh.count(tag | (fp << 16))) return false;
        if (al[fp].written[tag]) return true;
        for (int t : wb[fp])
            if (t == tag) return true;
        return false;
    }
    Expect rename(const Group &g, const std::vector<int> offer[2], const int ck[CPG],
                  const std::vector<int> wb[2], bool commit) {
        Expect e;
        e.tid = g.tid;
        e.g = g;
        int m[MAP_N];
        memcpy(m, map[g.tid], sizeof(m));
        std::map<int, int> inc;
        std::set<int> fresh, roots, failed_new;
        base_new.clear();
        size_t next[2] = {0, 0};
        int nbr = 0;
        for (int i = 0; i < W; i++) {
            const Slot &s = g.s[i];
            OutSlot &o = e.s[i];
            for (int j = 0; j < NSRC; j++) {
                o.stag[j] = ZERO;
                o.srdy[j] = true;
            }
            o.v = s.v;
            if (!s.v) continue;
            for (int j = 0; j < NSRC; j++) {
                if (!s.sv[j]) continue;
                int idx = (s.sfp[j] << 5) | s.sl[j];
                o.stag[j] = m[idx];
                o.srdy[j] = ready_of(s.sfp[j], m[idx], fresh, wb);
                if (m[idx] != ZERO) {
                    e.use_v[s.sfp[j]][i * NSRC + j] = true;
                    e.use_t[i * NSRC + j] = m[idx];
                }
            }
            bool dv = s.dv && !(!s.dfp && s.dl == 0);
            if (dv) {
                int idx = (s.dfp << 5) | s.dl, c = s.dfp;
                o.dv = true;
                o.prev = m[idx];
                bool zero = s.zr && g.zero_en;
                bool move = !zero && s.mv && g.move_en && s.sv[0] && s.sfp[0] == s.dfp;
                int tag;
                if (move && o.stag[0] != ZERO) {
                    roots.insert(o.stag[0] | (c << 16));
                    e.move_roots.push_back(o.stag[0] | (c << 16));
                }
                if (zero) {
                    tag = ZERO;
                    o.elim = true;
                } else if (move && o.stag[0] == ZERO) {
                    tag = ZERO;
                    o.elim = true;
                } else if (move && base_of(c, o.stag[0]) + inc[o.stag[0] | (c << 16)] + 1 <= COUNT_MAX) {
                    tag = o.stag[0];
                    inc[tag | (c << 16)]++;
                    o.elim = true;
                    e.share_v[c][i] = true;
                    e.share_t[c][i] = tag;
                    if (failed_new.count(tag | (c << 16))) e.chain_elims++;
                } else {
                    if (move) e.saturated = true;
                    if (move && failed_new.count(o.stag[0] | (c << 16))) e.chain_copies++;
                    if (next[c] >= offer[c].size()) {
                        CHECK(false, "group %llu needs more candidates than the offer held",
                              (unsigned long long)g.id);
                        tag = ZERO;
                    } else {
                        tag = offer[c][next[c]++];
                    }
                    inc[tag | (c << 16)] = 1;
                    base_new[tag | (c << 16)] = true;
                    if (move) failed_new.insert(tag | (c << 16));
                    fresh.insert(tag | (c << 16));
                    e.alloc_v[c][i] = true;
                    e.alloc_t[c][i] = tag;
                }
                o.dtag = tag;
                m[idx] = tag;
            }
            if (s.br && nbr < CPG) {
                o.ckv = true;
                o.ckid = ck[nbr];
                if (commit) memcpy(ckmap[ck[nbr]], m, sizeof(m));
                nbr++;
            }
        }
        for (int key : roots) e.after[key] = base_of(key >> 16, key & 0xffff) + inc[key];
        for (auto &kv : base_new) e.after[kv.first] = inc[kv.first];
        if (commit) memcpy(map[g.tid], m, sizeof(m));
        return e;
    }

    // DUT PORT ACCESS
    void set_group(const Group &g) {
        auto &d = *top;
        clr(d.rn_in_slot_valid);
        clr(d.rn_in_dst_valid);
        clr(d.rn_in_dst_fp);
        clr(d.rn_in_dst_lreg);
        clr(d.rn_in_src_valid);
        clr(d.rn_in_src_fp);
        clr(d.rn_in_src_lreg);
        clr(d.rn_in_move);
        clr(d.rn_in_zero);
        clr(d.rn_in_branch);
        d.rn_in_tid = g.tid;
        for (int i = 0; i < W; i++) {
            const Slot &s = g.s[i];
            sb(d.rn_in_slot_valid, i, 1, s.v);
            sb(d.rn_in_dst_valid, i, 1, s.dv);
            sb(d.rn_in_dst_fp, i, 1, s.dfp);
            sb(d.rn_in_dst_lreg, i * LREG_W, LREG_W, s.dl);
            for (int j = 0; j < NSRC; j++) {
                sb(d.rn_in_src_valid, i * NSRC + j, 1, s.sv[j]);
                sb(d.rn_in_src_fp, i * NSRC + j, 1, s.sfp[j]);
                sb(d.rn_in_src_lreg, (i * NSRC + j) * LREG_W, LREG_W, s.sl[j]);
            }
            sb(d.rn_in_move, i, 1, s.mv);
            sb(d.rn_in_zero, i, 1, s.zr);
            sb(d.rn_in_branch, i, 1, s.br);
        }
    }

    void tick() {
        top->clk = 1;
        top->eval();
        for (int c = 0; c < 2; c++)
            for (int i = 0; i < W; i++) held_tag[c][i] = offer_tag[c][i];
        drive_held();
        top->clk = 0;
        top->eval();
    }

    void do_reset(int n) {
        top->rst_n = 0;
        for (int i = 0; i < n; i++) {
            clear_inputs();
            top->eval();
            CHECK(top->rn_in_ready == 0, "ready high in reset");
            CHECK(top->rn_out_valid == 0, "output valid in reset");
            tick();
        }
        model_reset();
        top->rst_n = 1;
    }

    void clear_inputs() {
        auto &d = *top;
        d.rn_in_valid = 0;
        d.rn_out_credit = 0;
        d.redir_valid = 0;
        d.redir_kind = 0;
        d.redir_ckpt = 0;
        d.br_valid = 0;
        d.br_ckpt = 0;
        d.rl_valid = 0;
        d.rl_commit = 0;
        d.rl_tid = 0;
        d.rl_fp = 0;
        clr(d.rl_lreg);
        clr(d.rl_tag);
        d.wb_int_acc_valid = 0;
        d.wb_fp_acc_valid = 0;
        clr(d.wb_int_acc_tag);
        clr(d.wb_fp_acc_tag);
        clr(d.al_int_cand_valid);
        clr(d.al_fp_cand_valid);
        for (int c = 0; c < 2; c++)
            for (int i = 0; i < W; i++) offer_tag[c][i] = 0;
        drive_held();
        clr(d.al_int_count);
        clr(d.al_fp_count);
        for (int t = 0; t < TAGS; t++) {
            sb(d.al_int_count, t * 3, 3, al[0].stored_word(t));
            sb(d.al_fp_count, t * 3, 3, al[1].stored_word(t));
        }
        clr(d.al_int_written);
        clr(d.al_fp_written);
        d.cs_move_en = move_en;
        d.cs_zero_en = zero_en;
    }

    void drive_held() {
        for (int i = 0; i < W; i++) {
            sb(top->al_int_held_tag, i * TAG_W, TAG_W, held_tag[0][i]);
            sb(top->al_fp_held_tag, i * TAG_W, TAG_W, held_tag[1][i]);
        }
    }

    // ONE CYCLE
    void cycle() {
        auto &d = *top;
        clear_inputs();
        if (k.p_toggle_en > 0 && coin(k.p_toggle_en)) move_en = !move_en;
        if (k.p_toggle_en > 0 && coin(k.p_toggle_en)) zero_en = !zero_en;
        d.cs_move_en = move_en;
        d.cs_zero_en = zero_en;

        // issue credits
        bool credit = false;
        if (k.turn_script) {
            // The first credits are granted at reset, and then none until
            // cycle R, from which one is returned every cycle that the
            // credit counter can hold it.
            if (grants_left > 0) {
                credit = true;
                grants_left--;
            } else if (cyc >= turn_r && credits_dut < CREDIT_MAX) {
                credit = true;
            }
        } else if (grants_left > 0) {
            credit = true;
            grants_left--;
        } else if (!credit_returns.empty() && credit_returns.front() <= cyc) {
            credit = true;
            credit_returns.pop_front();
        }
        d.rn_out_credit = credit;

        // results on the writeback bus
        std::vector<int> wb[2];
        std::vector<Result> keep;
        for (auto &r : results) {
            bool dead = dead_uids.count(r.uid);
            if (dead) continue;
            int ports = r.fp ? FP_WB : INT_WB;
            if (r.due <= cyc && (int)wb[r.fp].size() < ports) {
                wb[r.fp].push_back(r.tag);
                for (auto &u : rob[r.tid])
                    if (u.uid == r.uid) u.done = true;
            } else {
                keep.push_back(r);
            }
        }
        results.swap(keep);
        for (size_t i = 0; i < wb[0].size(); i++) {
            sb(d.wb_int_acc_valid, i, 1, 1);
            sb(d.wb_int_acc_tag, i * TAG_W, TAG_W, wb[0][i]);
        }
        for (size_t i = 0; i < wb[1].size(); i++) {
            sb(d.wb_fp_acc_valid, i, 1, 1);
            sb(d.wb_fp_acc_tag, i * TAG_W, TAG_W, wb[1][i]);
        }
        for (int t = 0; t < TAGS; t++) {
            if (al[0].written[t]) sb(d.al_int_written, t, 1, 1);
            if (al[1].written[t]) sb(d.al_fp_written, t, 1, 1);
        }

        // RN2 group seen by the model before redirects are chosen
        Expect pre;
        bool pre_sat = false;
        if (rn2_valid) {
            pre = rename(rn2_group, rn2_offer, rn2_ck, wb, false);
            pre_sat = pre.saturated;
        }

        // redirects
        int redir_kind[2] = {-1, -1}, redir_ck[2] = {0, 0};
        for (int t = 0; t < T; t++) {
            if (!((k.threads_mask >> t) & 1)) continue;
            bool want_mis = coin(k.p_mispredict) ||
                            (k.sat_mispredict && pre_sat && rn2_valid && rn2_group.tid == t);
            bool want_flush = coin(k.p_flush) || (k.flush_every > 0 && cyc > 0 &&
                                                        cyc % k.flush_every == 0 && k.flush_tid == t);
            if (want_flush) {
                redir_kind[t] = 1 + rnd(2);
            } else if (want_mis) {
                std::vector<int> cands;
                for (size_t i = 0; i < rob[t].size(); i++)
                    if (rob[t][i].br && rob[t][i].ck_live) cands.push_back((int)i);
                if (!cands.empty()) {
                    int i = cands[rnd((int)cands.size())];
                    redir_kind[t] = 0;
                    redir_ck[t] = rob[t][i].ckid;
                }
            }
            if (redir_kind[t] >= 0) {
                sb(d.redir_valid, t, 1, 1);
                sb(d.redir_kind, t * 2, 2, redir_kind[t]);
                sb(d.redir_ckpt, t * CKPT_W, CKPT_W, redir_ck[t]);
            } else if (k.stray_rn2 && rn2_valid && rn2_group.tid == t && coin(0.5)) {
                // Kind 3, or a mispredict naming a checkpoint that is neither
                // live for the thread nor freed in the last two cycles. Neither
                // acts, so the model keeps the group, and only the mispredict
                // raises the checkpoint error, one cycle later.
                std::vector<int> idle;
                for (int id = 0; id < NCKPT; id++) {
                    auto lv = live_ck.find(id);
                    auto fr = freed_ck.find(id);
                    bool live = lv != live_ck.end() && lv->second.tid == t;
                    bool recent = fr != freed_ck.end() && fr->second.cyc + 2 >= cyc;
                    if (!live && !recent) idle.push_back(id);
                }
                bool mis = coin(0.5) && !idle.empty();
                sb(d.redir_valid, t, 1, 1);
                sb(d.redir_kind, t * 2, 2, mis ? 0 : 3);
                sb(d.redir_ckpt, t * CKPT_W, CKPT_W, mis ? idle[rnd((int)idle.size())] : rnd(NCKPT));
                if (mis) {
                    stray_mispredict++;
                    stray_mis_cycles.insert(cyc);
                } else {
                    stray_reserved++;
                }
            }
        }

        // release bus: squashes first, then commits in order
        int rl = 0, brs = 0;
        if (k.turn_resolve && cyc == turn_r) {
            // thread 1's youngest live checkpoint, resolved out of order
            for (size_t i = rob[1].size(); i-- > 0;) {
                Uop &u = rob[1][i];
                if (!(u.br && u.ck_live)) continue;
                u.ck_live = false;
                sb(d.br_valid, brs, 1, 1);
                sb(d.br_ckpt, brs * CKPT_W, CKPT_W, u.ckid);
                freed_ck[u.ckid] = Freed{cyc, 1};
                live_ck.erase(u.ckid);
                brs++;
                break;
            }
            CHECK(brs == 1, "no live checkpoint of thread 1 to resolve in cycle R");
        }
        while (rl < RL && !squash_q.empty()) {
            auto sq = squash_q.front();
            squash_q.pop_front();
            sb(d.rl_valid, rl, 1, 1);
            sb(d.rl_fp, rl, 1, sq.first);
            sb(d.rl_tag, rl * TAG_W, TAG_W, sq.second);
            if (sq.second != ZERO) al[sq.first].delta[sq.second]--;
            rl++;
        }
        for (int t = 0; t < T; t++) {
            if (redir_kind[t] >= 0 || k.hold_commit[t] || !coin(k.p_commit)) continue;
            while (!rob[t].empty() && rl < RL) {
                Uop &u = rob[t].front();
                if (!u.done) break;
                if (u.br && u.ck_live && brs >= BRR) break;
                if (u.br && u.ck_live) {
                    sb(d.br_valid, brs, 1, 1);
                    sb(d.br_ckpt, brs * CKPT_W, CKPT_W, u.ckid);
                    freed_ck[u.ckid] = Freed{cyc, t};
                    live_ck.erase(u.ckid);
                    brs++;
                }
                if (u.dv) {
                    sb(d.rl_valid, rl, 1, 1);
                    sb(d.rl_commit, rl, 1, 1);
                    sb(d.rl_tid, rl, 1, t);
                    sb(d.rl_fp, rl, 1, u.fp);
                    sb(d.rl_lreg, rl * LREG_W, LREG_W, u.lreg);
                    sb(d.rl_tag, rl * TAG_W, TAG_W, u.tag);
                    commit_map[t][(u.fp << 5) | u.lreg] = u.tag;
                    if (u.prev != ZERO) al[u.fp].delta[u.prev]--;
                    rl++;
                }
                rob[t].pop_front();
            }
        }

        // decode presents a group for a thread that is ready
        Group in_g;
        bool in_v = false;
        if (k.turn_script) {
            // The script in order, then, once every group has left and the
            // credits are used up, thread 0's group of the pair in cycle A and
            // thread 1's in cycle A+1.
            int t = -1;
            bool drained = accepted[0].empty() && accepted[1].empty() && !rn2_valid && !exp_valid &&
                           credits_dut == 0 && grants_left == 0;
            int tail = k.turn_tail;
            if ((int)script.size() > tail) {
                t = script.front().first;
                if (!((d.rn_in_ready >> t) & 1)) t = -1;
            } else if ((int)script.size() == tail && drained && turn_a == UINT64_MAX) {
                t = script.front().first;
                turn_a = cyc;
                turn_r = cyc + (uint64_t)(tail - 1) + (uint64_t)k.turn_delay;
                CHECK((d.rn_in_ready >> t) & 1, "thread %d not ready in cycle A", t);
            } else if (!script.empty() && turn_a != UINT64_MAX && cyc == turn_a + (uint64_t)(tail - (int)script.size())) {
                t = script.front().first;
                CHECK((d.rn_in_ready >> t) & 1, "thread %d not ready in cycle A+%d", t, tail - (int)script.size());
            }
            if (t >= 0) {
                in_g = script.front().second;
                in_g.tid = t;
                in_g.id = next_gid++;
                in_v = true;
                set_group(in_g);
                d.rn_in_valid = 1;
            }
        } else if (k.wait_sequence) {
            // Thread 0 first, then from two cycles after its last group
            // thread 1 in every cycle in which its ready is high.
            int t = -1;
            if (!directed[0].empty()) {
                if (d.rn_in_ready & 1) t = 0;
            } else if (cyc >= seq_t0_done + 2 && !directed[1].empty()) {
                seq_t1_cycles++;
                if ((d.rn_in_ready >> 1) & 1)
                    t = 1;
                else
                    seq_ready_low++;
            }
            if (t >= 0) {
                in_g = directed[t].front();
                in_g.tid = t;
                in_g.id = next_gid++;
                in_v = true;
                set_group(in_g);
                d.rn_in_valid = 1;
            }
        } else {
            std::vector<int> ts;
            for (int t = 0; t < T; t++)
                if (((k.threads_mask >> t) & 1) && ((d.rn_in_ready >> t) & 1)) ts.push_back(t);
            if (!ts.empty()) {
                int t = ts[rnd((int)ts.size())];
                if (!directed[t].empty()) {
                    in_g = directed[t].front();
                    in_g.tid = t;
                    in_g.id = next_gid++;
                } else {
                    in_g = random_group(t);
                }
                in_v = true;
            } else if (coin(0.3)) {
                // a group for a thread that is not ready must not be taken
                int t = rnd(T);
                in_g = random_group(t);
                in_v = true;
            }
            if (in_v) {
                set_group(in_g);
                d.rn_in_valid = 1;
            }
        }

        // first evaluation for pick and count read
        d.eval();
        CHECK((bool)d.rn_err_proto == proto_expect, "protocol error flag %d, expected %d", (int)d.rn_err_proto,
              proto_expect);
        proto_expect = false;
        int pick_tid = d.rn_pick_tid;
        int need[2] = {(int)d.rn_pick_int_need, (int)d.rn_pick_fp_need};

        // thread pick
        // With no branch no group is refused for checkpoints, so two threads
        // that hold groups in consecutive cycles are picked in turn.
        if (k.check_pick) {
            bool held[2] = {!accepted[0].empty(), T > 1 && !accepted[1].empty()};
            bool both = held[0] && held[1];
            CHECK((bool)d.rn_pick_valid == (held[0] || held[1]), "pick valid %d with groups held %d %d",
                  (int)d.rn_pick_valid, held[0], held[1]);
            if (d.rn_pick_valid) CHECK(held[pick_tid], "thread %d picked with no group held", pick_tid);
            if (both && last_both_held && last_pick_valid) {
                both_held_cycles++;
                CHECK(pick_tid != last_pick_tid, "thread %d picked twice in a row while both threads hold groups",
                      pick_tid);
            }
            last_both_held = both;
            last_pick_valid = d.rn_pick_valid;
            last_pick_tid = pick_tid;
        }
        for (int c = 0; c < 2; c++) {
            int limit = W;
            if (coin(k.p_short_offer)) limit = rnd(W + 1);
            al[c].make_offer(limit);
        }
        for (int c = 0; c < 2; c++) {
            for (size_t i = 0; i < al[c].offer.size(); i++) {
                if (c == 0)
                    sb(d.al_int_cand_valid, i, 1, 1);
                else
                    sb(d.al_fp_cand_valid, i, 1, 1);
                offer_tag[c][i] = al[c].offer[i];
            }
        }
        d.eval();

        // output of the group renamed last cycle
        if (d.rn_out_valid) {
            CHECK(exp_valid, "output with no group expected");
            if (exp_valid && k.wait_sequence && exp.tid == 1) {
                auto it = accept_cycle.find(exp.g.id);
                bool on_time = it != accept_cycle.end() && cyc == it->second + 3;
                if (!on_time) seq_late++;
                CHECK(on_time, "thread 1 group %llu out at cycle %llu, accepted at %llu",
                      (unsigned long long)exp.g.id, (unsigned long long)cyc,
                      it == accept_cycle.end() ? 0ULL : (unsigned long long)it->second);
            }
            if (exp_valid) {
                compare_out();
                compare_events();
                chain_elims_out += exp.chain_elims;
                chain_copies_out += exp.chain_copies;
                push_rob();
                for (int c = 0; c < 2; c++)
                    for (int i = 0; i < W; i++) {
                        if (exp.alloc_v[c][i]) al[c].add_inc(exp.alloc_t[c][i]);
                        if (exp.share_v[c][i]) al[c].add_inc(exp.share_t[c][i]);
                    }
            }
            groups_out[d.rn_out_tid]++;
            int n = 0;
            for (int i = 0; i < W; i++) n += (int)gb(d.rn_out_slot_valid, i, 1);
            uops_out += n;
            CHECK((int)d.rn_ev_uops == n, "micro-op event %d, slots %d", (int)d.rn_ev_uops, n);
            if (cyc >= (uint64_t)k.measure_from) out_in_window[d.rn_out_tid] += n;
            credit_returns.push_back(cyc + 1 + rnd(k.credit_delay_max + 1));
        } else {
            CHECK(!exp_valid, "expected group %d missing at the output", exp.tid);
            CHECK(d.rn_int_alloc_valid == 0 && d.rn_fp_alloc_valid == 0, "allocation with no group at the output");
            CHECK(d.rn_int_share_valid == 0 && d.rn_fp_share_valid == 0, "share with no group at the output");
            CHECK(gb(d.rn_int_use_valid, 0, W * NSRC) == 0 && gb(d.rn_fp_use_valid, 0, W * NSRC) == 0,
                  "use increment with no group at the output");
        }
        exp_valid = false;
        if (cyc >= (uint64_t)k.measure_from) measure_cycles++;

        // group in RN2
        bool rn2_killed = rn2_valid && redir_kind[rn2_group.tid] >= 0;
        if (rn2_valid && pre_sat) saturations++;
        if (rn2_valid && !rn2_killed) {
            if (getenv("RN_DEBUG") && cyc + 2 >= (uint64_t)atoi(getenv("RN_DEBUG")) &&
                cyc <= (uint64_t)atoi(getenv("RN_DEBUG")))
                dump(rn2_group);
            exp = rename(rn2_group, rn2_offer, rn2_ck, wb, true);
            exp_valid = true;
            ahead_valid = true;
            ahead_tid = exp.tid;
            ahead_after = exp.after;
            for (int key : exp.move_roots) {
                if (!rn2_chained.count(key)) continue;
                chained_checks++;
                if (exp.saturated) chained_sats++;
            }
            for (int c = 0; c < 2; c++)
                for (int i = 0; i < W; i++) {
                    auto it = rn2_ahead_after.find(exp.share_t[c][i] | (c << 16));
                    if (exp.share_v[c][i] && it != rn2_ahead_after.end() && it->second >= COUNT_MAX)
                        chained_credits++;
                }
            for (int c = 0; c < 2; c++)
                for (int i = 0; i < W; i++) {
                    if (exp.alloc_v[c][i]) al[c].unstored_inc[exp.alloc_t[c][i]]++;
                    if (exp.share_v[c][i]) al[c].unstored_inc[exp.share_t[c][i]]++;
                }
        } else {
            ahead_valid = false;
            if (rn2_killed && pre_sat) sat_kills++;
            if (rn2_killed) credits_dut++;
        }
        rn2_valid = false;

        // take from RN1
        // Every root starts from the stored counts and every rename increment
        // not stored yet, the group ahead's included. The stored counts hold
        // the releases presented up to four cycles before the group reaches
        // the output, whether or not the root came from the group ahead.
        bool took = d.rn_pick_take;
        bool other_held = walk_tid >= 0 && T > 1 && !accepted[1 - walk_tid].empty();
        if (k.turn_script && turn_a != UINT64_MAX) {
            if (took && turn_first_take == UINT64_MAX) {
                turn_first_take = cyc;
                turn_first_tid = pick_tid;
            }
            if (took && cyc <= turn_r) turn_takes_early++;
            if (cyc > turn_r && cyc <= turn_r + 4) turn_take_tid.push_back(took ? pick_tid : -1);
        }

        // covered group left waiting
        // The checkpoints a thread may take in this cycle are the free ones,
        // less those resolved in this cycle or the one before, less the
        // reserve still owed to the other thread. With output credit and no
        // destinations in the groups, a waiting group whose branches fit must
        // enter RN2.
        if (k.cover_check && turn_r != UINT64_MAX && cyc > turn_r && redir_kind[0] < 0 && redir_kind[1] < 0) {
            int held[2] = {0, 0}, recent = 0;
            for (auto &kv : live_ck) held[kv.second.tid]++;
            for (auto &kv : freed_ck) {
                if (kv.second.cyc + 1 >= cyc) {
                    recent++;
                    held[kv.second.tid]++;
                }
            }
            int free_now = NCKPT - (int)live_ck.size() - recent;
            bool covered = false;
            std::string waiting;
            for (int t = 0; t < T; t++) {
                if (accepted[t].empty()) continue;
                int owed = 0;
                for (int u = 0; u < T; u++)
                    if (u != t && held[u] < RESERVE) owed += RESERVE - held[u];
                int spare = free_now - owed;
                int nb = 0;
                for (int i = 0; i < W; i++)
                    if (accepted[t].front().s[i].v && accepted[t].front().s[i].br) nb++;
                if (nb > CPG) nb = CPG;
                if (nb <= spare) covered = true;
                char wbuf[64];
                snprintf(wbuf, sizeof(wbuf), " thread %d needs %d of %d", t, nb, spare < 0 ? 0 : spare);
                waiting += wbuf;
            }
            if (covered && credits_dut > 0) {
                cover_cycles++;
                if (!took) cover_lost++;
                CHECK(took, "no group entered RN2 although a waiting group is covered:%s", waiting.c_str());
            }
        }
        if (took) {
            takes++;
            int t = pick_tid;
            CHECK(redir_kind[t] < 0, "thread %d taken in its redirect cycle", t);
            CHECK(!accepted[t].empty(), "take with no group held for thread %d", t);
            CHECK(credits_dut > 0, "take without an output credit");
            credits_dut--;
            for (int c = 0; c < 2; c++)
                CHECK(need[c] <= (int)al[c].offer.size(), "take with class %d need %d over offer %d", c,
                      need[c], (int)al[c].offer.size());
            if (!accepted[t].empty()) {
                rn2_group = accepted[t].front();
                accepted[t].pop_front();
                rn2_group.move_en = move_en;
                rn2_group.zero_en = zero_en;
                rn2_valid = true;
                for (int c = 0; c < 2; c++) {
                    rn2_offer[c] = al[c].offer;
                    rn2_base[c].assign(TAGS, 0);
                    for (int tg = 0; tg < TAGS; tg++) rn2_base[c][tg] = al[c].check_base(tg);
                }
                rn2_chained.clear();
                rn2_ahead_after.clear();
                if (ahead_valid && ahead_tid == t) {
                    for (auto &kv : ahead_after) rn2_chained.insert(kv.first);
                    rn2_ahead_after = ahead_after;
                }
                int nbr = 0;
                for (int i = 0; i < W; i++)
                    if (rn2_group.s[i].v && rn2_group.s[i].br) nbr++;
                if (nbr > CPG) nbr = CPG;
                for (int c = 0; c < CPG; c++) {
                    bool res = gb(d.rn_ck_reserve, c, 1);
                    int id = (int)gb(d.ck_avail_id, c * CKPT_W, CKPT_W);
                    CHECK(res == (c < nbr), "reserve %d is %d for %d branches", c, res, nbr);
                    CHECK(!res || gb(d.ck_avail_valid, pick_tid * CPG + c, 1), "reserve of an id not offered");
                    rn2_ck[c] = id;
                    if (res) {
                        CHECK(!live_ck.count(id), "checkpoint %d reserved while live", id);
                        live_ck[id] = Live{t, ++ck_seq};
                    }
                }
            }
        }
        if (credit) credits_dut++;

        // the other thread during a walk, in cycles where it holds a group
        if (walk_tid >= 0 && ((d.ck_walk_busy >> walk_tid) & 1) && redir_kind[walk_tid] < 0 &&
            other_held) {
            walk_cycles++;
            if (took && pick_tid != walk_tid) walk_other_out++;
        }

        // accept at the input
        if (in_v) {
            int t = in_g.tid;
            bool acc = ((d.rn_in_ready >> t) & 1) && redir_kind[t] < 0;
            proto_expect = false;
            if (acc) {
                int nb = 0;
                for (int i = 0; i < W; i++) {
                    const Slot &s = in_g.s[i];
                    if (s.v && s.dv && !s.dfp && s.dl == 0) proto_expect = true;
                    if (s.v && s.br) nb++;
                }
                if (nb > CPG) proto_expect = true;
                CHECK(!((d.ck_walk_busy >> t) & 1), "thread %d accepted during its walk", t);
                accepted[t].push_back(in_g);
                if (!directed[t].empty()) directed[t].erase(directed[t].begin());
                if (k.turn_script && !script.empty()) script.erase(script.begin());
                accept_cycle[in_g.id] = cyc;
                if (k.wait_sequence && t == 0 && directed[0].empty()) seq_t0_done = cyc;
            }
        }

        // redirect effects on the model
        for (int t = 0; t < T; t++) {
            if (redir_kind[t] < 0) continue;
            accepted[t].clear();
            if (redir_kind[t] == 0) {
                mispredicts++;
                int c = redir_ck[t];
                memcpy(map[t], ckmap[c], sizeof(map[t]));
                size_t pos = 0;
                while (pos < rob[t].size() && !(rob[t][pos].br && rob[t][pos].ck_live && rob[t][pos].ckid == c))
                    pos++;
                rob[t][pos].ck_live = false;
                uint64_t seq = live_ck[c].seq;
                for (auto it = live_ck.begin(); it != live_ck.end();)
                    if (it->second.tid == t && it->second.seq >= seq)
                        it = live_ck.erase(it);
                    else
                        ++it;
                squash_from(t, pos + 1);
            } else {
                flushes++;
                memcpy(map[t], commit_map[t], sizeof(map[t]));
                for (auto it = live_ck.begin(); it != live_ck.end();)
                    if (it->second.tid == t)
                        it = live_ck.erase(it);
                    else
                        ++it;
                squash_from(t, 0);
                if (k.flush_every > 0) walk_tid = t;
            }
        }

        bool err_due = cyc > 0 && stray_mis_cycles.count(cyc - 1);
        CHECK((bool)d.ck_err == err_due, "checkpoint unit error %d, expected %d", (int)d.ck_err, err_due);
        if ((int)d.ck_free_count < min_free) min_free = (int)d.ck_free_count;
        CHECK(!d.rn_err_credit, "credit error");

        // clock edge
        tick();
        for (int c = 0; c < 2; c++) {
            for (int tg : wb[c]) al[c].written[tg] = true;
        }
        for (int c = 0; c < 2; c++)
            for (int i = 0; i < W; i++)
                if (exp_valid && exp.alloc_v[c][i]) al[c].written[exp.alloc_t[c][i]] = false;
        al[0].edge(took, rn2_valid ? rn2_offer[0] : std::vector<int>(), exp_valid);
        al[1].edge(took, rn2_valid ? rn2_offer[1] : std::vector<int>(), exp_valid);
        cyc++;
    }

    void dump(const Group &g) {
        printf("cycle %llu RN2 thread %d move_en %d zero_en %d\n", (unsigned long long)cyc, g.tid, g.move_en,
               g.zero_en);
        for (int i = 0; i < W; i++) {
            const Slot &s = g.s[i];
            if (!s.v) continue;
            printf("  slot %d dst %d fp %d l %d mv %d zr %d br %d src", i, s.dv, s.dfp, s.dl, s.mv, s.zr, s.br);
            for (int j = 0; j < NSRC; j++)
                if (s.sv[j]) {
                    int tag = map[g.tid][(s.sfp[j] << 5) | s.sl[j]];
                    printf(" %s%d=%d(c%d)", s.sfp[j] ? "f" : "x", s.sl[j], tag, al[s.sfp[j]].check_base(tag));
                }
            printf("\n");
        }
    }

    void squash_from(int t, size_t pos) {
        while (rob[t].size() > pos) {
            Uop u = rob[t].back();
            rob[t].pop_back();
            dead_uids.insert(u.uid);
            if (u.dv) squash_q.emplace_front(u.fp, u.tag);
        }
    }

    // Events leave with the group on the output register.
    void compare_events() {
        auto &d = *top;
        CHECK((int)d.rn_alloc_tid == exp.tid, "allocation thread");
        for (int i = 0; i < W; i++) {
            CHECK(gb(d.rn_int_alloc_valid, i, 1) == exp.alloc_v[0][i], "int alloc valid slot %d", i);
            CHECK(gb(d.rn_fp_alloc_valid, i, 1) == exp.alloc_v[1][i], "fp alloc valid slot %d", i);
            if (exp.alloc_v[0][i])
                CHECK((int)gb(d.rn_int_alloc_tag, i * TAG_W, TAG_W) == exp.alloc_t[0][i], "int alloc tag slot %d", i);
            if (exp.alloc_v[1][i])
                CHECK((int)gb(d.rn_fp_alloc_tag, i * TAG_W, TAG_W) == exp.alloc_t[1][i], "fp alloc tag slot %d", i);
            CHECK(gb(d.rn_int_share_valid, i, 1) == exp.share_v[0][i], "int share valid slot %d", i);
            CHECK(gb(d.rn_fp_share_valid, i, 1) == exp.share_v[1][i], "fp share valid slot %d", i);
            if (exp.share_v[0][i])
                CHECK((int)gb(d.rn_int_share_tag, i * TAG_W, TAG_W) == exp.share_t[0][i], "int share tag slot %d", i);
            if (exp.share_v[1][i])
                CHECK((int)gb(d.rn_fp_share_tag, i * TAG_W, TAG_W) == exp.share_t[1][i], "fp share tag slot %d", i);
        }
        // a register allocated in the group holds its allocation and the
        // shares onto it, which must stay within COUNT_MAX
        for (int c = 0; c < 2; c++)
            for (int i = 0; i < W; i++) {
                bool av = gb(c ? d.rn_fp_alloc_valid : d.rn_int_alloc_valid, i, 1);
                if (!av) continue;
                int tag = (int)gb(c ? d.rn_fp_alloc_tag : d.rn_int_alloc_tag, i * TAG_W, TAG_W);
                int refs = 1;
                for (int j = 0; j < W; j++)
                    if (gb(c ? d.rn_fp_share_valid : d.rn_int_share_valid, j, 1) &&
                        (int)gb(c ? d.rn_fp_share_tag : d.rn_int_share_tag, j * TAG_W, TAG_W) == tag)
                        refs++;
                CHECK(refs <= COUNT_MAX, "%s tag %d allocated with %d references in one group", c ? "fp" : "int",
                      tag, refs);
            }
        for (int s = 0; s < W * NSRC; s++) {
            CHECK(gb(d.rn_int_use_valid, s, 1) == exp.use_v[0][s], "int use valid source %d", s);
            CHECK(gb(d.rn_fp_use_valid, s, 1) == exp.use_v[1][s], "fp use valid source %d", s);
            if (exp.use_v[0][s]) CHECK((int)gb(d.rn_int_use_tag, s * TAG_W, TAG_W) == exp.use_t[s], "int use tag %d", s);
            if (exp.use_v[1][s]) CHECK((int)gb(d.rn_fp_use_tag, s * TAG_W, TAG_W) == exp.use_t[s], "fp use tag %d", s);
        }
    }

    void compare_out() {
        auto &d = *top;
        CHECK((int)d.rn_out_tid == exp.tid, "output thread %d, expected %d", (int)d.rn_out_tid, exp.tid);
        for (int i = 0; i < W; i++) {
            const OutSlot &o = exp.s[i];
            CHECK(gb(d.rn_out_slot_valid, i, 1) == o.v, "slot %d valid", i);
            for (int j = 0; j < NSRC; j++) {
                int s = i * NSRC + j;
                int tag = (int)gb(d.rn_out_src_tag, s * TAG_W, TAG_W);
                CHECK(tag == o.stag[j], "slot %d source %d tag %d, expected %d", i, j, tag, o.stag[j]);
                CHECK(gb(d.rn_out_src_ready, s, 1) == o.srdy[j], "slot %d source %d ready %d, expected %d", i, j,
                      (int)gb(d.rn_out_src_ready, s, 1), o.srdy[j]);
            }
            CHECK(gb(d.rn_out_dst_valid, i, 1) == o.dv, "slot %d dst valid", i);
            int dt = (int)gb(d.rn_out_dst_tag, i * TAG_W, TAG_W), pt = (int)gb(d.rn_out_prev_tag, i * TAG_W, TAG_W);
            CHECK(dt == o.dtag, "slot %d dst tag %d, expected %d", i, dt, o.dtag);
            CHECK(pt == o.prev, "slot %d prev tag %d, expected %d", i, pt, o.prev);
            CHECK(gb(d.rn_out_elim, i, 1) == o.elim, "slot %d elim %d, expected %d", i, (int)gb(d.rn_out_elim, i, 1),
                  o.elim);
            CHECK(gb(d.rn_out_ckpt_valid, i, 1) == o.ckv, "slot %d checkpoint valid", i);
            if (o.ckv) CHECK((int)gb(d.rn_out_ckpt_id, i * CKPT_W, CKPT_W) == o.ckid, "slot %d checkpoint id", i);
        }
    }

    void push_rob() {
        for (int i = 0; i < W; i++) {
            const OutSlot &o = exp.s[i];
            if (!o.v) continue;
            Uop u;
            u.uid = next_uid++;
            u.tid = exp.tid;
            u.dv = o.dv;
            u.fp = exp.g.s[i].dfp;
            u.lreg = exp.g.s[i].dl;
            u.tag = o.dtag;
            u.prev = o.prev;
            u.alloc = exp.alloc_v[0][i] || exp.alloc_v[1][i];
            u.done = !u.alloc;
            u.br = o.ckv;
            u.ck_live = o.ckv;
            u.ckid = o.ckid;
            rob[exp.tid].push_back(u);
            if (u.alloc)
                results.push_back(Result{cyc + (uint64_t)(k.exec_min + rnd(k.exec_span)), u.uid, u.fp, u.tag, u.tid});
        }
    }
};

// DIRECTED GROUPS
static Slot op(int dfp, int dl, std::vector<std::pair<int, int>> srcs) {
    Slot s;
    s.v = true;
    s.dv = dl >= 0;
    s.dfp = dfp;
    s.dl = dl < 0 ? 0 : dl;
    for (size_t j = 0; j < srcs.size() && j < NSRC; j++) {
        s.sv[j] = true;
        s.sfp[j] = srcs[j].first;
        s.sl[j] = srcs[j].second;
    }
    return s;
}
static Slot mv(int fp, int dl, int sl) {
    Slot s = op(fp, dl, {{fp, sl}});
    s.mv = true;
    return s;
}
static Slot branch(int sl) {
    Slot s = op(0, -1, {{0, sl}});
    s.br = true;
    return s;
}
static Group group(std::vector<Slot> slots) {
    Group g;
    for (size_t i = 0; i < slots.size() && i < (size_t)W; i++) g.s[i] = slots[i];
    return g;
}

// Move chain across back-to-back groups onto one root, every length from 3
// to 6 at every starting count from 3 to 6. The root x1 is written fresh and
// raised to the starting count by moves into x16 and up. Link n of the chain
// moves x(n+1) into x(n+2) in a group of its own, and from the second link on
// the same group also moves x1, which reads the root from the map while the
// group ahead eliminates onto it.
static void chain_groups(std::vector<Group> &d, int start, int length) {
    std::vector<Slot> setup;
    setup.push_back(op(0, 1, {}));
    setup.push_back(branch(1));
    for (int n = 1; n < start; n++) setup.push_back(mv(0, 15 + n, 1));
    for (size_t i = 0; i < setup.size(); i += W) {
        std::vector<Slot> part(setup.begin() + i, setup.begin() + std::min(setup.size(), i + W));
        d.push_back(group(part));
    }
    for (int n = 0; n < length; n++) {
        std::vector<Slot> s;
        s.push_back(mv(0, n + 2, n + 1));
        if (n > 0) s.push_back(mv(0, 24 + n, 1));
        d.push_back(group(s));
    }
}

// CASES
static const int SEQ_T1_GROUPS = 48;

struct Outcome {
    bool ok;
    std::string note;
};

// Contested checkpoints at a credit stall. Thread 0 holds eleven
// checkpoints and thread 1 two, thread 1 reserving last, so three are free
// and thread 0 has the turn. Groups of thread 0 without branches use up the
// credits. Thread 0 then presents a group of two branches in cycle A and
// thread 1 one in A+1, and from cycle R = A+1+d a credit is returned every
// cycle. With credit, registers and checkpoints for one of the two groups,
// rename sustains one group per cycle, so a group must enter RN2 in R+1.
static Outcome run_turn_case() {
    std::string note;
    bool ok = true;
    if (T < 2) return Outcome{false, "needs two threads"};
    for (int delay = 0; delay < 8; delay++) {
        failures = 0;
        cyc = 0;
        Bench b(1 + delay);
        b.directed.resize(2);
        Knobs &k = b.k;
        k.turn_script = true;
        k.turn_delay = delay;
        k.threads_mask = 3;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.hold_commit[0] = k.hold_commit[1] = true;
        k.credit_init = CREDIT_MAX;
        int lreg = 1;
        auto pair_group = [&](int branches) {
            std::vector<Slot> s;
            for (int n = 0; n < branches; n++) {
                s.push_back(op(0, lreg, {}));
                s.push_back(branch(lreg));
                lreg = lreg % 30 + 1;
            }
            return group(s);
        };
        for (int n = 0; n < 5; n++) b.script.emplace_back(0, pair_group(2));
        b.script.emplace_back(0, pair_group(1));
        b.script.emplace_back(1, pair_group(2));
        for (int n = 0; n < CREDIT_MAX - 7; n++) b.script.emplace_back(0, group({op(0, 1 + n, {})}));
        b.script.emplace_back(0, pair_group(2));
        b.script.emplace_back(1, pair_group(2));

        b.top->clk = 0;
        b.do_reset(3);
        int free_before = -1;
        for (int c = 0; c < 400; c++) {
            if (b.turn_a != UINT64_MAX && b.cyc_of_a_seen == false) {
                b.cyc_of_a_seen = true;
                free_before = (int)b.top->ck_free_count;
            }
            if (b.turn_r != UINT64_MAX && cyc == b.turn_r + 20) k.hold_commit[0] = k.hold_commit[1] = false;
            b.cycle();
        }

        char buf[300];
        bool case_ok = true;
        std::string why;
        if (b.turn_a == UINT64_MAX) {
            case_ok = false;
            why += "; the pair was never presented";
        }
        if (free_before != 3) {
            case_ok = false;
            why += "; free checkpoints at A were not three";
        }
        if (b.turn_takes_early) {
            case_ok = false;
            why += "; a group entered RN2 before credit returned";
        }
        if (b.turn_first_take != b.turn_r + 1) {
            case_ok = false;
            why += "; no group entered RN2 in R+1";
        }
        if ((int)b.groups_out[0] != 6 + (CREDIT_MAX - 7) + 1 || b.groups_out[1] != 2) {
            case_ok = false;
            why += "; a group of the pair was lost";
        }
        if (failures) {
            case_ok = false;
            why += "; checks failed";
        }
        snprintf(buf, sizeof(buf), "%sd %d: A %llu, R %llu, first take %lld by thread %d, free at A %d%s", note.empty() ? "" : "; ",
                 delay, (unsigned long long)b.turn_a, (unsigned long long)b.turn_r,
                 b.turn_first_take == UINT64_MAX ? -1LL : (long long)b.turn_first_take, b.turn_first_tid, free_before,
                 case_ok ? "" : " FAIL");
        note += buf;
        note += why;
        if (!case_ok) ok = false;
    }
    failures = ok ? 0 : 1;
    return Outcome{ok, note};
}

// A checkpoint freed at a credit stall covers one group only. Thread 1
// holds three checkpoints, the youngest K, and thread 0 eleven, thread 0
// reserving last, so two are free and thread 1 has the turn. Groups of
// thread 0 without branches use up the credits. Thread 0 presents a group of
// two branches in cycle A, and thread 1 one of two branches in A+1 and one
// of one branch in A+2. In R = A+2+d a credit is returned, and then one in
// every cycle, and K is resolved. The groups have no destinations. In every
// cycle after R in which the checkpoints a thread may take cover its waiting
// group, a group must enter RN2, so thread 1's groups enter in
// R+1 and R+2 when thread 1 holds the turn in R+1.
static Outcome run_cover_case() {
    std::string note;
    bool ok = true;
    if (T < 2) return Outcome{false, "needs two threads"};
    for (int delay = 0; delay < 8; delay++) {
        failures = 0;
        cyc = 0;
        Bench b(11 + delay);
        b.directed.resize(2);
        Knobs &k = b.k;
        k.turn_script = true;
        k.turn_tail = 3;
        k.turn_resolve = true;
        k.cover_check = true;
        k.turn_delay = delay;
        k.threads_mask = 3;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.hold_commit[0] = k.hold_commit[1] = true;
        k.credit_init = CREDIT_MAX;
        auto branches = [&](int n) {
            std::vector<Slot> s;
            for (int i = 0; i < n; i++) s.push_back(branch(1 + i));
            return group(s);
        };
        b.script.emplace_back(1, branches(2));
        b.script.emplace_back(1, branches(1));
        for (int n = 0; n < 5; n++) b.script.emplace_back(0, branches(2));
        b.script.emplace_back(0, branches(1));
        for (int n = 0; n < CREDIT_MAX - 8; n++) b.script.emplace_back(0, group({op(0, -1, {{0, 1 + n}})}));
        b.script.emplace_back(0, branches(2));
        b.script.emplace_back(1, branches(2));
        b.script.emplace_back(1, branches(1));

        b.top->clk = 0;
        b.do_reset(3);
        int free_before = -1;
        for (int c = 0; c < 400; c++) {
            if (b.turn_a != UINT64_MAX && b.cyc_of_a_seen == false) {
                b.cyc_of_a_seen = true;
                free_before = (int)b.top->ck_free_count;
            }
            if (b.turn_r != UINT64_MAX && cyc == b.turn_r + 20) k.hold_commit[0] = k.hold_commit[1] = false;
            b.cycle();
        }

        // A group enters in R+1, the turn holder's. After thread 1's group of
        // two branches only K is offered, which covers its group of one
        // branch in R+2. After thread 0's group nothing can go in R+2.
        char buf[300];
        bool case_ok = true;
        std::string why;
        if (b.turn_a == UINT64_MAX) {
            case_ok = false;
            why += "; the groups were never presented";
        }
        if (free_before != 2) {
            case_ok = false;
            why += "; free checkpoints at A were not two";
        }
        if (b.turn_takes_early) {
            case_ok = false;
            why += "; a group entered RN2 before credit returned";
        }
        std::string seen;
        for (size_t i = 0; i < b.turn_take_tid.size(); i++) seen += (i ? " " : "") + std::to_string(b.turn_take_tid[i]);
        if (b.turn_take_tid.size() < 2 || b.turn_take_tid[0] < 0 || b.turn_take_tid[1] != (b.turn_take_tid[0] == 1 ? 1 : -1)) {
            case_ok = false;
            why += "; takes in R+1 and R+2 not as expected";
        }
        if ((int)b.groups_out[0] != 6 + (CREDIT_MAX - 8) + 1 || b.groups_out[1] != 4) {
            case_ok = false;
            why += "; a group was lost";
        }
        if (b.cover_cycles == 0) {
            case_ok = false;
            why += "; no covered cycle was checked";
        }
        if (failures) {
            case_ok = false;
            why += "; checks failed";
        }
        snprintf(buf, sizeof(buf),
                 "%sd %d: A %llu, R %llu, threads taken from R+1 %s, free at A %d, covered cycles %llu, lost %llu%s",
                 note.empty() ? "" : "; ", delay, (unsigned long long)b.turn_a, (unsigned long long)b.turn_r,
                 seen.c_str(), free_before, (unsigned long long)b.cover_cycles, (unsigned long long)b.cover_lost,
                 case_ok ? "" : " FAIL");
        note += buf;
        note += why;
        if (!case_ok) ok = false;
    }
    failures = ok ? 0 : 1;
    return Outcome{ok, note};
}

static Outcome run_case(const std::string &name, uint64_t seed) {
    if (name == "ckpt_turn_credit") return run_turn_case();
    if (name == "ckpt_cover_freed") return run_cover_case();
    Bench b(seed);
    b.directed.resize(2);
    Knobs &k = b.k;
    bool two = T > 1;
    double min_rate = -1, min_walk = -1;
    int rate_tid = -1;
    bool want_sat = false, want_sat_kill = false, want_chain = false, want_credit = false;
    int max_free = -1;  // the case must bring the free checkpoints this low
    int seq_t0_mid = -1;  // thread 0 groups out when thread 1 is done
    bool want_chain_elim = false, want_chain_copy = false;
    int directed_out = -1;  // commits are let go once this many groups are out

    if (name == "dr1_back_to_back") {
        k.threads_mask = 1;
        k.lregs = 3;
        k.p_move = 0.3;
        k.p_branch = 0.1;
        k.p_mispredict = 0.02;
        k.full_groups = true;
        auto &d = b.directed[0];
        d.push_back(group({op(0, 5, {{0, 5}}), mv(0, 6, 5), branch(6), op(1, 2, {{1, 2}})}));
        d.push_back(group({op(0, 7, {{0, 5}, {0, 6}}), mv(0, 8, 6), op(0, 5, {{0, 5}}), mv(0, 9, 8)}));
        d.push_back(group({op(0, 3, {{0, 5}, {0, 7}, {0, 9}}), mv(1, 3, 2), branch(5), op(0, 0, {{0, 1}})}));
        d.push_back(group({mv(0, 4, 3), mv(0, 5, 4), mv(0, 6, 5), op(0, 6, {{0, 6}, {0, 4}})}));
    } else if (name == "moves_both_classes") {
        // Integer and FP tags share numbers, so dense moves of both classes
        // put equal tag numbers of the two files in one group.
        k.threads_mask = 1;
        k.lregs = 3;
        k.p_fp = 0.5;
        k.p_move = 0.5;
        k.p_commit = 0.3;
        k.full_groups = true;
        want_sat = true;
        // After reset both allocators offer the same tag numbers, so x1 and
        // f1 share a number, and moves onto each must be counted apart.
        auto &d = b.directed[0];
        d.push_back(group({op(0, 1, {}), op(1, 1, {})}));
        for (int n = 0; n < 3; n++) {
            std::vector<Slot> s;
            for (int i = 0; i < W / 2; i++) s.push_back(mv(0, 2 + i, 1));
            for (int i = 0; i < W / 2; i++) s.push_back(mv(1, 2 + i, 1));
            d.push_back(group(s));
        }
    } else if (name == "dr15_move_chain" || name == "dr15_move_chain_mispredict") {
        k.threads_mask = 1;
        k.p_commit = 0.05;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.sat_mispredict = (name == "dr15_move_chain_mispredict");
        want_sat = true;
        want_sat_kill = k.sat_mispredict;
        want_chain = true;
        auto &d = b.directed[0];
        for (int start = 3; start <= 6; start++)
            for (int length = 3; length <= 6; length++) chain_groups(d, start, length);
        k.cycles = 2500;
    } else if (name == "dr15_move_chain_release") {
        // One long run of back-to-back groups on one root. Each group moves
        // the root into a register that an earlier group of the run also
        // took from it, so every commit releases a reference to the root, and
        // a second move reads the destination that the group ahead eliminated
        // onto the root. The count stays near COUNT_MAX, and moves past the
        // limit are eliminated again once the releases are credited.
        k.threads_mask = 1;
        k.p_commit = 0.5;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        want_sat = true;
        want_chain = true;
        want_credit = true;
        auto &d = b.directed[0];
        d.push_back(group({op(0, 1, {}), branch(1)}));
        for (int n = 0; n < 200; n++) {
            int dst = 2 + (n % 6), fwd = 8 + (n % 6), prev = 2 + ((n + 5) % 6);
            if (n == 0) {
                d.push_back(group({mv(0, dst, 1)}));
            } else {
                d.push_back(group({mv(0, dst, 1), mv(0, fwd, prev)}));
            }
        }
        k.cycles = 2500;
    } else if (name == "dr47_chain_on_failed_move") {
        // Root x9 is brought to COUNT_MAX by its allocation and six moves,
        // and root x17 to one below, with commits held. Then one group moves
        // x9 into x1 and every later slot reads x1, a second does the same as
        // a chain, and a third moves x17 into x23, which takes the last
        // reference, and its copy x24 into every later slot. Moves onto a
        // copy are eliminated while its count stays within COUNT_MAX. Right
        // behind the first group, x2 and the last slot's destination are
        // moved again.
        k.threads_mask = 1;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.hold_commit[0] = true;
        k.cycles = 1500;
        want_chain_elim = true;
        want_chain_copy = W > COUNT_MAX;
        auto &d = b.directed[0];
        std::vector<Slot> setup;
        setup.push_back(op(0, 9, {}));
        for (int n = 0; n < COUNT_MAX - 1; n++) setup.push_back(mv(0, 10 + n, 9));
        setup.push_back(op(0, 17, {}));
        for (int n = 0; n < COUNT_MAX - 2; n++) setup.push_back(mv(0, 18 + n, 17));
        for (size_t i = 0; i < setup.size(); i += W) {
            std::vector<Slot> part(setup.begin() + i, setup.begin() + std::min(setup.size(), i + W));
            d.push_back(group(part));
        }
        std::vector<Slot> side, chain, late;
        side.push_back(mv(0, 1, 9));
        chain.push_back(mv(0, 1, 9));
        late.push_back(mv(0, 23, 17));
        late.push_back(mv(0, 24, 23));
        for (int i = 1; i < W; i++) {
            side.push_back(mv(0, 1 + i, 1));
            chain.push_back(mv(0, 1 + i, i));
            if (i > 1) late.push_back(mv(0, 23 + i, 24));
        }
        d.push_back(group(side));
        // the group behind reads the copy and the last slot from the counts
        // the side group leaves
        d.push_back(group({mv(0, 20, 2), mv(0, 21, W)}));
        d.push_back(group(chain));
        d.push_back(group(late));
        directed_out = (int)d.size();
    } else if (name == "stray_redirect_rn2") {
        // While a group of thread 0 is in RN2, a reserved redirect kind or a
        // mispredict naming a checkpoint the thread does not hold is driven
        // for thread 0. Neither acts, so the group must reach the output in
        // the next cycle.
        k.threads_mask = 1;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_branch = 0.2;
        k.credit_delay_max = 1;
        k.stray_rn2 = true;
        k.cycles = 2000;
    } else if (name == "dr2_ckpt_credit") {
        k.cycles = 3000;
        k.credit_init = 1;
        k.credit_delay_max = 0;
        k.hold_commit[0] = k.hold_commit[1] = true;
        k.p_branch = 0.3;
        k.p_mispredict = 0.0;
        max_free = 2;
    } else if (name == "dr5_move_saturate" || name == "dr5_move_saturate_mispredict") {
        k.threads_mask = 1;
        k.p_commit = 0.05;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.sat_mispredict = (name == "dr5_move_saturate_mispredict");
        want_sat = true;
        want_sat_kill = k.sat_mispredict;
        auto &d = b.directed[0];
        d.push_back(group({op(0, 1, {}), branch(1)}));
        for (int n = 0; n < 40; n++) {
            std::vector<Slot> s;
            for (int i = 0; i < W - 1; i++) s.push_back(mv(0, 2 + ((n * W + i) % 8), 1));
            s.push_back(branch(1));
            d.push_back(group(s));
        }
        k.cycles = 1500;
    } else if (name == "walk_other_thread") {
        k.cycles = 3000;
        k.full_groups = true;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.p_branch = 0.01;
        k.flush_every = 250;
        k.flush_tid = 0;
        k.credit_delay_max = 0;
        k.p_commit = 1.0;
        if (two) min_walk = 0.95;
    } else if (name == "long_miss_ckpt_hold") {
        k.cycles = 4000;
        k.full_groups = true;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.hold_commit[0] = true;
        k.p_branch_t[0] = 0.2;
        k.p_branch_t[1] = 0.01;
        k.credit_delay_max = 0;
        k.p_commit = 1.0;
        k.measure_from = 1000;
        max_free = RESERVE;
        if (two) {
            min_rate = 0.8 * W;
            rate_tid = 1;
        }
    } else if (name == "ckpt_wait_other_thread") {
        // Thread 0 holds all but the other thread's reserve of checkpoints,
        // none resolved, and its next group waits for one. Meanwhile thread 1
        // presents full groups, one in twelve with a branch, and must be
        // accepted in every cycle and shown three cycles later. Thread 0's
        // commits are then let go, and its waiting group must follow.
        if (!two) return Outcome{false, "needs two threads"};
        k.cycles = 300;
        k.full_groups = true;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.p_branch_t[1] = 0.0;
        k.credit_delay_max = 0;
        k.p_commit = 1.0;
        k.hold_commit[0] = true;
        k.wait_sequence = true;
        max_free = RESERVE;
        auto &d0 = b.directed[0];
        for (int n = 0; n < (NCKPT - RESERVE) / CPG; n++)
            d0.push_back(group({op(0, 1 + n, {}), branch(1 + n), op(1, 1 + n, {}), branch(1 + n)}));
        d0.push_back(group({op(0, 9, {{0, 1}}), branch(9)}));
        auto &d1 = b.directed[1];
        for (int n = 0; n < SEQ_T1_GROUPS; n++) {
            Group g = b.random_group(1);
            if (n % 12 == 8) g.s[3].br = true;
            d1.push_back(g);
        }
    } else if (name == "credit_backpressure") {
        k.credit_init = 2;
        k.credit_delay_max = 12;
    } else if (name == "pick_alternate") {
        // Slow credits keep a group in both threads, and the reset at cycle
        // 1000 checks the pick again from its reset state.
        k.p_branch = 0.0;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.credit_init = 2;
        k.credit_delay_max = 6;
        k.reset_at = 1000;
        k.check_pick = true;
    } else if (name == "reset_mid_traffic") {
        k.reset_at = 1500;
    } else if (name == "random") {
        k.p_toggle_en = 0.01;
        k.p_short_offer = 0.1;
        k.p_commit = 0.7;
        k.credit_delay_max = 4;
    } else if (name == "throughput_one_thread" || name == "throughput_two_threads") {
        k.threads_mask = name == "throughput_one_thread" ? 1 : (1 << T) - 1;
        k.full_groups = true;
        k.p_mispredict = 0.0;
        k.p_flush = 0.0;
        k.p_short_offer = 0.0;
        k.p_branch = 0.02;
        k.credit_delay_max = 0;
        k.p_commit = 1.0;
        k.exec_span = 2;
        min_rate = 0.99 * W;
    } else {
        return Outcome{false, "unknown case"};
    }

    b.top->clk = 0;
    b.do_reset(3);
    for (int c = 0; c < k.cycles; c++) {
        if (k.reset_at >= 0 && c == k.reset_at) {
            b.do_reset(3);
            // the first cycle after reset offers a group, which must wait
            b.clear_inputs();
            b.top->eval();
            CHECK(b.top->rn_in_ready == 0, "ready high in the first cycle after reset");
        }
        if (name == "long_miss_ckpt_hold" && !two && c == 2000) {
            k.hold_commit[0] = false;
        }
        if (name == "ckpt_wait_other_thread" && k.hold_commit[0] && b.directed[1].empty() &&
            (int)b.groups_out[1] == SEQ_T1_GROUPS) {
            seq_t0_mid = (int)b.groups_out[0];
            k.hold_commit[0] = false;
        }
        if (directed_out >= 0 && b.directed[0].empty() && (int)b.groups_out[0] >= directed_out) {
            k.hold_commit[0] = false;
            directed_out = -1;
        }
        if (name == "dr2_ckpt_credit" && c == 600) {
            k.p_mispredict = 0.2;
        }
        if (name == "dr2_ckpt_credit" && c == 1500) {
            k.hold_commit[0] = k.hold_commit[1] = false;
            k.p_mispredict = 0.02;
            k.credit_init = 4;
            b.grants_left += 3;
        }
        b.cycle();
    }

    char buf[600];
    double rate = b.measure_cycles ? (double)(rate_tid >= 0 ? b.out_in_window[rate_tid]
                                                           : b.out_in_window[0] + b.out_in_window[1]) /
                                         b.measure_cycles
                                   : 0;
    double walk = b.walk_cycles ? (double)b.walk_other_out / b.walk_cycles : 0;
    snprintf(buf, sizeof(buf),
             "takes %llu, micro-ops %llu, rate %.3f per cycle, mispredicts %llu, flushes %llu, saturations %llu "
             "(%llu killed), chained count checks %llu (%llu in saturating groups, %llu past a full count), walk cycles %llu with "
             "other-thread takes %.2f, fewest free checkpoints %d",
             (unsigned long long)b.takes, (unsigned long long)b.uops_out, rate, (unsigned long long)b.mispredicts,
             (unsigned long long)b.flushes, (unsigned long long)b.saturations, (unsigned long long)b.sat_kills,
             (unsigned long long)b.chained_checks, (unsigned long long)b.chained_sats, (unsigned long long)b.chained_credits,
             (unsigned long long)b.walk_cycles, walk, b.min_free);
    std::string note = buf;
    if (b.takes < 50) {
        failures++;
        note += "; too little traffic";
    }
    if (min_rate >= 0 && rate < min_rate) {
        failures++;
        note += "; rate under target";
    }
    if (min_walk >= 0 && (b.walk_cycles == 0 || walk < min_walk)) {
        failures++;
        note += "; other thread starved during walk";
    }
    if (max_free >= 0 && b.min_free > max_free) {
        failures++;
        note += "; checkpoints never ran short";
    }
    if (k.wait_sequence) {
        const int t0_groups = (NCKPT - RESERVE) / CPG + 1;
        snprintf(buf, sizeof(buf),
                 "; thread 1: %llu cycles presented, %llu with ready low, %llu groups late; thread 0 groups out %d "
                 "when thread 1 was done, %llu at the end",
                 (unsigned long long)b.seq_t1_cycles, (unsigned long long)b.seq_ready_low,
                 (unsigned long long)b.seq_late, seq_t0_mid, (unsigned long long)b.groups_out[0]);
        note += buf;
        if (b.seq_ready_low || b.seq_late || (int)b.groups_out[1] != SEQ_T1_GROUPS) {
            failures++;
            note += "; thread 1 held back";
        }
        if (seq_t0_mid != t0_groups - 1) {
            failures++;
            note += "; thread 0 group did not wait through thread 1's run";
        }
        if ((int)b.groups_out[0] != t0_groups) {
            failures++;
            note += "; thread 0 waiting group lost";
        }
    }
    if (k.check_pick && b.both_held_cycles < 200) {
        failures++;
        note += "; too few cycles with both threads holding";
    }
    if (want_sat && b.saturations == 0) {
        failures++;
        note += "; no saturation reached";
    }
    if (want_chain && (b.chained_checks == 0 || b.chained_sats == 0)) {
        failures++;
        note += "; no count check chained on the group ahead";
    }
    if (want_credit && b.chained_credits == 0) {
        failures++;
        note += "; no release credited along a chain";
    }
    if (want_chain_elim || want_chain_copy || k.stray_rn2) {
        snprintf(buf, sizeof(buf),
                 "; moves onto a failed move's register: %llu eliminated, %llu copied; redirects that do not act "
                 "with a group in RN2: %llu reserved kind, %llu mispredict",
                 (unsigned long long)b.chain_elims_out, (unsigned long long)b.chain_copies_out,
                 (unsigned long long)b.stray_reserved, (unsigned long long)b.stray_mispredict);
        note += buf;
    }
    if (want_chain_elim && b.chain_elims_out == 0) {
        failures++;
        note += "; no move eliminated onto a failed move's register";
    }
    if (want_chain_copy && b.chain_copies_out == 0) {
        failures++;
        note += "; no move onto a failed move's register past the count";
    }
    if (k.stray_rn2 && (b.stray_reserved < 20 || b.stray_mispredict < 20)) {
        failures++;
        note += "; too few redirects that do not act";
    }
    if (want_sat_kill && b.sat_kills == 0) {
        failures++;
        note += "; no saturating group killed";
    }
    return Outcome{failures == 0, note};
}

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    std::string name;
    uint64_t seed = 1;
    for (int i = 1; i < argc; i++) {
        if (!strcmp(argv[i], "--case") && i + 1 < argc) name = argv[++i];
        if (!strcmp(argv[i], "--seed") && i + 1 < argc) seed = strtoull(argv[++i], nullptr, 0);
    }
    Outcome o = run_case(name, seed);
    printf("%s seed %llu: %s\n", name.c_str(), (unsigned long long)seed, o.note.c_str());
    return o.ok ? 0 : 1;
}
