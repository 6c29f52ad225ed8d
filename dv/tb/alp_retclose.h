#ifndef ALP_RETCLOSE_H
#define ALP_RETCLOSE_H

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Groups short of registers while a bank of the class closes for retention. The monitor finds each retention entry
// at the ports (iso rising with ret rising a cycle later, decided four cycles before the iso rise), from an entry
// that raised iso and fell back to on without ret, and from a bank state read in the closing cycles, since an entry
// that a shortfall wake abandons before iso rises does not show otherwise. It judges the wait of every group in the
// first rename stage with the banks of an entry not offered from the cycle after its decision. The aim drains the
// renaming thread's offer one group at a time while its commits are held, then raises the long-miss stall input
// and presents a full group so that the group is first short in the cycle after the retention decision. A chain aim
// drains with groups of two and fires only where every bank that enters holds fewer than two free registers.
class AlpRetClose {
 public:
  AlpRetClose(AlpEnv& env, const AlpCfg& cfg, const Options& o, uint64_t seed);
  static bool wanted(const Options& o);
  void hook();
  // covers and the longest judged wait, false when a need is not met
  bool report();

 private:
  enum AimState { AIM_IDLE, AIM_STEP, AIM_FIRED, AIM_DONE };
  struct Cycle {
    long cycle = -1;
    bool cover = false;                // credit covers the groups in rename
    std::vector<char> free_tags[2];    // per tag, free in the model and freed at least three cycles before
    std::vector<char> offered[2];      // per bank, at the ports
  };
  struct Group {
    int tid = 0;
    long accept = 0;
    long shown = -1;
    bool killed = false;
    bool judged = false;
    int want[2] = {0, 0};
    std::vector<UopP> slots;
    std::vector<std::pair<int, int>> tags;  // class and new tag, once shown
  };
  struct Entry {
    int cls = 0;
    int bank = 0;
    long decided = 0;
    bool retained = false;             // ret rose in X+5
  };

  void sample(AlpEnv& e);
  void cycle(AlpEnv& e);
  void track_groups(AlpEnv& e);
  void track_entries(AlpEnv& e);
  bool add_entry(int cls, int bank, long decided, const char* how);
  void read_state(AlpEnv& e);
  void judge(const Group& g);
  bool closing(int cls, int bank, long cycle, const Entry** which) const;
  const Cycle* history(long cycle) const;
  void aim(AlpEnv& e);
  bool rename_empty(const AlpEnv& e) const;
  uint64_t lm_bit() const;
  int bank_free(const AlpEnv& e, int cls, int bank) const;
  void hit(const std::string& name, long n = 1) { cover_[name] += n; }

  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::mt19937_64 rng_;
  bool aim_on_ = false;
  bool chain_aim_ = false;            // fire only where every bank that enters holds fewer than two free registers
  int limit_ = 4;
  int bound_ = 2;                     // stall cycles for a shortfall that one decision covers
  bool trace_ = false;
  int window_ = 48;                   // micro-ops in flight of the renaming thread outside the drains

  // monitor
  std::deque<Cycle> hist_;
  std::deque<Group> groups_;          // accepted, not yet judged
  std::vector<Entry> entries_;
  uint64_t iso_before_[2] = {0, 0};
  uint64_t iso_before2_[2] = {0, 0};
  uint64_t ret_before_[2] = {0, 0};
  std::vector<long> iso_rise_[2];     // per bank, last iso rise with switch_en high
  long resets_seen_ = 0;
  long longest_ = 0;
  long chain_longest_ = 0;

  // aim
  AimState state_ = AIM_IDLE;
  long fire_at_ = -1;
  int fire_delay_ = 1;
  long lm_rise_ = -1;                 // cycle the aim raised the stall input
  int group_max_ = 99;                // group size limit of the test while a chain aim cuts the groups
  bool group_cut_ = false;
  long chain_fires_ = 0;              // every other chain is aimed at retained banks, the rest at closing ones
  long accepted_seen_ = 0;

  std::map<std::string, long> cover_;
};

#endif
