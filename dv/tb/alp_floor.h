#ifndef ALP_FLOOR_H
#define ALP_FLOOR_H

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Capacity floor registers written and read back over APB beside traffic, and the covers of the floor cases: pair
// switches, writes while a bank gates or wakes, groups short of registers in each cycle of a gating handshake,
// shortfall wakes by size, and a stalled thread that holds the spare capacity
class AlpFloors {
 public:
  AlpFloors(AlpEnv& env, const AlpCfg& cfg, const FloorKnobs& k, const Options& o, uint64_t seed);
  // reset values read, then the preset floors written and read back, queued before traffic
  void setup();
  // traffic and monitor hooks, installed after every other user of them
  void hook();
  // covers, true when every one asked for was hit
  bool report();

 private:
  enum Phase { CLOSING, ISOLATED, OFF_ACK_HIGH, ACK_LOW_1, ACK_LOW_2, ACK_LOW_3, PHASES };
  struct Cycle {
    long cycle = -1;
    bool short_group[2] = {false, false};
    uint64_t iso[2] = {0, 0};
  };

  void sample(AlpEnv& e);
  void cycle(AlpEnv& e);
  void short_groups(bool* out) const;
  void bank_phases(int cls, bool short_group);
  void bursts(int cls);
  void spare_held();
  bool gating_seen(int cls) const;
  bool waking_seen(int cls) const;
  const Cycle* history(long cycle) const;

  void queue_write(int reg, uint32_t data, uint32_t strb, bool in_traffic);
  void queue_read(int reg);
  void queue_state_reads();
  void rewrite(int reg);
  int rnd(int lo, int hi) { return lo >= hi ? lo : lo + static_cast<int>(rng_() % (hi - lo + 1)); }
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  void hit(const std::string& name, long n = 1) { cover_[name] += n; }

  AlpEnv& env_;
  const AlpCfg& cfg_;
  FloorKnobs k_;
  std::mt19937_64 rng_;
  std::map<std::string, long> need_;

  // register model
  uint32_t value_[4] = {0, 0, 0, 0};
  long resets_seen_ = 0;
  long since_reset_ = 0;

  // traffic
  long traffic_start_ = -1;
  long next_write_ = 0;
  int aim_reg_ = -1;
  long aim_since_ = 0;

  // ports of the cycle before
  bool lm_before_ = false;
  bool lm_known_ = false;
  uint64_t en_before_[2] = {0, 0};
  uint64_t ret_before_[2] = {0, 0};
  uint64_t iso_before_[2] = {0, 0};
  std::vector<int> ack_low_run_[2];
  std::vector<long> en_fell_[2];
  std::vector<char> isolated_due_[2];  // first isolated cycle seen, judged in the next cycle
  std::vector<char> short_due_[2];
  bool gating_now_[2] = {false, false};
  bool waking_now_[2] = {false, false};
  std::deque<Cycle> hist_;

  std::map<std::string, long> cover_;
};

#endif
