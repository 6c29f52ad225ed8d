// Unit testbench of the register cache. Every cycle the lookup results are
// compared with RcModel, and directed cases add expectations of their own.

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <functional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Valp_rcache.h"
#include "rc_model.h"
#include "verilated.h"
#include "unit_tb.h"

// BUILD CONSTANTS (interface specification, build parameters)
#if TB_LARGE
static const int RN_WIDTH = 8, TAG_W = 9, NUM_THREADS = 2, RL_SLOTS = 8;
static const int INT_OPNDS = 12, FP_OPNDS = 6, INT_WB = 6, FP_WB = 3;
static const int INT_BANK_REGS = 36, FP_BANK_REGS = 32, INT_RC = 32, FP_RC = 16;
static const int NUM_CKPTS = 16, CKPT_W = 4;
#else
static const int RN_WIDTH = 4, TAG_W = 8, NUM_THREADS = 1, RL_SLOTS = 4;
static const int INT_OPNDS = 6, FP_OPNDS = 3, INT_WB = 3, FP_WB = 2;
static const int INT_BANK_REGS = 40, FP_BANK_REGS = 32, INT_RC = 16, FP_RC = 8;
static const int NUM_CKPTS = 8, CKPT_W = 3;
#endif
static const int NUM_SRCS = 3, ENTRY_W = 6, DATA_W = 64, THREAD_W = 1;
static const int USE_W = 4;
static const int FP_FILLS = (FP_OPNDS / 3) * 2;
#if TB_FP
static const bool IS_FP = true;
static const char* CLASS_NAME = "fp";
#else
static const bool IS_FP = false;
static const char* CLASS_NAME = "int";
#endif
#if TB_LARGE
static const char* BUILD_NAME = "large";
#else
static const char* BUILD_NAME = "small";
#endif

static RcConfig make_config() {
  RcConfig c;
  c.rn_width = RN_WIDTH;
  c.num_srcs = NUM_SRCS;
  c.tag_w = TAG_W;
  c.entry_w = ENTRY_W;
  c.bank_regs = IS_FP ? FP_BANK_REGS : INT_BANK_REGS;
  c.num_threads = NUM_THREADS;
  c.opnds = IS_FP ? FP_OPNDS : INT_OPNDS;
  c.wb_ports = IS_FP ? FP_WB : INT_WB;
  c.fills = IS_FP ? FP_FILLS : 0;
  c.fill_ports = FP_FILLS;
  c.fill_slot = 2;
  c.ops = 3;
  c.rl_slots = RL_SLOTS;
  c.entries = IS_FP ? FP_RC : INT_RC;
  c.use_max = (1 << USE_W) - 1;
  c.is_fp = IS_FP;
  return c;
}

// PORT ACCESS
template <typename T>
static void setf(T& port, int lsb, int width, uint64_t value) { field_put(port, lsb, width, value); }
template <typename T>
static uint64_t getf(const T& port, int lsb, int width) { return field_get(port, lsb, width); }

// HARNESS
class Bench {
 public:
  Bench(VerilatedContext* ctx) : ctx_(ctx), cfg(make_config()), model(cfg) {
    dut = new Valp_rcache(ctx_);
    in.clear(cfg);
  }
  ~Bench() {
    dut->final();
    delete dut;
  }

  void start(const std::string& name) {
    case_name = name;
    errors = 0;
    cycle = 0;
    ctx_->errorCount(0);
    in.clear(cfg);
    reset(3);
    in.clear(cfg);
  }

  bool finish() {
    int sva = ctx_->errorCount();
    if (sva) std::printf("  %s: %d assertion failures\n", case_name.c_str(), sva);
    bool ok = errors == 0 && sva == 0;
    std::printf("%s %s_%s_%s\n", ok ? "PASS" : "FAIL", BUILD_NAME, CLASS_NAME, case_name.c_str());
    std::fflush(stdout);
    return ok;
  }

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    if (errors > 10) return;
    char buf[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    std::printf("  %s cycle %d: %s\n", case_name.c_str(), cycle, buf);
  }

  // Reset in the middle of whatever the inputs hold; the model starts over.
  void reset(int cycles) {
    edge();
    drive(in);
    drive_bus(in);
    dut->rst_n = 0;
    dut->clk = 0;
    dut->eval();
    for (int k = 0; k < cycles; k++) {
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();
    model.reset();
    bool en = in.en;
    in.clear(cfg);
    in.en = en;
    prev_look.assign(cfg.opnds, cfg.zero_tag());
    prev_hit.assign(cfg.opnds, false);
  }

  void drive(const RcInputs& v) {
    dut->cs_rc_en = v.en;
    for (int o = 0; o < cfg.opnds; o++) {
      setf(dut->ra_rc_tag, o * TAG_W, TAG_W, v.look_tag[o]);
      setf(dut->ra_served_valid, o, 1, v.served_valid[o]);
      setf(dut->ra_served_tag, o * TAG_W, TAG_W, v.served_tag[o]);
      setf(dut->ra_served_cache, o, 1, v.served_cache[o]);
    }
    for (int p = 0; p < cfg.wb_ports; p++) {
      setf(dut->wb_wb1_valid, p, 1, v.wb_valid[p]);
      setf(dut->wb_wb1_tag, p * TAG_W, TAG_W, v.wb_tag[p]);
      setf(dut->wb_wb1_data, p * DATA_W, DATA_W, v.wb_data[p]);
    }
    for (int k = 0; k < cfg.uses(); k++) {
      setf(dut->rn_use_valid, k, 1, v.use_valid[k]);
      setf(dut->rn_use_tag, k * TAG_W, TAG_W, v.use_tag[k]);
    }
    for (int k = 0; k < RN_WIDTH; k++) {
      setf(dut->rn_alloc_valid, k, 1, v.alloc_valid[k]);
      setf(dut->rn_alloc_tag, k * TAG_W, TAG_W, v.alloc_tag[k]);
    }
    for (int k = 0; k < RL_SLOTS; k++) {
      setf(dut->al_free_valid, k, 1, v.free_valid[k]);
      setf(dut->al_free_tag, k * TAG_W, TAG_W, v.free_tag[k]);
    }
    for (int k = 0; k < FP_FILLS; k++) {
      setf(dut->ra_fill_valid, k, 1, v.fill_valid[k]);
      setf(dut->ra_fill_tag, k * TAG_W, TAG_W, v.fill_tag[k]);
      setf(dut->ra_fill_data, k * DATA_W, DATA_W, v.fill_data[k]);
      setf(dut->ra_fill_tid, k * THREAD_W, THREAD_W, v.fill_tid[k]);
    }
    for (int s = 0; s < FP_FILLS / 2; s++) setf(dut->ra_fill_first, s, 1, v.fill_first[s]);
    bool act[NUM_THREADS];
    for (int t = 0; t < NUM_THREADS; t++) act[t] = v.redir[t];
    const RedirPorts redir = redir_encode(act, NUM_THREADS, NUM_CKPTS, CKPT_W, 20, (uint64_t)cycle * 2);
    dut->redir_valid = redir.valid;
    dut->redir_kind = redir.kind;
    dut->redir_ckpt = redir.ckpt;
    dut->ck_thread_live = redir.live;
  }

  // The bus tags lead WB1 by a cycle, so they are those of the next cycle's
  // WB1 requests.
  void drive_bus(const RcInputs& next) {
    for (int p = 0; p < cfg.wb_ports; p++) setf(dut->wb_tag, p * TAG_W, TAG_W, next.wb_tag[p]);
  }

  // Clock edge that ends the last cycle. It waits for the next cycle's
  // inputs, which give the bus tags sampled at the edge.
  void edge() {
    if (!pending) return;
    pending = false;
    drive(last);
    drive_bus(in);
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }

  bool dut_hit(int o) const { return getf(dut->rc_hit, o, 1) != 0; }
  uint64_t dut_data(int o) const { return getf(dut->rc_data, o * DATA_W, DATA_W); }

  // One cycle: drive, compare every lookup with the model, clock.
  void tick() {
    edge();
    drive(in);
    drive_bus(in);
    dut->eval();
    for (int o = 0; o < cfg.opnds; o++) {
      uint64_t want_data = 0;
      bool want = model.lookup(in, in.look_tag[o], &want_data);
      bool got = dut_hit(o);
      if (got != want) {
        fail("op %d tag 0x%x hit %d, model %d", o, in.look_tag[o], got, want);
      } else if (got && dut_data(o) != want_data) {
        fail("op %d tag 0x%x data %016llx, model %016llx", o, in.look_tag[o],
             (unsigned long long)dut_data(o), (unsigned long long)want_data);
      }
      prev_look[o] = in.look_tag[o];
      prev_hit[o] = want;
    }
    if ((dut->rc_err_fill != 0) != model.fill_error())
      fail("fill slot error %d, model %d", dut->rc_err_fill, model.fill_error());
    for (auto& check : checks) check();
    checks.clear();
    last = in;
    pending = true;
    model.step(in);
    bool en = in.en;
    in.clear(cfg);
    in.en = en;
    cycle++;
  }

  void idle(int n) {
    for (int k = 0; k < n; k++) tick();
  }

  // STIMULUS HELPERS
  void use(uint32_t tag, int n) {
    for (int k = 0; k < cfg.uses() && n > 0; k++) {
      if (!in.use_valid[k]) {
        in.use_valid[k] = true;
        in.use_tag[k] = tag;
        n--;
      }
    }
  }
  void alloc(uint32_t tag) { put(in.alloc_valid, in.alloc_tag, tag); }
  void free_tag(uint32_t tag) { put(in.free_valid, in.free_tag, tag); }
  void wb(uint32_t tag, uint64_t data) {
    int p = put(in.wb_valid, in.wb_tag, tag);
    in.wb_data[p] = data;
  }
  void fill(uint32_t tag, uint64_t data, int tid) {
    int p = put(in.fill_valid, in.fill_tag, tag);
    in.fill_data[p] = data;
    in.fill_tid[p] = tid;
  }
  // fill lane k of FP read slot s
  void fill_slot(int s, int k, uint32_t tag, uint64_t data, int tid) {
    int f = s * 2 + k;
    in.fill_valid[f] = true;
    in.fill_tag[f] = tag;
    in.fill_data[f] = data;
    in.fill_tid[f] = tid;
  }
  // first attempt of a three-source micro-op in FP read slot s, in R1
  void first(int s) { in.fill_first[s] = true; }
  // the three operands of FP read slot s served in R1
  void serve_slot(int s, uint32_t a, uint32_t b, uint32_t c, bool cache) {
    const uint32_t tags[3] = {a, b, c};
    for (int k = 0; k < 3; k++) {
      in.served_valid[s * 3 + k] = true;
      in.served_tag[s * 3 + k] = tags[k];
      in.served_cache[s * 3 + k] = cache;
    }
  }
  void serve(uint32_t tag, bool cache) {
    int p = put(in.served_valid, in.served_tag, tag);
    in.served_cache[p] = cache;
  }
  void look(int o, uint32_t tag) { in.look_tag[o] = tag; }

  // n renamed sources of one tag, as many per cycle as the ports take,
  // ending with the tick of the last ones
  void add_uses(uint32_t tag, int n) {
    while (n > 0) {
      int k = std::min(n, cfg.uses());
      use(tag, k);
      n -= k;
      tick();
    }
  }
  // n served requests of one tag, as many per cycle as the ports take
  void serve_many(uint32_t tag, int n, bool cache) {
    while (n > 0) {
      int k = std::min(n, cfg.opnds);
      for (int j = 0; j < k; j++) serve(tag, cache);
      n -= k;
      tick();
    }
  }

  // Hand-written expectation on the lookup of operand o in this cycle.
  void expect(int o, uint32_t tag, bool hit, uint64_t data, const char* what) {
    look(o, tag);
    std::string label = what;
    checks.push_back([this, o, tag, hit, data, label]() {
      if (dut_hit(o) != hit)
        fail("%s: tag 0x%x expected %s", label.c_str(), tag, hit ? "hit" : "miss");
      else if (hit && dut_data(o) != data)
        fail("%s: tag 0x%x wrong data", label.c_str(), tag);
    });
  }

  // Insert a value through the use table: allocate with uses, then WB1.
  void produce(uint32_t tag, int uses, uint64_t data) {
    alloc(tag);
    use(tag, uses);
    tick();
    tick();
    wb(tag, data);
    tick();
  }

  uint32_t tag_of(int bank, int entry) const { return (uint32_t)(bank << ENTRY_W | entry); }
  std::vector<uint32_t> legal_tags() const {
    std::vector<uint32_t> v;
    for (int t = 0; t < cfg.tag_space(); t++)
      if (cfg.legal(t)) v.push_back(t);
    return v;
  }

  VerilatedContext* ctx_;
  Valp_rcache* dut;
  RcConfig cfg;
  RcModel model;
  RcInputs in;
  RcInputs last;  // inputs of the cycle whose clock edge is pending
  bool pending = false;
  std::string case_name;
  int errors = 0;
  int cycle = 0;
  std::vector<uint32_t> prev_look;
  std::vector<bool> prev_hit;
  std::vector<std::function<void()>> checks;

 private:
  template <typename V>
  int put(std::vector<bool>& valid, V& tags, uint32_t tag) {
    for (size_t k = 0; k < valid.size(); k++) {
      if (!valid[k]) {
        valid[k] = true;
        tags[k] = tag;
        return (int)k;
      }
    }
    std::printf("  %s cycle %d: testbench has no free input slot\n", case_name.c_str(), cycle);
    std::printf("FAIL %s_%s_%s\n", BUILD_NAME, CLASS_NAME, case_name.c_str());
    std::exit(2);
  }
};

// RANDOM TRAFFIC
struct Knobs {
  double alloc = 0.15;
  double use = 0.25;
  double wb = 0.35;
  double fill = 0.12;
  double free = 0.05;
  double redir = 0.02;
  double serve = 0.6;
  double retry = 0.1;  // an FP slot's kept fills served as a retry
  double first = 0.0;  // an FP slot in R1 with a first attempt of a three-source micro-op
  double en_toggle = 0.0;
  double recent = 0.7;
  int pool = 0;  // zero: twice the entries plus eight
};

// A register holds one value from its free to its next free, so results and
// fills of a tag carry the same value, as the banks would give them.
struct Traffic {
  std::vector<uint32_t> pool;
  std::deque<uint32_t> recent;
  std::map<uint32_t, uint64_t> value;
};

static uint64_t value_of(Bench& b, std::mt19937_64& rng, Traffic& tr, uint32_t tag) {
  auto v = tr.value.find(tag);
  if (v != tr.value.end()) return v->second;
  uint64_t d = rng();
  // a value already cached by a directed step is kept
  RcInputs none;
  none.clear(b.cfg);
  none.en = true;
  uint64_t cached = 0;
  if (b.model.lookup(none, tag, &cached)) d = cached;
  tr.value[tag] = d;
  return d;
}

static Traffic make_traffic(Bench& b, std::mt19937_64& rng, const Knobs& kn) {
  Traffic tr;
  std::vector<uint32_t> legal = b.legal_tags();
  std::shuffle(legal.begin(), legal.end(), rng);
  int pool_n = kn.pool ? kn.pool : 2 * b.cfg.entries + 8;
  tr.pool.assign(legal.begin(), legal.begin() + pool_n);
  return tr;
}

// Fills the inputs of one cycle.
static void random_inputs(Bench& b, std::mt19937_64& rng, const Knobs& kn, Traffic& tr) {
  std::uniform_real_distribution<double> u(0.0, 1.0);
  auto pick = [&]() { return tr.pool[rng() % tr.pool.size()]; };
  auto chance = [&](double p) { return u(rng) < p; };
  RcInputs& in = b.in;
  if (chance(kn.en_toggle)) in.en = !in.en;
  for (int s = 0; s < 2 && s < RN_WIDTH; s++)
    if (chance(kn.alloc)) b.alloc(pick());
  for (int s = 0; s < b.cfg.uses(); s++)
    if (chance(kn.use)) b.use(pick(), 1);
  for (int p = 0; p < b.cfg.wb_ports; p++) {
    if (chance(kn.wb)) {
      uint32_t t = pick();
      b.wb(t, value_of(b, rng, tr, t));
      tr.recent.push_back(t);
    }
  }
  // the lanes of one slot carry the thread of one micro-op
  std::vector<int> slot_tid(b.cfg.fills / 2 + 1);
  for (int& t : slot_tid) t = (int)(rng() % NUM_THREADS);
  int lane = 0;
  for (int f = 0; f < b.cfg.fills; f++) {
    if (chance(kn.fill)) {
      uint32_t t = pick();
      b.fill(t, value_of(b, rng, tr, t), slot_tid[lane / 2]);
      lane++;
      tr.recent.push_back(t);
    }
  }
  while (tr.recent.size() > 24) tr.recent.pop_front();
  for (int s = 0; s < RL_SLOTS; s++) {
    if (chance(kn.free)) {
      uint32_t t = pick();
      b.free_tag(t);
      tr.value[t] = rng();  // the next life of the register
    }
  }
  for (int t = 0; t < NUM_THREADS; t++)
    if (chance(kn.redir)) in.redir[t] = true;
  if (kn.first > 0)
    for (int s = 0; s < b.cfg.fills / 2; s++)
      if (chance(kn.first)) b.first(s);
  // retries of split micro-ops, served from the slot's kept fills
  std::vector<bool> slot_retry(b.cfg.fills / 2, false);
  for (int s = 0; s < b.cfg.fills / 2; s++) {
    if (b.model.slot_fills(s) == 0 || !chance(kn.retry)) continue;
    uint32_t t[3];
    for (int k = 0; k < 2; k++) {
      const RcModel::Fill& f = b.model.fill_entry(s * 2 + k);
      t[k] = f.valid ? f.tag : pick();
    }
    t[2] = pick();
    b.serve_slot(s, t[0], t[1], t[2], true);
    slot_retry[s] = true;
  }
  for (int o = 0; o < b.cfg.opnds; o++) {
    if (IS_FP && o / 3 < (int)slot_retry.size() && slot_retry[o / 3]) {
      b.look(o, pick());
      continue;
    }
    if (!tr.recent.empty() && chance(kn.recent))
      b.look(o, tr.recent[rng() % tr.recent.size()]);
    else
      b.look(o, pick());
    if (chance(kn.serve)) {
      if (chance(0.85))
        b.serve(b.prev_look[o], b.prev_hit[o] && chance(0.9));
      else
        b.serve(pick(), false);
    }
  }
}

static void random_traffic(Bench& b, std::mt19937_64& rng, const Knobs& kn, int cycles) {
  Traffic tr = make_traffic(b, rng, kn);
  for (int k = 0; k < cycles; k++) {
    random_inputs(b, rng, kn, tr);
    b.tick();
  }
}

// DIRECTED CASES

// A stale tag never hits: a lookup in the free cycle, after it, and after
// reallocation with a new value.
static bool case_free_realloc(Bench& b) {
  b.start("free_realloc");
  const uint32_t t = b.tag_of(1, 3);
  const uint32_t u = b.tag_of(2, 5);
  const uint32_t v = b.tag_of(0, 7);
  b.produce(t, 2, 0x1111);
  b.produce(u, 1, 0x2222);
  b.expect(0, t, true, 0x1111, "cached value");
  b.expect(1, u, true, 0x2222, "cached value");
  b.tick();

  // free with a lookup in the same cycle
  b.free_tag(t);
  b.expect(0, t, false, 0, "lookup in free cycle");
  b.expect(1, u, true, 0x2222, "other tag");
  b.tick();
  b.expect(0, t, false, 0, "lookup after free");
  b.tick();

  // insert of a tag freed in the same cycle is dropped
  b.alloc(v);
  b.use(v, 1);
  b.idle(2);
  b.wb(v, 0x3333);
  b.free_tag(v);
  b.tick();
  b.expect(0, v, false, 0, "insert in free cycle");
  b.tick();

  // reallocation with a new value
  b.produce(t, 1, 0x4444);
  b.expect(0, t, true, 0x4444, "reallocated value");
  b.tick();

  // reallocation without a use: the old value never returns
  b.free_tag(t);
  b.tick();
  b.alloc(t);
  b.idle(2);
  b.wb(t, 0x5555);
  b.tick();
  b.expect(0, t, false, 0, "reallocated without use");
  b.tick();

  if (IS_FP) {
    b.fill(u, 0x6666, 0);
    b.free_tag(u);
    b.tick();
    b.expect(0, u, false, 0, "fill in free cycle");
    b.tick();
  }

  // free of a tag never cached and of the zero tag change nothing
  b.free_tag(b.tag_of(3, 1));
  b.expect(0, b.cfg.zero_tag(), false, 0, "zero tag");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Insertion by use count, saturation of the count, and the clear at
// allocation.
static bool case_insert_by_use(Bench& b) {
  b.start("insert_by_use");
  const uint32_t a = b.tag_of(0, 1), c = b.tag_of(0, 2), d = b.tag_of(1, 2), e = b.tag_of(1, 4);
  b.alloc(a);
  b.alloc(c);
  b.alloc(d);
  b.use(c, 1);
  b.use(d, 5);
  b.tick();
  b.tick();
  b.wb(a, 0xa);
  b.wb(c, 0xc);
  b.tick();
  b.wb(d, 0xd);
  b.tick();
  b.expect(0, a, false, 0, "no uses");
  b.expect(1, c, true, 0xc, "one use");
  b.expect(2, d, true, 0xd, "saturated uses");
  b.tick();

  // uses served before writeback leave nothing to insert
  b.alloc(e);
  b.use(e, 2);
  b.tick();
  b.serve(e, false);
  b.serve(e, false);
  b.tick();
  b.tick();
  b.wb(e, 0xe);
  b.tick();
  b.expect(0, e, false, 0, "uses served before writeback");
  b.tick();

  // a use in the allocation cycle counts, the old count does not
  const uint32_t f = b.tag_of(2, 9);
  b.alloc(f);
  b.use(f, 3);
  b.tick();
  b.free_tag(f);
  b.tick();
  b.alloc(f);
  b.tick();
  b.tick();
  b.wb(f, 0xf);
  b.tick();
  b.expect(0, f, false, 0, "count cleared at allocation");
  b.tick();

  // writeback while disabled
  const uint32_t g = b.tag_of(3, 3);
  b.alloc(g);
  b.use(g, 1);
  b.tick();
  b.tick();
  b.in.en = false;
  b.wb(g, 0x9);
  b.tick();
  b.in.en = true;
  b.expect(0, g, false, 0, "insert while disabled");
  b.tick();

  // the same tag on two writeback ports makes one entry
  if (b.cfg.wb_ports >= 2) {
    const uint32_t h = b.tag_of(2, 11);
    b.alloc(h);
    b.use(h, 1);
    b.tick();
    b.tick();
    b.wb(h, 0x77);
    b.wb(h, 0x88);
    b.tick();
    b.expect(0, h, true, 0x77, "first port wins");
    b.tick();
  }
  b.idle(2);
  return b.finish();
}

// Fills every entry: n + spare tags are allocated, the first with
// first_uses renamed sources and the others with one, and the first n are
// written back in order with values base + k. The spare tags are left for
// later inserts.
static std::vector<uint32_t> fill_entries(Bench& b, int spare, int first_uses, uint64_t base) {
  const int n = b.cfg.entries;
  std::vector<uint32_t> tags;
  for (int k = 0; k < n + spare; k++) tags.push_back(b.tag_of(k % 4, 1 + k / 4));
  for (int k = 0; k < n + spare; k++) {
    if (k % RN_WIDTH == 0 && k) b.tick();
    b.alloc(tags[k]);
    b.use(tags[k], k == 0 ? first_uses : 1);
  }
  b.tick();
  b.idle(2);
  for (int k = 0; k < n; k++) {
    b.wb(tags[k], base + k);
    b.tick();
  }
  b.idle(2);
  return tags;
}

// Allocates a register with uses renamed sources, serves served of them
// from outside the cache before its writeback, and checks the lookup in the
// cycle after the insert.
static void insert_after_served(Bench& b, uint32_t tag, int uses, int served, uint64_t data,
                                const char* what) {
  b.alloc(tag);
  b.add_uses(tag, uses);
  b.serve_many(tag, served, false);
  b.idle(1);
  b.wb(tag, data);
  b.tick();
  b.expect(0, tag, true, data, what);
  b.tick();
}

// Victim order: invalid, then least recent with no uses left, then least
// recent; a hit on the victim in the insert cycle is still delivered.
static bool case_victim_order(Bench& b) {
  b.start("victim_order");
  const int n = b.cfg.entries;
  const std::vector<uint32_t> tags = fill_entries(b, 4, 1, 0x100);
  for (int k = 0; k < n; k++) {
    b.expect(0, tags[k], true, 0x100 + k, "filled");
    b.tick();
  }

  // spend entries 2 and 4, in that order
  b.serve(tags[2], true);
  b.tick();
  b.serve(tags[4], true);
  b.tick();
  b.idle(1);

  // first new tag replaces entry 2, and a hit on it in that cycle is delivered
  b.wb(tags[n], 0x200);
  b.expect(0, tags[2], true, 0x102, "hit on victim in insert cycle");
  b.tick();
  b.expect(0, tags[2], false, 0, "least recent spent replaced");
  b.expect(1, tags[4], true, 0x104, "later spent kept");
  b.tick();
  b.wb(tags[n + 1], 0x201);
  b.tick();
  b.expect(0, tags[4], false, 0, "second spent replaced");
  b.expect(1, tags[0], true, 0x100, "live entry kept");
  b.tick();

  // no spent entry left: the least recent live entry goes
  b.wb(tags[n + 2], 0x202);
  b.tick();
  b.expect(0, tags[0], false, 0, "least recent live replaced");
  b.expect(1, tags[1], true, 0x101, "next live kept");
  b.tick();

  // an invalid entry goes before any valid one
  b.free_tag(tags[5]);
  b.tick();
  b.idle(1);
  b.wb(tags[n + 3], 0x203);
  b.tick();
  b.expect(0, tags[1], true, 0x101, "invalid entry taken first");
  b.expect(1, tags[n + 3], true, 0x203, "new value");
  b.tick();

  // back-to-back inserts never reuse last cycle's victim
  std::vector<uint32_t> more;
  for (int k = 0; k < 2 * b.cfg.wb_ports; k++) more.push_back(b.tag_of(k % 4, 20 + k / 4));
  for (size_t k = 0; k < more.size(); k++) {
    if (k % RN_WIDTH == 0 && k) b.tick();
    b.alloc(more[k]);
    b.use(more[k], 2);
  }
  b.idle(3);
  for (int k = 0; k < b.cfg.wb_ports; k++) b.wb(more[k], 0x300 + k);
  b.tick();
  for (int k = 0; k < b.cfg.wb_ports; k++) b.wb(more[b.cfg.wb_ports + k], 0x400 + k);
  b.tick();
  for (int k = 0; k < b.cfg.wb_ports && k < b.cfg.opnds; k++)
    b.expect(k, more[k], true, 0x300 + k, "first batch kept");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Remaining uses follow the use events after the insert: a source renamed
// after the result keeps its entry live, and a read served from another
// source spends it.
static bool case_uses_after_insert(Bench& b) {
  b.start("uses_after_insert");
  const int n = b.cfg.entries;
  const std::vector<uint32_t> tags = fill_entries(b, 2, 1, 0x600);

  // the only use of entry 0 is served from the cache as two more are renamed
  b.serve(tags[0], true);
  b.use(tags[0], 2);
  b.tick();
  b.idle(2);
  b.wb(tags[n], 0x700);
  b.tick();
  b.expect(0, tags[0], true, 0x600, "entry with later uses kept");
  b.expect(1, tags[1], false, 0, "least recent live replaced");
  b.tick();

  // a bypass read spends entry 5, which goes before the older live entry 2
  b.serve(tags[5], false);
  b.tick();
  b.idle(2);
  b.wb(tags[n + 1], 0x701);
  b.tick();
  b.expect(0, tags[5], false, 0, "entry spent by a bypass read replaced");
  b.expect(1, tags[2], true, 0x602, "older live entry kept");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Sources renamed in the cycle that a result's tag is on the bus count for
// its entry, once, as do those renamed before it.
static bool case_bus_cycle_uses(Bench& b) {
  b.start("bus_cycle_uses");
  const int n = b.cfg.entries;
  const int early = 1, late = 2;
  std::vector<uint32_t> tags;
  for (int k = 0; k < n + 2; k++) tags.push_back(b.tag_of(k % 4, 1 + k / 4));
  for (int k = 0; k < n + 2; k++) {
    if (k % RN_WIDTH == 0 && k) b.tick();
    b.alloc(tags[k]);
    b.use(tags[k], k == 0 ? early : 1);
  }
  b.tick();
  b.idle(2);

  // the later sources are renamed as the tag of entry 0 is on the bus
  b.use(tags[0], late);
  b.tick();
  for (int k = 0; k < n; k++) {
    b.wb(tags[k], 0xa00 + k);
    b.tick();
  }
  b.idle(2);

  // one reader served from the cache, two left
  b.serve(tags[0], true);
  b.tick();
  b.idle(2);
  b.wb(tags[n], 0xb00);
  b.tick();
  b.expect(0, tags[0], true, 0xa00, "entry with bus cycle readers left kept");
  b.expect(1, tags[1], false, 0, "least recent live replaced");
  b.tick();

  // the last two served, and the spent entry goes first
  b.serve_many(tags[0], early + late - 1, true);
  b.idle(2);
  b.wb(tags[n + 1], 0xb01);
  b.tick();
  b.expect(0, tags[0], false, 0, "entry spent by its last reader replaced");
  b.expect(1, tags[2], true, 0xa02, "older live entry kept");
  b.tick();
  b.idle(2);
  return b.finish();
}

// A register with more unserved readers than the old count width held
// keeps its entry until the last of them is served.
static bool case_long_lived_reader(Bench& b) {
  b.start("long_lived_reader");
  const int n = b.cfg.entries;
  const int readers = 8;
  const std::vector<uint32_t> tags = fill_entries(b, 2, readers, 0x800);

  // three readers served from the cache, five left
  b.serve_many(tags[0], 3, true);
  b.idle(2);
  b.wb(tags[n], 0x900);
  b.tick();
  b.expect(0, tags[0], true, 0x800, "entry with readers left kept");
  b.expect(1, tags[1], false, 0, "least recent live replaced");
  b.tick();

  // the last five served, and the spent entry goes first
  b.serve_many(tags[0], readers - 3, true);
  b.idle(2);
  b.wb(tags[n + 1], 0x901);
  b.tick();
  b.expect(0, tags[0], false, 0, "entry spent by its last reader replaced");
  b.expect(1, tags[2], true, 0x802, "older live entry kept");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Use table at the count width: below the maximum the count is exact, and a
// count that reaches the maximum is held through served reads until the
// register is allocated again.
static bool case_saturated_use(Bench& b) {
  b.start("saturated_use");
  const int max = b.cfg.use_max;
  const uint32_t p = b.tag_of(0, 12), q = b.tag_of(1, 12), r = b.tag_of(2, 12);

  // one reader short of the maximum, all but one served before writeback
  insert_after_served(b, p, max - 1, max - 2, 0xa1, "one reader left below the maximum");

  // exactly the maximum, all served: the count is held
  insert_after_served(b, r, max, max, 0xa2, "count at the maximum held");

  // past the maximum, more served than renamed
  insert_after_served(b, q, max + 5, max + 9, 0xb2, "saturated count held");

  // a new allocation ends it
  b.free_tag(q);
  b.tick();
  b.alloc(q);
  b.tick();
  b.idle(1);
  b.wb(q, 0xb3);
  b.tick();
  b.expect(0, q, false, 0, "count cleared by the allocation");
  b.tick();
  b.idle(2);
  return b.finish();
}

// An entry whose remaining uses reach the maximum after the insert stays
// live through any number of served reads, until a new register fills it.
static bool case_saturated_entry(Bench& b) {
  b.start("saturated_entry");
  const int n = b.cfg.entries;
  const int max = b.cfg.use_max;
  const std::vector<uint32_t> tags = fill_entries(b, 2, 1, 0xc00);

  // the entry saturates and is then read far more often than it counts
  b.add_uses(tags[0], max + 4);
  b.idle(1);
  b.serve_many(tags[0], max + 12, true);
  b.idle(2);
  b.wb(tags[n], 0xd00);
  b.tick();
  b.expect(0, tags[0], true, 0xc00, "saturated entry kept");
  b.expect(1, tags[1], false, 0, "least recent live replaced");
  b.tick();

  // the register is freed and allocated again with one reader
  b.free_tag(tags[0]);
  b.tick();
  b.alloc(tags[0]);
  b.use(tags[0], 1);
  b.tick();
  b.idle(1);
  b.wb(tags[0], 0xc80);
  b.tick();
  b.expect(0, tags[0], true, 0xc80, "new value inserted");
  b.tick();
  b.serve(tags[0], true);
  b.tick();
  b.idle(2);
  b.wb(tags[n + 1], 0xd01);
  b.tick();
  b.expect(0, tags[0], false, 0, "new value spent and replaced");
  b.expect(1, tags[2], true, 0xc02, "older live entry kept");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Disabling the cache invalidates every entry in the cycle it drops; fills
// still work in the FP cache.
static bool case_enable_toggle(Bench& b) {
  b.start("enable_toggle");
  const uint32_t a = b.tag_of(0, 4), c = b.tag_of(1, 4);
  b.produce(a, 2, 0xaa);
  b.expect(0, a, true, 0xaa, "enabled");
  b.tick();
  b.in.en = false;
  b.expect(0, a, false, 0, "disable cycle");
  b.tick();
  b.in.en = true;
  b.expect(0, a, false, 0, "entry gone after enable");
  b.tick();
  b.produce(c, 1, 0xcc);
  b.expect(0, c, true, 0xcc, "insert after enable");
  b.tick();

  if (IS_FP) {
    const uint32_t f = b.tag_of(2, 6), g = b.tag_of(2, 7), h = b.tag_of(2, 8);
    b.in.en = false;
    b.tick();
    b.fill_slot(0, 0, f, 0xf0, 0);
    b.fill_slot(0, 1, g, 0xf1, 0);
    b.tick();
    b.expect(0, f, true, 0xf0, "fill while disabled");
    b.expect(1, g, true, 0xf1, "second fill while disabled");
    b.tick();
    b.serve_slot(0, f, g, h, true);
    b.expect(0, f, true, 0xf0, "kept fill served by the retry");
    b.tick();
    b.expect(0, f, false, 0, "released fill gone while disabled");
    b.tick();
    b.in.en = true;
  }

  std::mt19937_64 rng(11);
  Knobs kn;
  kn.en_toggle = 0.08;
  random_traffic(b, rng, kn, 1500);
  return b.finish();
}

// FP replay fills: two entries per FP read slot, kept until the slot's
// retry is served or the thread is redirected, never victims of insertion.
static bool case_fill_hold(Bench& b) {
  b.start("fill_hold");
  const int n = b.cfg.entries;
  const int slots = b.cfg.fills / 2;
  const uint32_t a0 = b.tag_of(0, 24), a1 = b.tag_of(0, 25), a2 = b.tag_of(0, 26);
  const uint32_t c0 = b.tag_of(1, 24), c1 = b.tag_of(1, 25);

  // slot 0 keeps two fills; a second split in the slot is not kept
  b.fill_slot(0, 0, a0, 0x500, 0);
  b.fill_slot(0, 1, a1, 0x501, 0);
  b.tick();
  b.fill_slot(0, 0, c0, 0x510, 0);
  b.fill_slot(0, 1, c1, 0x511, 0);
  b.expect(0, a0, true, 0x500, "first fill kept");
  b.expect(1, a1, true, 0x501, "second fill kept");
  b.tick();
  b.expect(0, c0, false, 0, "fill into a held slot dropped");
  b.expect(1, c1, false, 0, "second lane into a held slot dropped");
  b.expect(2, a0, true, 0x500, "held slot unchanged");
  b.tick();
  if (b.model.slot_fills(0) != 2) b.fail("model keeps %d fills in slot 0", b.model.slot_fills(0));

  // insert pressure never replaces a fill entry
  std::vector<uint32_t> vals;
  for (int k = 0; k < 3 * n; k++) vals.push_back(b.tag_of(k % 4, 1 + (k / 4) % 20));
  for (int k = 0; k < 3 * n; k++) {
    if (k % RN_WIDTH == 0) {
      b.tick();
      for (int j = k; j < k + RN_WIDTH && j < 3 * n; j++) {
        b.alloc(vals[j]);
        b.use(vals[j], 1);
      }
    }
  }
  b.idle(3);
  for (int k = 0; k < 3 * n; k++) {
    b.wb(vals[k], 0x600 + k);
    if (k % b.cfg.wb_ports == b.cfg.wb_ports - 1) b.tick();
  }
  b.tick();
  b.expect(0, a0, true, 0x500, "fill kept under pressure");
  b.expect(1, a1, true, 0x501, "fill kept under pressure");
  b.tick();

  // a served read of the tag by another slot, or two operands of the slot,
  // does not release it
  if (slots > 1) b.serve_slot(1, a0, a1, a2, true);
  b.serve(a0, true);
  b.tick();
  b.in.served_valid[0] = true;
  b.in.served_tag[0] = a0;
  b.in.served_valid[1] = true;
  b.in.served_tag[1] = a1;
  b.tick();
  b.expect(0, a0, true, 0x500, "other reads do not release");
  b.tick();

  // the retry releases both, and the next split fills the slot
  b.serve_slot(0, a2, a1, a0, true);
  b.tick();
  b.fill_slot(0, 0, c0, 0x520, 0);
  b.fill_slot(0, 1, c1, 0x521, 0);
  b.expect(0, a0, false, 0, "released by the retry");
  b.tick();
  b.expect(0, c0, true, 0x520, "next fill after release");
  b.expect(1, c1, true, 0x521, "next fill after release");
  b.tick();

  // a redirect of thread 0 releases slot 0 and drops a fill of that cycle;
  // another thread's slot keeps its fills
  if (NUM_THREADS > 1 && slots > 1) {
    b.fill_slot(1, 0, a0, 0x5dd, 1);
    b.tick();
  }
  b.in.redir[0] = true;
  b.fill_slot(0, 0, a2, 0x5ee, 0);
  b.tick();
  b.expect(0, c0, false, 0, "released by the redirect");
  b.expect(1, a2, false, 0, "fill in the redirect cycle");
  if (NUM_THREADS > 1 && slots > 1) b.expect(2, a0, true, 0x5dd, "other thread kept");
  b.tick();
  if (b.model.slot_fills(0) != 0) b.fail("model keeps %d fills after redirect", b.model.slot_fills(0));
  for (int t = 0; t < NUM_THREADS; t++) b.in.redir[t] = true;
  b.tick();
  b.idle(3);

  // fills of squashed micro-ops in every slot, a redirect, then new fills
  for (int s = 0; s < slots; s++) b.fill_slot(s, 0, b.tag_of(2, 24 + s), 0x800 + s, 0);
  b.tick();
  b.in.redir[0] = true;
  b.tick();
  b.idle(2);
  for (int s = 0; s < slots; s++) b.fill_slot(s, 0, b.tag_of(3, 24 + s), 0x8f0 + s, 0);
  b.tick();
  for (int s = 0; s < slots; s++) b.expect(s, b.tag_of(3, 24 + s), true, 0x8f0 + s, "fill after squash");
  b.tick();

  std::mt19937_64 rng(23);
  Knobs kn;
  kn.fill = 0.4;
  kn.redir = 0.01;
  kn.retry = 0.3;
  random_traffic(b, rng, kn, 2000);
  return b.finish();
}

// Back-to-back split micro-ops with all sources in one bank on every FP read
// slot, retried oldest first, with the use-based entries all live. Each slot
// holds one micro-op's fills at a time; the next one is kept only after the
// retry of the one before is served.
static bool case_fill_slots_full(Bench& b) {
  b.start("fill_slots_full");
  const int n = b.cfg.entries;
  const int slots = b.cfg.fills / 2;

  // fill the use-based entries with live values
  std::vector<uint32_t> vals;
  for (int k = 0; k < n; k++) vals.push_back(b.tag_of(k % 4, 1 + k / 4));
  for (int k = 0; k < n; k++) {
    if (k % RN_WIDTH == 0) b.tick();
    b.alloc(vals[k]);
    b.use(vals[k], 3);
  }
  b.idle(3);
  for (int k = 0; k < n; k++) {
    b.wb(vals[k], 0x900 + k);
    if (k % b.cfg.wb_ports == b.cfg.wb_ports - 1) b.tick();
  }
  b.idle(2);
  for (int k = 0; k < n && k < b.cfg.opnds; k++) b.expect(k, vals[k], true, 0x900 + k, "cache full");
  b.tick();

  // five micro-ops per slot, each with its sources in one bank: u issues at cycle u, its
  // fill arrives a cycle later, its retry two cycles after its attempt
  const int uops = 5;
  auto src = [&](int s, int u, int k) { return b.tag_of(2 + s % 2, 8 + u * 3 + k); };
  std::vector<std::vector<int>> done(slots, std::vector<int>(uops, 0));
  for (int u = 0; u < uops; u++) {
    // first attempt of u on every slot, filled in R1
    for (int s = 0; s < slots; s++) {
      b.fill_slot(s, 0, src(s, u, 0), 0xa000 + s * 256 + u * 4 + 0, 0);
      b.fill_slot(s, 1, src(s, u, 1), 0xa000 + s * 256 + u * 4 + 1, 0);
    }
    b.tick();
    // a younger split issued in the same slot before the replay was known
    // finds the slot held and is not kept
    for (int s = 0; s < slots; s++) {
      b.fill_slot(s, 0, src(s, u + 1, 0), 0xbad, 0);
      b.fill_slot(s, 1, src(s, u + 1, 1), 0xbad, 0);
      b.expect(s * 3, src(s, u, 0), true, 0xa000 + s * 256 + u * 4 + 0, "fill kept");
      b.expect(s * 3 + 1, src(s, u, 1), true, 0xa000 + s * 256 + u * 4 + 1, "fill kept");
    }
    b.tick();
    // the oldest micro-op's retry, served from its fills and one port
    for (int s = 0; s < slots; s++) {
      b.expect(s * 3, src(s, u + 1, 0), false, 0, "younger split not kept");
      b.serve_slot(s, src(s, u, 0), src(s, u, 1), src(s, u, 2), true);
    }
    b.tick();
    for (int s = 0; s < slots; s++) b.expect(s * 3, src(s, u, 0), false, 0, "released after the retry");
    b.tick();
  }
  // the use-based entries are all still there
  for (int k = 0; k < n && k < b.cfg.opnds; k++) b.expect(k, vals[k], true, 0x900 + k, "use-based kept");
  b.tick();
  return b.finish();
}

// A free racing a fill: in the fill cycle, while the fill is kept, and a
// lookup in the free cycle.
static bool case_fill_free_race(Bench& b) {
  b.start("fill_free_race");
  const uint32_t a0 = b.tag_of(2, 10), a1 = b.tag_of(2, 11), a2 = b.tag_of(2, 12);
  b.fill_slot(0, 0, a0, 0xc0, 0);
  b.fill_slot(0, 1, a1, 0xc1, 0);
  b.free_tag(a0);
  b.tick();
  b.expect(0, a0, false, 0, "fill freed in its cycle dropped");
  b.expect(1, a1, true, 0xc1, "other lane kept");
  b.tick();
  b.free_tag(a1);
  b.expect(0, a1, false, 0, "lookup in the free cycle");
  b.tick();
  b.expect(0, a1, false, 0, "kept fill dropped by the free");
  b.tick();
  if (b.model.slot_fills(0) != 0) b.fail("model keeps %d fills", b.model.slot_fills(0));
  // the slot is free again
  b.fill_slot(0, 0, a2, 0xc2, 0);
  b.tick();
  b.expect(0, a2, true, 0xc2, "slot free after the frees");
  b.tick();
  // an allocation of a kept tag removes it a cycle later
  b.alloc(a2);
  b.tick();
  b.tick();
  b.expect(0, a2, false, 0, "fill dropped after allocation");
  b.tick();
  std::mt19937_64 rng(29);
  Knobs kn;
  kn.fill = 0.5;
  kn.free = 0.2;
  kn.retry = 0.2;
  kn.pool = 24;
  random_traffic(b, rng, kn, 2000);
  return b.finish();
}

// An allocation invalidates a leftover entry of its tag, which only a result
// written for a free register can leave, and drops inserts of the next cycle.
static bool case_alloc_invalidate(Bench& b) {
  b.start("alloc_invalidate");
  const uint32_t t = b.tag_of(1, 8);
  b.produce(t, 2, 0xdead);
  b.expect(0, t, true, 0xdead, "leftover entry");
  b.tick();
  b.alloc(t);
  b.tick();
  b.wb(t, 0xbad);
  b.expect(0, t, true, 0xdead, "cycle after allocation");
  b.tick();
  b.expect(0, t, false, 0, "invalidated after allocation");
  b.tick();
  b.idle(1);
  b.wb(t, 0x600d);
  b.tick();
  b.expect(0, t, false, 0, "new value without uses");
  b.tick();
  b.idle(2);
  return b.finish();
}

// Fills of a thread redirected in the fill cycle or the two cycles before are
// not held; a fill three cycles after is.
static bool case_fill_redirect_window(Bench& b) {
  b.start("fill_redirect_window");
  const uint32_t f0 = b.tag_of(0, 20), f1 = b.tag_of(1, 20), f2 = b.tag_of(2, 20), f3 = b.tag_of(3, 20);
  b.in.redir[0] = true;
  b.fill(f0, 0x10, 0);
  b.tick();
  b.fill(f1, 0x11, 0);
  b.tick();
  b.fill(f2, 0x12, 0);
  b.tick();
  b.fill(f3, 0x13, 0);
  b.tick();
  b.expect(0, f0, false, 0, "fill in redirect cycle");
  b.expect(1, f1, false, 0, "fill one cycle after redirect");
  b.expect(2, f2, false, 0, "fill two cycles after redirect");
  b.tick();
  b.expect(0, f3, true, 0x13, "fill three cycles after redirect");
  b.tick();
  if (b.model.slot_fills(0) != 1) b.fail("model keeps %d fills, expected 1", b.model.slot_fills(0));
  b.idle(2);
  return b.finish();
}

// A first attempt of a three-source micro-op in a slot that keeps fills
// breaks the slot rule: the error pulses and its own fills replace the kept
// ones. A retry that finds the slot held keeps the old behaviour.
static bool case_fill_takeover(Bench& b) {
  b.start("fill_takeover");
  const int slots = b.cfg.fills / 2;
  const int other = NUM_THREADS > 1 ? 1 : 0;
  const uint32_t a0 = b.tag_of(0, 24), a1 = b.tag_of(0, 25), a2 = b.tag_of(0, 26);
  const uint32_t c0 = b.tag_of(1, 24), c1 = b.tag_of(1, 25), c2 = b.tag_of(1, 26);
  const uint32_t d0 = b.tag_of(2, 24), d1 = b.tag_of(2, 25);
  auto error_now = [&](bool want, const char* what) {
    std::string label = what;
    b.checks.push_back([&b, want, label]() {
      if ((b.dut->rc_err_fill != 0) != want) b.fail("%s: fill slot error %d", label.c_str(), b.dut->rc_err_fill);
    });
  };

  // a first attempt into a free slot is no error
  b.fill_slot(0, 0, a0, 0x700, 0);
  b.fill_slot(0, 1, a1, 0x701, 0);
  b.first(0);
  b.tick();
  error_now(false, "first attempt into a free slot");
  b.expect(0, a0, true, 0x700, "owner fill kept");
  b.tick();

  // a retry of another micro-op in the held slot: not kept, no error
  b.fill_slot(0, 0, c0, 0x710, other);
  b.fill_slot(0, 1, c1, 0x711, other);
  b.tick();
  error_now(false, "retry into a held slot");
  b.expect(0, c0, false, 0, "retry fill not kept");
  b.expect(1, a1, true, 0x701, "owner fill still kept");
  b.tick();

  // a first attempt with fills of its own takes the slot over
  b.fill_slot(0, 0, c0, 0x720, other);
  b.fill_slot(0, 1, c1, 0x721, other);
  b.first(0);
  b.expect(0, a0, true, 0x700, "owner fill in the take-over cycle");
  b.tick();
  error_now(true, "take-over with fills");
  b.expect(0, a0, false, 0, "owner fill gone");
  b.expect(1, a1, false, 0, "owner fill gone");
  b.expect(2, c0, true, 0x720, "new fill kept");
  b.tick();
  error_now(false, "error is a pulse");
  b.expect(0, c1, true, 0x721, "new fill kept");
  b.tick();

  // the first owner retries in the slot and is not kept; the new owner's
  // retry releases the slot, after which the first owner fills again
  b.fill_slot(0, 0, a0, 0x700, 0);
  b.fill_slot(0, 1, a1, 0x701, 0);
  b.tick();
  b.expect(0, a0, false, 0, "old owner not kept");
  b.tick();
  b.serve_slot(0, c2, c1, c0, true);
  b.tick();
  b.fill_slot(0, 0, a0, 0x700, 0);
  b.fill_slot(0, 1, a1, 0x701, 0);
  b.first(0);  // R0 in the cycle the release is seen: legal
  b.tick();
  error_now(false, "first attempt after the retry was served");
  b.expect(0, a0, true, 0x700, "old owner fills again");
  b.expect(1, c0, false, 0, "released by its retry");
  b.tick();

  // a first attempt without fills takes the slot over and leaves it empty
  b.first(0);
  b.tick();
  error_now(true, "take-over without fills");
  b.expect(0, a0, false, 0, "released by the take-over");
  b.tick();
  if (b.model.slot_fills(0) != 0) b.fail("model keeps %d fills", b.model.slot_fills(0));

  // take-over in the cycle its owner's thread is redirected, and a lane of
  // the new micro-op whose tag is freed in that cycle
  b.fill_slot(0, 0, a0, 0x700, 0);
  b.fill_slot(0, 1, a1, 0x701, 0);
  b.tick();
  b.idle(3);
  b.in.redir[0] = true;
  b.fill_slot(0, 0, d0, 0x730, other);
  b.fill_slot(0, 1, d1, 0x731, other);
  b.free_tag(d0);
  b.first(0);
  b.tick();
  error_now(true, "take-over in the redirect cycle");
  b.expect(0, a0, false, 0, "released");
  b.expect(1, d0, false, 0, "freed lane dropped");
  if (other != 0) b.expect(2, d1, true, 0x731, "other thread's lane kept");
  b.tick();
  b.idle(3);
  for (int t = 0; t < NUM_THREADS; t++) b.in.redir[t] = true;
  b.tick();
  b.idle(3);

  // violations in every slot at once, and none in a slot next to it
  for (int s = 0; s < slots; s++) {
    b.fill_slot(s, 0, b.tag_of(3, 20 + 2 * s), 0x740 + s, 0);
    b.fill_slot(s, 1, b.tag_of(3, 21 + 2 * s), 0x750 + s, 0);
  }
  b.tick();
  for (int s = 0; s < slots; s++) {
    b.fill_slot(s, 0, b.tag_of(2, 10 + s), 0x760 + s, 0);
    if (s % 2 == 0) b.first(s);
  }
  b.tick();
  error_now(true, "take-over in even slots");
  for (int s = 0; s < slots; s++) {
    if (s % 2 == 0)
      b.expect(s, b.tag_of(2, 10 + s), true, 0x760 + s, "taken over");
    else
      b.expect(s, b.tag_of(3, 20 + 2 * s), true, 0x740 + s, "kept");
  }
  b.tick();

  std::mt19937_64 rng(31);
  Knobs kn;
  kn.fill = 0.4;
  kn.first = 0.1;
  kn.retry = 0.2;
  kn.redir = 0.01;
  random_traffic(b, rng, kn, 3000);
  return b.finish();
}

// The free reaches the cache from a flop, a cycle after the count reaches
// zero, and rename's allocation and use events come from its output
// register. A result in WB1 between the two is inserted and then removed by
// the free, a fill in flight is dropped, and the new value after the
// reallocation hits with the use count of its own group.
static bool case_free_registered(Bench& b) {
  b.start("free_registered");
  const uint32_t t = b.tag_of(1, 12);
  const uint32_t u = b.tag_of(2, 12);
  const uint32_t f0 = b.tag_of(3, 12), f1 = b.tag_of(3, 13);

  // count reaches zero in cycle z with a result of the tag in WB1; the
  // free follows in z+1 with the tag looked up
  b.alloc(t);
  b.use(t, 2);
  b.idle(4);
  b.wb(t, 0x1234);  // z
  b.tick();
  b.free_tag(t);  // z+1
  b.expect(0, t, false, 0, "lookup in the registered free cycle");
  b.tick();
  b.expect(0, t, false, 0, "lookup after the free");
  b.tick();

  // a result of the tag in WB1 in the free cycle is not inserted
  b.alloc(u);
  b.use(u, 1);
  b.idle(4);
  b.free_tag(u);
  b.wb(u, 0x2345);
  b.tick();
  b.expect(0, u, false, 0, "result in the free cycle");
  b.tick();

  if (IS_FP) {
    // fills read before the free are kept, and the free removes the one of
    // its tag; a fill landing in the free cycle of its tag is dropped
    b.fill_slot(0, 0, f0, 0x3456, 0);
    b.fill_slot(0, 1, f1, 0x4567, 0);
    b.tick();
    b.free_tag(f0);
    b.expect(0, f0, false, 0, "kept fill in the free cycle");
    b.expect(1, f1, true, 0x4567, "other fill in the free cycle");
    b.tick();
    b.expect(0, f0, false, 0, "kept fill after the free");
    b.expect(1, f1, true, 0x4567, "other fill kept");
    b.tick();
    b.serve_slot(0, f1, f0, u, true);
    b.tick();
    b.free_tag(f0);
    b.fill_slot(0, 0, f0, 0x3457, 0);
    b.tick();
    b.expect(0, f0, false, 0, "fill in flight of a freed tag");
    b.tick();
    b.idle(2);
  }

  // reallocation four cycles after the free, from the output register:
  // the allocation and the uses of its group come together, a younger
  // group's use a cycle later, and the result three cycles after that
  b.free_tag(t);
  b.tick();
  b.idle(3);
  b.alloc(t);
  b.use(t, 1);
  b.expect(0, t, false, 0, "allocation cycle");
  b.tick();
  b.use(t, 1);
  b.tick();
  b.idle(2);
  b.expect(0, t, false, 0, "before the new result");
  b.wb(t, 0x5678);
  b.tick();
  b.expect(0, t, true, 0x5678, "new value");
  b.tick();
  if (b.model.use_count(t) != 2) b.fail("model use count %d, expected 2", b.model.use_count(t));
  b.serve(t, true);
  b.expect(0, t, true, 0x5678, "new value served");
  b.tick();
  b.serve(t, true);
  b.tick();
  b.idle(2);

  // the same with the free in the cycle the count reaches zero
  b.free_tag(t);
  b.expect(0, t, false, 0, "lookup of the value in its free cycle");
  b.tick();
  b.idle(2);

  std::mt19937_64 rng(37);
  Knobs kn;
  kn.free = 0.15;
  kn.alloc = 0.25;
  kn.pool = 24;
  random_traffic(b, rng, kn, 3000);
  return b.finish();
}

// Reset in the middle of traffic, with a lookup in the first cycle after.
static bool case_reset_mid(Bench& b) {
  b.start("reset_mid");
  std::mt19937_64 rng(5);
  Knobs kn;
  Traffic tr = make_traffic(b, rng, kn);
  for (int round = 0; round < 4; round++) {
    for (int k = 0; k < 300; k++) {
      random_inputs(b, rng, kn, tr);
      b.tick();
    }
    // traffic stays on the inputs while reset is asserted
    std::vector<uint32_t> seen(tr.recent.begin(), tr.recent.end());
    random_inputs(b, rng, kn, tr);
    b.reset(1 + round);
    for (int o = 0; o < b.cfg.opnds && o < (int)seen.size(); o++)
      b.expect(o, seen[o], false, 0, "first cycle after reset");
    b.tick();
  }
  random_traffic(b, rng, kn, 300);
  return b.finish();
}

static bool case_random(Bench& b, const char* name, uint64_t seed, const Knobs& kn, int cycles) {
  b.start(name);
  std::mt19937_64 rng(seed);
  random_traffic(b, rng, kn, cycles);
  return b.finish();
}

int main(int argc, char** argv) {
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  ctx->errorLimit(1000000);
  int failed = 0;
  {
    Bench b(ctx);

  failed += !case_free_realloc(b);
  failed += !case_insert_by_use(b);
  failed += !case_victim_order(b);
  failed += !case_uses_after_insert(b);
  failed += !case_bus_cycle_uses(b);
  failed += !case_long_lived_reader(b);
  failed += !case_saturated_use(b);
  failed += !case_saturated_entry(b);
  failed += !case_enable_toggle(b);
  failed += !case_alloc_invalidate(b);
  if (IS_FP) failed += !case_fill_hold(b);
  if (IS_FP) failed += !case_fill_redirect_window(b);
  if (IS_FP) failed += !case_fill_slots_full(b);
  if (IS_FP) failed += !case_fill_free_race(b);
  if (IS_FP) failed += !case_fill_takeover(b);
  failed += !case_free_registered(b);
  failed += !case_reset_mid(b);

  Knobs base;
  failed += !case_random(b, "random_base", 1, base, 5000);
  Knobs heavy;
  heavy.wb = 0.8;
  heavy.use = 0.5;
  heavy.fill = 0.5;
  heavy.free = 0.15;
  heavy.pool = b.cfg.entries + 4;
  failed += !case_random(b, "random_heavy", 2, heavy, 5000);
  Knobs sparse;
  sparse.alloc = 0.3;
  sparse.free = 0.2;
  sparse.redir = 0.1;
  sparse.en_toggle = 0.02;
  sparse.pool = 4 * b.cfg.entries;
  failed += !case_random(b, "random_churn", 3, sparse, 5000);
  if (IS_FP) {
    Knobs rule;
    rule.fill = 0.5;
    rule.first = 0.05;
    rule.retry = 0.2;
    rule.free = 0.1;
    failed += !case_random(b, "random_slot_rule", 4, rule, 5000);
  }
  }
  delete ctx;
  return failed ? 1 : 0;
}
