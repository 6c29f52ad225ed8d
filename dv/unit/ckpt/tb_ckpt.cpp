#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Valp_ckpt.h"
#include "ck_model.h"
#include "verilated.h"
#include "unit_tb.h"

// BUILD CONSTANTS
#if TB_LARGE
static const int NUM_THREADS = 2, NUM_CKPTS = 16, CKPT_W = 4, CKPT_RESERVE = 2;
static const int WALK_RATE = 8, WALK_STEP_W = 3, RL_SLOTS = 8, TAG_W = 9;
static const char* BUILD_NAME = "large";
#else
static const int NUM_THREADS = 1, NUM_CKPTS = 8, CKPT_W = 3, CKPT_RESERVE = 0;
static const int WALK_RATE = 4, WALK_STEP_W = 4, RL_SLOTS = 4, TAG_W = 8;
static const char* BUILD_NAME = "small";
#endif
static const int CKPT_PER_GROUP = 2, BR_RESOLVE = 2, MAP_ENTRIES = 64, LREG_W = 5, THREAD_W = 1;
static const int MAP_BITS = MAP_ENTRIES * TAG_W;
static const int WALK_STEPS = MAP_ENTRIES / WALK_RATE;
static const uint32_t ZERO_TAG = (1u << TAG_W) - 1;

static CkConfig make_config() {
  CkConfig c;
  c.threads = NUM_THREADS;
  c.ckpts = NUM_CKPTS;
  c.per_group = CKPT_PER_GROUP;
  c.reserve = CKPT_RESERVE;
  c.walk_rate = WALK_RATE;
  c.br_resolve = BR_RESOLVE;
  c.rl_slots = RL_SLOTS;
  c.tag_w = TAG_W;
  c.map_entries = MAP_ENTRIES;
  return c;
}

// PORT ACCESS
template <typename T>
static void put(T& port, int lsb, int width, uint64_t value) { field_put(port, lsb, width, value); }
template <typename T>
static uint64_t get(const T& port, int lsb, int width) { return field_get(port, lsb, width); }

// HARNESS
class Bench {
 public:
  Bench(VerilatedContext* ctx, uint64_t seed) : ctx_(ctx), cfg(make_config()), model(cfg), rng(seed) {
    dut = new Valp_ckpt(ctx_);
    in.clear(cfg);
    recorded.assign(NUM_CKPTS, MapImage(MAP_ENTRIES, ZERO_TAG));
  }
  ~Bench() {
    dut->final();
    delete dut;
  }

  VerilatedContext* ctx_;
  Valp_ckpt* dut;
  CkConfig cfg;
  CkModel model;
  CkIn in;
  std::mt19937_64 rng;
  std::vector<MapImage> recorded;  // last map written to each id
  int cycle = 0;
  int errors = 0;
  int err_cycles = 0;
  int restores = 0;

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
  int below(int n) { return (int)(rng() % (uint64_t)n); }

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    if (errors > 20) return;
    char buf[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    std::printf("  cycle %d: %s\n", cycle, buf);
  }

  void drive() {
    dut->rn_ck_tid = in.tid;
    for (int i = 0; i < CKPT_PER_GROUP; i++) {
      put(dut->rn_ck_reserve, i, 1, in.reserve[i]);
      put(dut->rn_ck_write, i, 1, in.write[i]);
      put(dut->rn_ck_write_id, i * CKPT_W, CKPT_W, in.write_id[i]);
      for (int e = 0; e < MAP_ENTRIES; e++)
        put(dut->rn_ck_write_map, i * MAP_BITS + e * TAG_W, TAG_W, in.write_map[i][e]);
    }
    dut->rn_ck_write_tid = in.write_tid;
    for (int t = 0; t < NUM_THREADS; t++) {
      put(dut->redir_valid, t, 1, in.redir[t]);
      put(dut->redir_kind, t * 2, 2, in.kind[t]);
      put(dut->redir_ckpt, t * CKPT_W, CKPT_W, in.redir_ckpt[t]);
    }
    for (int i = 0; i < BR_RESOLVE; i++) {
      put(dut->br_valid, i, 1, in.br[i]);
      put(dut->br_ckpt, i * CKPT_W, CKPT_W, in.br_ckpt[i]);
    }
    for (int s = 0; s < RL_SLOTS; s++) {
      put(dut->rl_valid, s, 1, in.rl_valid[s]);
      put(dut->rl_commit, s, 1, in.rl_commit[s]);
      put(dut->rl_tid, s * THREAD_W, THREAD_W, in.rl_tid[s]);
      put(dut->rl_fp, s, 1, in.rl_fp[s]);
      put(dut->rl_lreg, s * LREG_W, LREG_W, in.rl_lreg[s]);
      put(dut->rl_tag, s * TAG_W, TAG_W, in.rl_tag[s]);
    }
  }

  // Inputs applied and outputs settled, before the edge
  void settle() {
    drive();
    dut->clk = 0;
    dut->eval();
  }

  // DUT OUTPUTS
  int dut_offer_count() {
    settle();
    int n = 0;
    for (int i = 0; i < CKPT_PER_GROUP; i++) n += (int)get(dut->ck_avail_valid, in.tid * CKPT_PER_GROUP + i, 1);
    return n;
  }
  int dut_offer_id(int i) {
    settle();
    return (int)get(dut->ck_avail_id, i * CKPT_W, CKPT_W);
  }
  int dut_free() {
    settle();
    return (int)dut->ck_free_count;
  }
  bool dut_err() {
    settle();
    return dut->ck_err != 0;
  }
  bool dut_restore_valid(int t) {
    settle();
    return get(dut->ck_restore_valid, t, 1) != 0;
  }
  uint32_t dut_restore_entry(int t, int e) {
    return (uint32_t)get(dut->ck_restore_map, t * MAP_BITS + e * TAG_W, TAG_W);
  }
  bool dut_busy(int t) {
    settle();
    return get(dut->ck_walk_busy, t, 1) != 0;
  }
  bool dut_walk_valid(int t) {
    settle();
    return get(dut->ck_walk_valid, t, 1) != 0;
  }
  int dut_step(int t) {
    settle();
    return (int)get(dut->ck_walk_step, t * WALK_STEP_W, WALK_STEP_W);
  }
  uint32_t dut_walk_tag(int t, int k) {
    settle();
    return (uint32_t)get(dut->ck_walk_tag, (t * WALK_RATE + k) * TAG_W, TAG_W);
  }

  // COMPARISON WITH THE MODEL
  void compare() {
    CkOut e = model.outputs(in);
    int n = (int)e.avail_id.size();
    for (int i = 0; i < CKPT_PER_GROUP; i++) {
      bool dv = get(dut->ck_avail_valid, in.tid * CKPT_PER_GROUP + i, 1) != 0;
      if (dv != (i < n)) fail("ck_avail_valid[%d] %d, model %d (thread %d)", i, dv, i < n, in.tid);
      int id = (int)get(dut->ck_avail_id, i * CKPT_W, CKPT_W);
      if (dv && i < n && id != e.avail_id[i]) fail("ck_avail_id[%d] %d, model %d", i, id, e.avail_id[i]);
    }
    // The further offer to rename, for every thread
    for (int t = 0; t < NUM_THREADS; t++) {
      int deep = model.takeable(t);
      for (int s = 0; s < CKPT_PER_GROUP; s++) {
        bool mv = get(dut->ck_avail_more, t * CKPT_PER_GROUP + s, 1) != 0;
        bool me = deep > CKPT_PER_GROUP + s;
        if (mv != me) fail("ck_avail_more[%d] of thread %d is %d, model %d (takeable %d)", s, t, mv, me, deep);
      }
    }
    for (int t = 0; t < NUM_THREADS; t++) {
      for (int c = 0; c < NUM_CKPTS; c++) {
        bool lv = get(dut->ck_thread_live, t * NUM_CKPTS + c, 1) != 0;
        if (lv != model.thread_live(t, c))
          fail("ck_thread_live[%d] checkpoint %d is %d, model %d", t, c, lv, (int)model.thread_live(t, c));
      }
      bool rv = get(dut->ck_restore_valid, t, 1) != 0;
      if (rv != e.restore_valid[t]) fail("ck_restore_valid[%d] %d, model %d", t, rv, (int)e.restore_valid[t]);
      if (rv && e.restore_valid[t]) {
        restores++;
        for (int k = 0; k < MAP_ENTRIES; k++) {
          uint32_t got = dut_restore_entry(t, k);
          if (got != e.restore_map[t][k]) {
            fail("ck_restore_map[%d] entry %d is %03x, model %03x (checkpoint %d)", t, k, got, e.restore_map[t][k],
                 in.redir_ckpt[t]);
            break;
          }
        }
      }
      bool busy = get(dut->ck_walk_busy, t, 1) != 0;
      bool valid = get(dut->ck_walk_valid, t, 1) != 0;
      if (busy != e.walk_busy[t]) fail("ck_walk_busy[%d] %d, model %d", t, busy, (int)e.walk_busy[t]);
      if (valid != e.walk_valid[t]) fail("ck_walk_valid[%d] %d, model %d", t, valid, (int)e.walk_valid[t]);
      if (valid && e.walk_valid[t]) {
        int step = (int)get(dut->ck_walk_step, t * WALK_STEP_W, WALK_STEP_W);
        if (step != e.walk_step[t]) fail("ck_walk_step[%d] %d, model %d", t, step, e.walk_step[t]);
        for (int k = 0; k < WALK_RATE; k++) {
          uint32_t got = (uint32_t)get(dut->ck_walk_tag, (t * WALK_RATE + k) * TAG_W, TAG_W);
          if (got != e.walk_tag[t][k])
            fail("ck_walk_tag[%d][%d] %03x, model %03x (step %d)", t, k, got, e.walk_tag[t][k], e.walk_step[t]);
        }
      }
    }
    int fc = (int)dut->ck_free_count;
    if (fc != e.free_count) fail("ck_free_count %d, model %d", fc, e.free_count);
    bool err = dut->ck_err != 0;
    if (err != e.err) fail("ck_err %d, model %d", err, (int)e.err);
    err_cycles += e.err;
  }

  // One cycle: compare before the edge, then clock both
  void tick() {
    settle();
    compare();
    dut->clk = 1;
    dut->eval();
    if (!model.step(in)) fail("testbench reserved beyond the offer");
    for (int i = 0; i < CKPT_PER_GROUP; i++)
      if (in.write[i]) recorded[in.write_id[i]] = in.write_map[i];
    in.clear(cfg);
    cycle++;
  }

  void random_inputs() {
    in.tid = below(NUM_THREADS);
    for (int i = 0; i < CKPT_PER_GROUP; i++) {
      in.reserve[i] = chance(0.5);
      in.write[i] = chance(0.5);
      in.write_id[i] = below(NUM_CKPTS);
      in.write_map[i] = random_map();
    }
    in.write_tid = below(NUM_THREADS);
    for (int t = 0; t < NUM_THREADS; t++) {
      in.redir[t] = chance(0.5);
      in.kind[t] = below(4);
      in.redir_ckpt[t] = below(NUM_CKPTS);
    }
    for (int i = 0; i < BR_RESOLVE; i++) {
      in.br[i] = chance(0.5);
      in.br_ckpt[i] = below(NUM_CKPTS);
    }
    for (int s = 0; s < RL_SLOTS; s++) {
      in.rl_valid[s] = chance(0.5);
      in.rl_commit[s] = chance(0.5);
      in.rl_tid[s] = below(NUM_THREADS);
      in.rl_fp[s] = below(2);
      in.rl_lreg[s] = below(32);
      in.rl_tag[s] = (uint32_t)below(1 << TAG_W);
    }
  }

  // With noise the inputs carry random traffic during reset, which must have
  // no effect.
  void reset(int cycles, bool noise) {
    dut->rst_n = 1;
    dut->clk = 0;
    settle();
    dut->rst_n = 0;
    for (int k = 0; k < cycles; k++) {
      if (noise) random_inputs();
      settle();
      dut->clk = 1;
      dut->eval();
    }
    in.clear(cfg);
    dut->clk = 0;
    settle();
    dut->rst_n = 1;
    settle();
    model.reset();
  }

  MapImage random_map() {
    MapImage m(MAP_ENTRIES);
    m[0] = ZERO_TAG;
    for (int e = 1; e < MAP_ENTRIES; e++) m[e] = chance(0.1) ? ZERO_TAG : (uint32_t)below(1 << TAG_W);
    return m;
  }

  // INPUT BUILDERS FOR DIRECTED CASES
  std::vector<int> reserve(int t, int n) {
    in.tid = t;
    std::vector<int> ids = model.offer(t);
    if ((int)ids.size() < n) {
      fail("case needs %d checkpoints for thread %d, model offers %d", n, t, (int)ids.size());
      n = (int)ids.size();
    }
    ids.resize(n);
    for (int i = 0; i < n; i++) in.reserve[i] = true;
    return ids;
  }
  void write(int t, const std::vector<int>& ids) {
    in.write_tid = t;
    for (size_t i = 0; i < ids.size(); i++) {
      in.write[i] = true;
      in.write_id[i] = ids[i];
      in.write_map[i] = random_map();
    }
  }
  void mispredict(int t, int id) {
    in.redir[t] = true;
    in.kind[t] = KIND_MISPREDICT;
    in.redir_ckpt[t] = id;
  }
  void flush(int t, int kind) {
    in.redir[t] = true;
    in.kind[t] = kind;
    in.redir_ckpt[t] = below(NUM_CKPTS);
  }
  void resolve(int slot, int id) {
    in.br[slot] = true;
    in.br_ckpt[slot] = id;
  }
  void commit(int slot, int t, int fp, int lreg, uint32_t tag) {
    in.rl_valid[slot] = true;
    in.rl_commit[slot] = true;
    in.rl_tid[slot] = t;
    in.rl_fp[slot] = fp;
    in.rl_lreg[slot] = lreg;
    in.rl_tag[slot] = tag;
  }

  // A group with n branches of thread t: reserve, then write in RN2
  std::vector<int> place(int t, int n) {
    std::vector<int> ids = reserve(t, n);
    tick();
    write(t, ids);
    tick();
    return ids;
  }

  void idle(int n) {
    for (int k = 0; k < n; k++) tick();
  }

  // EXPLICIT EXPECTATIONS
  void expect_int(const char* what, int got, int want) {
    if (got != want) fail("%s: %d, expected %d", what, got, want);
  }
  void expect_offer(int t, const std::vector<int>& ids, const char* what) {
    in.tid = t;
    int n = dut_offer_count();
    if (n != (int)ids.size()) {
      fail("%s: thread %d offered %d, expected %d", what, t, n, (int)ids.size());
      return;
    }
    for (int i = 0; i < n; i++)
      if (dut_offer_id(i) != ids[i]) fail("%s: offer slot %d is %d, expected %d", what, i, dut_offer_id(i), ids[i]);
  }
  void expect_offer_count(int t, int n, const char* what) {
    in.tid = t;
    expect_int(what, dut_offer_count(), n);
  }
  void expect_restore(int t, int id, const char* what) {
    if (!dut_restore_valid(t)) {
      fail("%s: no restore for thread %d", what, t);
      return;
    }
    for (int e = 0; e < MAP_ENTRIES; e++) {
      if (dut_restore_entry(t, e) != recorded[id][e]) {
        fail("%s: restore entry %d is %03x, written %03x", what, e, dut_restore_entry(t, e), recorded[id][e]);
        return;
      }
    }
  }
  void expect_walk(int t, bool busy, bool valid, int step, const char* what) {
    if (dut_busy(t) != busy) fail("%s: ck_walk_busy[%d] %d, expected %d", what, t, dut_busy(t), busy);
    if (dut_walk_valid(t) != valid) fail("%s: ck_walk_valid[%d] %d, expected %d", what, t, dut_walk_valid(t), valid);
    if (valid && dut_walk_valid(t) && dut_step(t) != step)
      fail("%s: ck_walk_step[%d] %d, expected %d", what, t, dut_step(t), step);
  }

  bool finish(const std::string& name) {
    int sva = (int)ctx_->errorCount();
    if (sva) std::printf("  %d assertion failures\n", sva);
    bool ok = errors == 0 && sva == 0;
    std::printf("%s cycles %d, restores %d, error cycles %d, mismatches %d\n", name.c_str(), cycle, restores,
                err_cycles, errors);
    return ok;
  }
};

// RANDOM TRAFFIC
// The rename side reserves only offered ids and writes them in the next
// cycle unless its group is killed. The reorder buffer resolves and
// mispredicts only checkpoints it has seen written, and commits nothing of a
// thread in its walk.
struct Knobs {
  double group = 0.8;    // RN1 holds a group
  double take = 0.85;    // the group may advance
  double resolve = 0.3;  // per resolution slot
  double mispredict = 0.03;
  double flush = 0.006;
  double reflush = 0.05;  // per walk cycle
  double release = 0.5;   // per release slot
  double commit = 0.7;
  double same_entry = 0.05;
  double bad = 0.0;  // erroneous resolution or mispredict
  double reset = 0.0;
};

struct Stats {
  int reserved = 0, writes = 0, resolved = 0, mispredicts = 0, flushes = 0, restarts = 0, commits = 0;
  int short_offer = 0, killed_rn2 = 0, bad = 0, resets = 0, both_redirect = 0;
};

class Traffic {
 public:
  Traffic(Bench& bench, const Knobs& k) : b(bench), kn(k) { restart(); }

  Bench& b;
  Knobs kn;
  Stats st;
  std::vector<std::deque<int>> known;  // written checkpoints seen by the reorder buffer, oldest first
  bool rn2_valid = false;
  int rn2_tid = 0;
  std::vector<int> rn2_ids;

  void restart() {
    known.assign(NUM_THREADS, std::deque<int>());
    rn2_valid = false;
    rn2_ids.clear();
  }

  bool redirected(int t) const { return b.model.acts(b.in, t); }

  void remove_known(int id) {
    for (auto& q : known)
      for (auto it = q.begin(); it != q.end(); ++it)
        if (*it == id) {
          q.erase(it);
          return;
        }
  }

  void cycle() {
    CkIn& in = b.in;
    int rn1_tid = b.below(NUM_THREADS);
    in.tid = rn1_tid;
    std::vector<int> offer = b.model.offer(rn1_tid);

    // resolutions see the checkpoints written before this cycle
    std::vector<int> seen;
    for (auto& q : known)
      for (int id : q) seen.push_back(id);

    // REDIRECTS
    int redirects = 0;
    for (int t = 0; t < NUM_THREADS; t++) {
      if (b.model.walking(t)) {
        if (b.chance(kn.reflush)) {
          b.flush(t, b.chance(0.5) ? KIND_FLUSH : KIND_EXCEPTION);
          st.restarts++;
        }
      } else if (b.chance(kn.flush)) {
        b.flush(t, b.chance(0.5) ? KIND_FLUSH : KIND_EXCEPTION);
        known[t].clear();
        st.flushes++;
      } else if (!known[t].empty() && b.chance(kn.mispredict)) {
        int pos = b.below((int)known[t].size());
        b.mispredict(t, known[t][pos]);
        known[t].resize(pos);
        st.mispredicts++;
      } else if (b.chance(kn.bad * 0.3)) {
        // a checkpoint that thread t does not hold
        int id = b.below(NUM_CKPTS);
        if (!(b.model.live(id) && b.model.owner(id) == t)) {
          b.mispredict(t, id);
          st.bad++;
        }
      }
      redirects += in.redir[t];
    }
    if (redirects > 1) st.both_redirect++;

    // RESOLUTIONS
    for (int i = 0; i < BR_RESOLVE; i++) {
      if (!seen.empty() && b.chance(kn.resolve)) {
        int pos = b.below((int)seen.size());
        b.resolve(i, seen[pos]);
        remove_known(seen[pos]);
        seen.erase(seen.begin() + pos);
        st.resolved++;
      } else if (b.chance(kn.bad)) {
        // a free checkpoint that is not about to be reserved
        int id = b.below(NUM_CKPTS);
        bool offered = false;
        for (int o : offer) offered |= o == id;
        if (!b.model.live(id) && !offered) {
          b.resolve(i, id);
          st.bad++;
        }
      }
    }

    // RELEASES
    int hot_fp = b.below(2), hot_lreg = b.below(32);
    bool hot = b.chance(kn.same_entry);
    for (int s = 0; s < RL_SLOTS; s++) {
      if (!b.chance(kn.release)) continue;
      int t = b.below(NUM_THREADS);
      bool commit = b.chance(kn.commit) && !b.model.walking(t);
      int fp = hot ? hot_fp : b.below(2);
      int lreg = hot ? hot_lreg : b.below(32);
      if (!fp && lreg == 0) lreg = 1 + b.below(31);
      in.rl_valid[s] = true;
      in.rl_commit[s] = commit;
      in.rl_tid[s] = t;
      in.rl_fp[s] = fp;
      in.rl_lreg[s] = lreg;
      in.rl_tag[s] = (uint32_t)b.below(1 << TAG_W);
      st.commits += commit;
    }

    // RN2 WRITE
    // Rename sends the write from its flops, also when a redirect kills the
    // group in this cycle, and the unit drops it then.
    bool wrote = false;
    int wrote_tid = rn2_tid;
    std::vector<int> wrote_ids = rn2_ids;
    if (rn2_valid) {
      b.write(rn2_tid, rn2_ids);
      if (redirected(rn2_tid)) {
        st.killed_rn2++;
      } else {
        wrote = true;
        st.writes += (int)rn2_ids.size();
      }
    }

    // RN1 RESERVATION
    rn2_valid = false;
    rn2_ids.clear();
    if (b.chance(kn.group)) {
      int need = b.below(CKPT_PER_GROUP + 1);
      bool walking = b.model.walking(rn1_tid);
      if ((int)offer.size() < need) st.short_offer++;
      if (!redirected(rn1_tid) && !walking && (int)offer.size() >= need && b.chance(kn.take) && need > 0) {
        rn2_ids = b.reserve(rn1_tid, need);
        rn2_tid = rn1_tid;
        rn2_valid = true;
        st.reserved += need;
      }
    }

    b.tick();
    if (wrote)
      for (int id : wrote_ids) known[wrote_tid].push_back(id);
  }

  void run(int cycles) {
    for (int k = 0; k < cycles; k++) {
      if (b.chance(kn.reset)) {
        b.reset(1 + b.below(3), true);
        restart();
        st.resets++;
      }
      cycle();
    }
  }

  // The traffic must have reached every event it is meant to
  void require(bool cond, const char* what) {
    if (!cond) b.fail("traffic did not reach: %s", what);
  }
  void report() {
    std::printf("  reserved %d, written %d, resolved %d, mispredicts %d, flushes %d, restarts %d, commits %d\n",
                st.reserved, st.writes, st.resolved, st.mispredicts, st.flushes, st.restarts, st.commits);
    std::printf("  short offers %d, killed RN2 groups %d, bad requests %d, resets %d, two redirects %d\n",
                st.short_offer, st.killed_rn2, st.bad, st.resets, st.both_redirect);
  }
};

// CASES

static bool case_random(Bench& b, uint64_t seed) {
  Knobs kn;
  kn.bad = 0.01;
  if (seed % 2 == 0) {
    // long branch lifetimes keep the checkpoints short
    kn.resolve = 0.08;
    kn.mispredict = 0.01;
    kn.flush = 0.002;
  }
  Traffic tr(b, kn);
  tr.run(20000);
  tr.report();
  tr.require(tr.st.resolved > 100, "resolutions");
  tr.require(tr.st.mispredicts > 20, "mispredicts");
  tr.require(tr.st.flushes > 5, "flushes");
  tr.require(tr.st.short_offer > 20, "short offers");
  tr.require(tr.st.killed_rn2 > 0, "killed RN2 groups");
  tr.require(tr.st.bad > 20, "bad requests");
  tr.require(b.restores > 20, "restores");
  if (NUM_THREADS > 1) tr.require(tr.st.both_redirect > 0, "redirects of both threads");
  return b.finish("random");
}

// Fill thread t with n checkpoints in groups of two
static std::vector<int> hold(Bench& b, int t, int n) {
  std::vector<int> all;
  while (n > 0) {
    int k = n > 1 ? 2 : 1;
    std::vector<int> ids = b.place(t, k);
    all.insert(all.end(), ids.begin(), ids.end());
    n -= k;
  }
  return all;
}

// Two free checkpoints and back-to-back groups that want them
static bool case_dr2_race(Bench& b) {
  int t0 = 0, t1 = NUM_THREADS > 1 ? 1 : 0;
  if (NUM_THREADS > 1) {
    hold(b, t0, 7);
    hold(b, t1, 7);
  } else {
    hold(b, t0, NUM_CKPTS - 2);
  }
  b.expect_int("free before the race", b.dut_free(), 2);
  b.expect_offer_count(t0, 2, "offer to first group");
  b.expect_offer_count(t1, 2, "offer to second group");

  // group A takes both, group B in RN1 the cycle after sees none
  std::vector<int> a = b.reserve(t0, 2);
  b.tick();
  b.write(t0, a);
  b.expect_offer_count(t1, 0, "offer to group B after A reserved");
  b.expect_int("free after A reserved", b.dut_free(), 0);
  b.tick();
  b.expect_offer_count(t1, 0, "group B still waits");
  b.tick();

  // mispredict of A's first branch returns both, offered from the second
  // cycle after it
  b.mispredict(t0, a[0]);
  b.in.tid = t1;
  b.expect_offer_count(t1, 0, "freed ids wait in the mispredict cycle");
  b.tick();
  b.expect_restore(t0, a[0], "restore of A's first branch");
  b.expect_offer_count(t1, 0, "freed ids wait while they are released");
  b.tick();
  b.expect_offer(t1, {a[0] < a[1] ? a[0] : a[1], a[0] < a[1] ? a[1] : a[0]}, "offer after the mispredict");

  // group B takes them and is mispredicted in turn
  std::vector<int> bb = b.place(t1, 2);
  b.tick();
  b.mispredict(t1, bb[1]);
  b.tick();
  b.expect_restore(t1, bb[1], "restore of B's second branch");
  b.expect_int("free while B's second branch is released", b.dut_free(), 0);
  b.tick();
  b.expect_int("free after B's mispredict", b.dut_free(), 1);

  // one id each, back to back
  b.mispredict(t1, bb[0]);
  b.idle(2);
  b.expect_int("two free again", b.dut_free(), 2);
  std::vector<int> c = b.reserve(t0, 1);
  b.tick();
  b.write(t0, c);
  b.expect_offer_count(t1, 1, "one left for the second group");
  std::vector<int> d = b.reserve(t1, 1);
  if (d.size() == 1 && d[0] == c[0]) b.fail("second group got the first group's id %d", c[0]);
  b.tick();
  b.write(t1, d);
  b.expect_offer_count(t0, 0, "none left");
  b.expect_int("free count zero", b.dut_free(), 0);
  b.tick();
  b.idle(2);
  return b.finish("dr2_race");
}

// One thread holds all it may take, the other still gets its reserve
static bool case_reserve_rule(Bench& b) {
  int t0 = 0;
  int taken = 0;
  for (int k = 0; k < NUM_CKPTS; k++) {
    int n = (int)b.model.offer(t0).size();
    if (n == 0) break;
    b.place(t0, n);
    taken += n;
  }
  b.expect_int("checkpoints one thread can take", taken, NUM_CKPTS - (NUM_THREADS - 1) * CKPT_RESERVE);
  b.expect_offer_count(t0, 0, "offer to the full thread");
  if (NUM_THREADS > 1) {
    int t1 = 1;
    b.expect_offer_count(t1, CKPT_RESERVE, "offer to the other thread");
    b.expect_int("free count", b.dut_free(), CKPT_RESERVE);
    std::vector<int> r = b.place(t1, CKPT_RESERVE);
    b.expect_int("free count when both full", b.dut_free(), 0);
    b.expect_offer_count(t1, 0, "other thread full");

    // one of t0 resolved: both may take it, since t1 holds its reserve
    std::vector<int> h0 = b.model.held_by_age(t0);
    b.resolve(0, h0[3]);
    b.tick();
    b.expect_offer_count(t0, 0, "full thread while the resolved id is released");
    b.tick();
    b.expect_offer_count(t0, 1, "full thread after a resolution");
    b.expect_offer_count(t1, 1, "other thread after a resolution");

    // one of t1 resolved: t1 is owed one again
    b.resolve(1, r[0]);
    b.idle(2);
    b.expect_offer_count(t0, 1, "full thread while the other is owed one");
    b.expect_offer_count(t1, 2, "other thread owed one");
    b.expect_int("free count", b.dut_free(), 2);
    b.place(t0, 1);
    b.expect_offer_count(t0, 0, "full thread at its limit again");
    b.expect_offer_count(t1, 1, "other thread keeps its reserve");
  } else {
    b.expect_int("free count", b.dut_free(), 0);
    std::vector<int> h0 = b.model.held_by_age(t0);
    b.resolve(0, h0[2]);
    b.tick();
    b.expect_offer_count(t0, 0, "no offer while the resolved id is released");
    b.tick();
    b.expect_offer(t0, {h0[2]}, "offer after a resolution");
  }
  b.idle(2);
  return b.finish("reserve_rule");
}

// A mispredict frees younger checkpoints, reserved ones included, while the
// other thread reserves from what was free at the start of the cycle
static bool case_mispredict_other_reserves(Bench& b) {
  int t0 = 0;
  std::vector<int> h = hold(b, t0, 6);
  std::vector<int> rn2 = b.reserve(t0, 2);
  b.tick();
  // the group in RN2 is killed, so its write is dropped
  b.mispredict(t0, h[2]);
  b.write(t0, rn2);
  std::vector<int> free_before;
  for (int c = 0; c < NUM_CKPTS; c++)
    if (!b.model.live(c)) free_before.push_back(c);
  if (NUM_THREADS > 1) {
    int t1 = 1;
    std::vector<int> want(free_before.begin(), free_before.begin() + 2);
    b.expect_offer(t1, want, "offer to the other thread in the mispredict cycle");
    std::vector<int> r1 = b.reserve(t1, 2);
    b.tick();
    b.expect_restore(t0, h[2], "restore");
    b.write(t1, r1);
    std::vector<int> next(free_before.begin() + 2, free_before.begin() + 4);
    b.expect_offer(t1, next, "ids being released are not offered");
    b.expect_int("free count while released", b.dut_free(), NUM_CKPTS - 8 - 2);
    b.tick();
    b.expect_offer(t1, {h[2], h[3]}, "freed ids offered from the second cycle");
    b.expect_int("free count", b.dut_free(), NUM_CKPTS - 2 - 2);
    b.mispredict(t1, r1[0]);
    b.tick();
    b.expect_restore(t1, r1[0], "restore of the other thread from the write register");
  } else {
    b.expect_offer_count(t0, 0, "nothing free in the mispredict cycle");
    b.tick();
    b.expect_restore(t0, h[2], "restore");
    b.expect_offer_count(t0, 0, "nothing offered while the ids are released");
    b.tick();
    b.expect_offer(t0, {h[2], h[3]}, "freed ids offered from the second cycle");
    b.expect_int("free count", b.dut_free(), NUM_CKPTS - 2);
  }
  b.resolve(0, h[0]);
  b.resolve(1, h[1]);
  b.idle(2);
  b.expect_int("all free", b.dut_free(), NUM_CKPTS);
  b.idle(2);
  return b.finish("mispredict_other_reserves");
}

// A resolution and a mispredict free the same checkpoint
static bool case_resolve_mispredict_same(Bench& b) {
  int t = NUM_THREADS - 1;
  std::vector<int> h = hold(b, t, 3);
  b.mispredict(t, h[1]);
  b.resolve(0, h[1]);
  b.tick();
  b.expect_restore(t, h[1], "restore");
  if (b.dut_err()) b.fail("error on a resolution of the mispredicted checkpoint");
  b.tick();
  b.expect_int("free after", b.dut_free(), NUM_CKPTS - 1);
  b.idle(1);

  // resolution of a younger checkpoint that the mispredict frees
  std::vector<int> more = hold(b, t, 2);
  b.mispredict(t, h[0]);
  b.resolve(1, more[1]);
  b.tick();
  b.expect_restore(t, h[0], "restore of the oldest");
  if (b.dut_err()) b.fail("error on a resolution of a younger checkpoint");
  b.tick();
  b.expect_int("all free", b.dut_free(), NUM_CKPTS);
  b.idle(2);
  return b.finish("resolve_mispredict_same");
}

// Two resolution slots name one live checkpoint: freed once, no error
static bool case_two_resolutions(Bench& b) {
  std::vector<int> h = hold(b, 0, 3);
  b.resolve(0, h[1]);
  b.resolve(1, h[1]);
  b.tick();
  if (b.dut_err()) b.fail("ck_err on two resolutions of one checkpoint");
  b.tick();
  b.expect_int("free after", b.dut_free(), NUM_CKPTS - 2);
  b.resolve(0, h[0]);
  b.resolve(1, h[2]);
  b.tick();
  if (b.dut_err()) b.fail("ck_err on two resolutions of different checkpoints");
  b.tick();
  b.expect_int("all free", b.dut_free(), NUM_CKPTS);
  b.idle(2);
  return b.finish("two_resolutions");
}

// Errors raise ck_err in the cycle after, for one cycle, and have no other
// effect
static bool case_errors(Bench& b) {
  std::vector<int> h = hold(b, 0, 2);
  int free_id = -1;
  for (int c = NUM_CKPTS - 1; c >= 0 && free_id < 0; c--)
    if (!b.model.live(c)) free_id = c;

  b.resolve(0, free_id);
  if (b.dut_err()) b.fail("ck_err in the cycle of a bad resolution");
  b.tick();
  if (!b.dut_err()) b.fail("no ck_err after a resolution of a free checkpoint");
  b.expect_int("free after a bad resolution", b.dut_free(), NUM_CKPTS - 2);
  b.tick();
  if (b.dut_err()) b.fail("ck_err held past one cycle");

  b.resolve(0, h[1]);
  b.resolve(1, free_id);
  b.tick();
  if (!b.dut_err()) b.fail("no ck_err after a bad second resolution");
  b.tick();
  b.expect_int("good resolution still frees", b.dut_free(), NUM_CKPTS - 1);

  b.mispredict(0, free_id);
  b.tick();
  if (!b.dut_err()) b.fail("no ck_err after a mispredict of a free checkpoint");
  if (b.dut_restore_valid(0)) b.fail("restore on a mispredict of a free checkpoint");
  b.expect_int("nothing freed", b.dut_free(), NUM_CKPTS - 1);

  // a resolution of a checkpoint in the cycle after it was resolved
  b.resolve(0, h[0]);
  b.tick();
  b.resolve(1, h[0]);
  b.tick();
  if (!b.dut_err()) b.fail("no ck_err after a resolution of a checkpoint being released");
  b.expect_int("freed once", b.dut_free(), NUM_CKPTS);
  h = hold(b, 0, 1);

  if (NUM_THREADS > 1) {
    std::vector<int> o = hold(b, 1, 2);
    b.mispredict(1, h[0]);
    b.tick();
    if (!b.dut_err()) b.fail("no ck_err after a mispredict of the other thread's checkpoint");
    if (b.dut_restore_valid(1)) b.fail("restore on the other thread's checkpoint");
    b.expect_int("nothing freed by the bad mispredict", b.dut_free(), NUM_CKPTS - 3);
    b.mispredict(0, o[0]);
    b.tick();
    if (!b.dut_err()) b.fail("no ck_err after thread 0 named thread 1's checkpoint");
    b.expect_int("still nothing freed", b.dut_free(), NUM_CKPTS - 3);
    b.mispredict(1, o[0]);
    b.tick();
    b.expect_restore(1, o[0], "good mispredict after errors");
    if (b.dut_err()) b.fail("ck_err after a good mispredict");
  }
  b.mispredict(0, h[0]);
  b.tick();
  b.expect_restore(0, h[0], "good mispredict of thread 0");
  b.tick();
  b.expect_int("all free", b.dut_free(), NUM_CKPTS);
  b.idle(2);
  return b.finish("errors");
}

// Exception walk with commits of the thread in the redirect cycle
static bool case_walk_commits(Bench& b) {
  int t = 0, other = NUM_THREADS > 1 ? 1 : -1;
  // earlier commits
  for (int k = 0; k < 4; k++) {
    for (int s = 0; s < RL_SLOTS; s++) b.commit(s, t, b.below(2), 1 + b.below(31), (uint32_t)b.below(1 << TAG_W));
    b.tick();
  }
  b.commit(0, t, 1, 31, 0x21);
  b.tick();
  hold(b, t, 3);

  // redirect cycle: three commits to int x5, youngest wins, and one to f7
  uint32_t x5_tags[3] = {0x11, 0x22, 0x33};
  for (int s = 0; s < 3; s++) b.commit(s, t, 0, 5, x5_tags[s]);
  b.commit(3, t, 1, 7, 0x44);
  uint32_t f31 = 0x21;
  if (RL_SLOTS > 4) {
    b.commit(4, t, 1, 31, ZERO_TAG);
    f31 = ZERO_TAG;
  }
  if (other >= 0) b.commit(5, other, 0, 5, 0x55);
  b.flush(t, KIND_EXCEPTION);
  b.expect_walk(t, false, false, 0, "redirect cycle");
  b.tick();
  b.expect_int("checkpoints of the exception being released", b.dut_free(), NUM_CKPTS - 3);

  for (int step = 0; step < WALK_STEPS; step++) {
    b.expect_walk(t, true, true, step, "walk step");
    if (step == 1) b.expect_int("checkpoints freed by the exception", b.dut_free(), NUM_CKPTS - (other >= 0 ? 1 : 0));
    for (int k = 0; k < WALK_RATE; k++) {
      int e = step * WALK_RATE + k;
      uint32_t got = b.dut_walk_tag(t, k);
      if (e == 5 && got != 0x33) b.fail("walk entry x5 %03x, expected 033", got);
      if (e == 39 && got != 0x44) b.fail("walk entry f7 %03x, expected 044", got);
      if (e == 63 && got != f31) b.fail("walk entry f31 %03x, expected %03x", got, f31);
      if (e == 0 && got != ZERO_TAG) b.fail("walk entry x0 %03x, expected zero tag", got);
    }
    // the other thread keeps renaming and committing
    if (other >= 0) {
      if (step % 2 == 0) {
        std::vector<int> ids = b.reserve(other, 1);
        b.tick();
        b.write(other, ids);
        b.commit(0, other, 0, 6, (uint32_t)b.below(1 << TAG_W));
        continue;
      }
      b.commit(1, other, 1, 3, (uint32_t)b.below(1 << TAG_W));
    }
    b.tick();
  }
  b.expect_walk(t, false, false, 0, "after the last step");
  b.tick();
  b.expect_walk(t, false, false, 0, "idle");
  b.idle(2);
  return b.finish("walk_commits");
}

// A second flush during the walk restarts it
static bool case_flush_during_walk(Bench& b) {
  int t = NUM_THREADS - 1;
  for (int s = 0; s < RL_SLOTS; s++) b.commit(s, t, s % 2, 1 + s, 0x40 + s);
  b.tick();
  hold(b, t, 2);
  b.flush(t, KIND_FLUSH);
  b.expect_walk(t, false, false, 0, "first flush");
  b.tick();
  for (int step = 0; step < 3; step++) {
    b.expect_walk(t, true, true, step, "first walk");
    b.tick();
  }
  // the walk goes on in the cycle of the second flush
  b.flush(t, KIND_EXCEPTION);
  b.expect_walk(t, true, true, 3, "second flush");
  b.tick();
  for (int step = 0; step < WALK_STEPS; step++) {
    b.expect_walk(t, true, true, step, "restarted walk");
    if (step == 2) {
      // a mispredict of a walking thread names no live checkpoint
      b.mispredict(t, 0);
    }
    b.tick();
    if (step == 2 && !b.dut_err()) b.fail("no ck_err after a mispredict during the walk");
  }
  b.expect_walk(t, false, false, 0, "walk done");
  b.tick();

  // a flush in the last walk cycle restarts it as well
  b.flush(t, KIND_FLUSH);
  b.tick();
  b.idle(WALK_STEPS - 1);
  b.expect_walk(t, true, true, WALK_STEPS - 1, "last step");
  b.flush(t, KIND_FLUSH);
  b.expect_walk(t, true, true, WALK_STEPS - 1, "flush on the last step");
  b.tick();
  b.expect_walk(t, true, true, 0, "restart after the last step");
  b.idle(WALK_STEPS + 2);
  b.expect_walk(t, false, false, 0, "idle");
  return b.finish("flush_during_walk");
}

// Both threads redirect in one cycle, each on its own
static bool case_both_redirect(Bench& b) {
  std::vector<int> a = hold(b, 0, 2);
  std::vector<int> c = hold(b, 1, 2);
  b.mispredict(0, a[0]);
  b.mispredict(1, c[1]);
  b.tick();
  b.expect_restore(0, a[0], "thread 0 restore");
  b.expect_restore(1, c[1], "thread 1 restore");
  b.tick();
  b.expect_int("free after two mispredicts", b.dut_free(), NUM_CKPTS - 1);

  std::vector<int> d = hold(b, 0, 2);
  b.commit(0, 1, 0, 9, 0x99);
  b.commit(1, 0, 0, 9, 0x77);
  b.mispredict(0, d[1]);
  b.flush(1, KIND_EXCEPTION);
  b.expect_walk(1, false, false, 0, "thread 1 flush");
  b.expect_walk(0, false, false, 0, "thread 0 not walking");
  b.tick();
  b.expect_restore(0, d[1], "thread 0 restore beside a flush");
  b.expect_int("free while the mispredict and flush release", b.dut_free(), NUM_CKPTS - 3);
  b.expect_walk(1, true, true, 0, "thread 1 walk");
  b.tick();
  b.expect_int("free after mispredict and flush", b.dut_free(), NUM_CKPTS - 1);
  b.idle(WALK_STEPS);

  b.flush(0, KIND_FLUSH);
  b.flush(1, KIND_FLUSH);
  b.tick();
  for (int step = 0; step < WALK_STEPS; step++) {
    if (step == 1) b.expect_int("all free after two flushes", b.dut_free(), NUM_CKPTS);
    b.expect_walk(0, true, true, step, "thread 0 walk");
    b.expect_walk(1, true, true, step, "thread 1 walk");
    if (step == 9 / WALK_RATE) {
      if (b.dut_walk_tag(0, 9 % WALK_RATE) != 0x77) b.fail("thread 0 walk x9 %03x", b.dut_walk_tag(0, 9 % WALK_RATE));
      if (b.dut_walk_tag(1, 9 % WALK_RATE) != 0x99) b.fail("thread 1 walk x9 %03x", b.dut_walk_tag(1, 9 % WALK_RATE));
    }
    b.tick();
  }
  b.idle(2);
  return b.finish("both_redirect");
}

// Reset in the middle of traffic, and an access in the first cycle after
static bool case_reset_mid(Bench& b) {
  Knobs kn;
  Traffic tr(b, kn);
  for (int round = 0; round < 6; round++) {
    int t = round % NUM_THREADS;
    int access = round % 3;
    tr.run(300 + 50 * round);

    // reset in the middle of a walk
    if (access != 0) {
      b.flush(t, KIND_FLUSH);
      b.idle(3);
    }
    std::vector<int> held;
    for (int c = 0; c < NUM_CKPTS; c++)
      if (b.model.live(c)) held.push_back(c);
    b.reset(1 + round % 3, true);
    tr.restart();

    // first cycle after reset
    b.expect_int("free count after reset", b.dut_free(), NUM_CKPTS);
    for (int u = 0; u < NUM_THREADS; u++) b.expect_walk(u, false, false, 0, "no walk after reset");
    if (access == 0) {
      b.expect_offer(t, {0, 1}, "offer in the first cycle");
      std::vector<int> ids = b.reserve(t, 2);
      // a checkpoint held before reset, now free and not being reserved
      int bad_id = -1;
      for (int id : held) {
        if (id == ids[0] || id == ids[1]) continue;
        b.resolve(0, id);
        bad_id = id;
        break;
      }
      b.commit(0, t, 0, 12, 0x5a);
      b.tick();
      if (bad_id >= 0 && !b.dut_err()) b.fail("no ck_err after checkpoint %d freed by reset", bad_id);
      b.write(t, ids);
      b.tick();
      b.mispredict(t, ids[0]);
      b.tick();
      b.expect_restore(t, ids[0], "restore after reset");
    } else if (access == 1) {
      // a flush in the first cycle starts no walk, as the maps still agree
      b.commit(0, t, 1, 2, 0xa5);
      b.flush(t, KIND_EXCEPTION);
      b.expect_walk(t, false, false, 0, "flush in the first cycle");
      b.tick();
      b.expect_walk(t, false, false, 0, "no walk after a flush in the first cycle");
      b.flush(t, KIND_EXCEPTION);
      b.expect_walk(t, false, false, 0, "flush in the second cycle");
      b.tick();
      b.expect_walk(t, true, true, 0, "walk after reset");
      for (int step = 0; step < WALK_STEPS; step++) {
        for (int k = 0; k < WALK_RATE; k++) {
          int e = step * WALK_RATE + k;
          uint32_t want = e == 34 ? 0xa5 : ZERO_TAG;
          if (b.dut_walk_tag(t, k) != want) b.fail("walk entry %d after reset %03x", e, b.dut_walk_tag(t, k));
        }
        b.tick();
      }
    } else {
      // a mispredict and a resolution of checkpoints that reset freed
      b.mispredict(t, held.empty() ? 0 : held.back());
      b.resolve(1, held.empty() ? 1 : held.front());
      b.commit(RL_SLOTS - 1, t, 0, 3, 0x3c);
      b.tick();
      if (!b.dut_err()) b.fail("no ck_err after a mispredict after reset");
      if (b.dut_restore_valid(t)) b.fail("restore of a checkpoint freed by reset");
      b.expect_int("nothing held", b.dut_free(), NUM_CKPTS);
      b.expect_offer(t, {0, 1}, "offer in the second cycle");
    }
  }
  tr.run(500);
  tr.report();

  // random resets under traffic
  Knobs noisy = kn;
  noisy.reset = 0.01;
  Traffic tr2(b, noisy);
  tr2.run(4000);
  tr2.report();
  tr2.require(tr2.st.resets > 10, "resets");
  return b.finish("reset_mid");
}

// Redirect kind 3 is reserved and ignored
static bool case_reserved_kind(Bench& b) {
  int t = NUM_THREADS - 1;
  std::vector<int> h = hold(b, t, 2);
  b.in.redir[t] = true;
  b.in.kind[t] = KIND_RESERVED;
  b.in.redir_ckpt[t] = h[0];
  b.expect_walk(t, false, false, 0, "reserved kind");
  b.tick();
  if (b.dut_err()) b.fail("ck_err after a reserved redirect kind");
  if (b.dut_restore_valid(t)) b.fail("restore on a reserved redirect kind");
  b.expect_int("nothing freed", b.dut_free(), NUM_CKPTS - 2);
  b.expect_walk(t, false, false, 0, "cycle after");
  b.mispredict(t, h[0]);
  b.tick();
  b.expect_restore(t, h[0], "checkpoint still held");
  b.idle(2);
  return b.finish("reserved_kind");
}

// A mispredict on a checkpoint that its thread does not hold only sets the
// error. The thread's reservation and checkpoint write of that cycle stand,
// nothing is freed or restored, and the thread-live output is unchanged.
static bool case_mispredict_not_live(Bench& b) {
  int t = 0;
  int other = NUM_THREADS - 1;
  std::vector<int> h = hold(b, t, 2);
  std::vector<int> h_other;
  if (NUM_THREADS > 1) h_other = hold(b, other, 1);
  int free_before = b.dut_free();

  // free checkpoint, named while the thread reserves one
  std::vector<int> offer = b.model.offer(t);
  int free_id = -1;
  for (int c = NUM_CKPTS - 1; c >= 0 && free_id < 0; c--) {
    bool offered = false;
    for (int o : offer) offered |= o == c;
    if (!b.model.live(c) && !offered) free_id = c;
  }
  if (free_id < 0) b.fail("no free checkpoint outside the offer");
  std::vector<int> ids = b.reserve(t, 1);
  b.mispredict(t, free_id);
  b.tick();
  if (!b.dut_err()) b.fail("no ck_err after a mispredict on a free checkpoint");
  if (b.dut_restore_valid(t)) b.fail("restore after a mispredict on a free checkpoint");
  b.expect_int("reservation taken beside the bad mispredict", b.dut_free(), free_before - 1);
  if (!bit_get(b.dut->ck_thread_live, t * NUM_CKPTS + ids[0])) b.fail("reserved checkpoint not live for its thread");

  // the checkpoint of the other thread, named while the thread writes its new one
  // The one-thread build has no other thread, so it only writes.
  b.write(t, ids);
  if (NUM_THREADS > 1) b.mispredict(t, h_other[0]);
  b.tick();
  if (NUM_THREADS > 1) {
    if (!b.dut_err()) b.fail("no ck_err after a mispredict on another thread's checkpoint");
    if (b.dut_restore_valid(t)) b.fail("restore after a mispredict on another thread's checkpoint");
    if (!bit_get(b.dut->ck_thread_live, other * NUM_CKPTS + h_other[0])) b.fail("other thread lost its checkpoint");
  }
  b.expect_int("nothing freed", b.dut_free(), free_before - 1);
  b.idle(1);

  // the write of that cycle landed, so a mispredict on it restores its map
  b.mispredict(t, ids[0]);
  b.tick();
  b.expect_restore(t, ids[0], "checkpoint written beside the bad mispredict");
  if (b.dut_err()) b.fail("ck_err after a good mispredict");
  b.idle(2);
  if (bit_get(b.dut->ck_thread_live, t * NUM_CKPTS + ids[0])) b.fail("restored checkpoint still live");
  for (int c : h)
    if (!bit_get(b.dut->ck_thread_live, t * NUM_CKPTS + c)) b.fail("older checkpoint freed by the restore");
  return b.finish("mispredict_not_live");
}

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--case") && i + 1 < argc) name = argv[++i];
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
  }
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  ctx->errorLimit(1000000);
  bool ok = false;
  bool known = true;
  {
    Bench b(ctx, seed * 1000003 + (NUM_THREADS > 1 ? 1 : 0));
    b.reset(3, false);
    if (name == "random")
      ok = case_random(b, seed);
    else if (name == "dr2_race")
      ok = case_dr2_race(b);
    else if (name == "reserve_rule")
      ok = case_reserve_rule(b);
    else if (name == "mispredict_other_reserves")
      ok = case_mispredict_other_reserves(b);
    else if (name == "resolve_mispredict_same")
      ok = case_resolve_mispredict_same(b);
    else if (name == "two_resolutions")
      ok = case_two_resolutions(b);
    else if (name == "errors")
      ok = case_errors(b);
    else if (name == "walk_commits")
      ok = case_walk_commits(b);
    else if (name == "flush_during_walk")
      ok = case_flush_during_walk(b);
    else if (name == "both_redirect" && NUM_THREADS > 1)
      ok = case_both_redirect(b);
    else if (name == "reset_mid")
      ok = case_reset_mid(b);
    else if (name == "reserved_kind")
      ok = case_reserved_kind(b);
    else if (name == "mispredict_not_live")
      ok = case_mispredict_not_live(b);
    else
      known = false;
  }
  if (!known) std::printf("unknown case %s for the %s build\n", name.c_str(), BUILD_NAME);
  delete ctx;
  return ok ? 0 : 1;
}
