#ifndef ALP_CSR_H
#define ALP_CSR_H

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Register model of the control block, checked against every APB transfer at the top's port, and the register
// traffic that runs beside rename and writeback traffic
class AlpCsr {
 public:
  AlpCsr(AlpEnv& env, const AlpCfg& cfg, const Options& o, uint64_t seed);
  // register checks queued before traffic
  void setup();
  // monitor and traffic hooks, installed after every other user of them
  void hook();
  // covers, true when every one asked for was hit
  bool report();

  enum Kind { UNMAPPED, ID, CONFIG, CTRL, HEADROOM, DELAY, IDLE, STATUS, ENABLE, BANK_INT, BANK_FP, CKPT_FREE,
              CNT_CTRL, FLOOR_INT, FLOOR_FP, FLOOR_INT_LM, FLOOR_FP_LM, COUNTER };

 private:
  static const int kCounters = 19;
  struct State {
    uint32_t ctrl = 0x3F;
    uint32_t headroom = 16;
    uint32_t delay = 64;
    uint32_t idle = 256;
    uint32_t status = 0;
    uint32_t enable = 0;
    bool freeze = false;
    uint32_t floor[4] = {0, 0, 0, 0};
    bool floor_written[4] = {false, false, false, false};  // since reset
    uint32_t count[kCounters] = {};
    bool exact[kCounters] = {};  // the count is known, otherwise it is a lower bound
  };
  State reset_state() const;
  Kind kind(uint32_t addr, int* counter) const;
  bool read_only(Kind k) const;
  static bool is_floor(Kind k) { return k >= FLOOR_INT && k <= FLOOR_FP_LM; }
  // a floor write is refused when the value it leaves breaks the gap between the floors
  bool floor_refused(Kind k, uint32_t old, uint32_t data, uint32_t strb) const;
  bool modeled(int n) const { return n >= 14; }
  uint32_t headroom_mask() const { return cfg_.large ? 0x3FFu : 0x1FFu; }
  uint32_t ckpt_mask() const { return cfg_.large ? 0x1Fu : 0x0Fu; }
  uint32_t config_value() const { return cfg_.large ? 0x40120882u : 0x200A0441u; }

  // monitor
  void sample(AlpEnv& e);
  void check_read(uint32_t addr, uint32_t data, long setup);
  void fail(const std::string& what);

  // register traffic
  void cycle(AlpEnv& e);
  void traffic_end(AlpEnv& e);
  void queue_read(uint32_t addr);
  void queue_write(uint32_t addr, uint32_t data, uint32_t strb);
  void queue_sweep();
  void queue_after_reset();
  void queue_masks();
  void queue_burst();
  void queue_floor_masks();
  void queue_floor_burst();
  uint32_t any_addr(Kind k, int counter = 0);
  uint32_t low_bits();
  uint32_t strobes();
  int rnd(int lo, int hi) { return lo >= hi ? lo : lo + static_cast<int>(rng_() % (hi - lo + 1)); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::mt19937_64 rng_;
  long cycles_ = 0;
  int strays_max_ = 0;
  bool need_ = false;
  std::vector<long> resets_at_;
  bool stop_ = false;            // first failure seen, later ones follow from it

  // model state of the current cycle and of the cycle before
  State cur_;
  State prev_;
  bool prev_valid_ = false;
  long resets_seen_ = 0;
  long since_reset_ = 0;         // 1 in the first cycle after reset
  bool irq_next_ = false;        // irq expected in the next cycle
  bool setup_before_ = false;    // the cycle before was a setup phase
  bool psel_before_ = false;
  uint32_t setup_addr_ = 0;
  bool setup_write_ = false;
  long setup_since_ = 0;         // since_reset_ of that setup phase
  uint64_t en_before_[2] = {0, 0};
  uint64_t ret_before_[2] = {0, 0};
  uint64_t iso_before_[2] = {0, 0};
  uint64_t iso_before2_[2] = {0, 0};
  uint32_t due_[kCounters] = {};  // port counts of the cycle before, added at this cycle's edge
  long stray_at_ = -10;          // cycle of the last free-checkpoint request
  bool set_ckpt_next_ = false;   // CKPT is set at the edge of this cycle
  bool w1c_before_ = false;      // an effective clear of CKPT at the edge of the cycle before
  bool set_before_ = false;      // CKPT set at the edge of the cycle before
  bool accepted_since_reset_ = false;
  bool accepted_setup_ = false;  // ... before the cycle before
  bool edge_clear_ = false;      // the edge of the cycle before cleared the counters
  bool edge_frozen_ = false;     // ... or left them frozen
  long last_access_ = -10;       // last access phase, for back-to-back and idle covers

  // traffic state
  long traffic_start_ = -1;
  int gap_ = 0;
  bool stray_phase_ = false;
  int strays_ = 0;
  long next_stray_ = 0;
  bool stray_seen_ = false;
  bool sweep_due_ = false;
  uint32_t floor_queued_[4] = {0, 0, 0, 0};  // floor values after the writes queued so far

  std::map<std::string, long> cover_;
  void hit(const std::string& name, long n = 1) { cover_[name] += n; }
};

#endif
