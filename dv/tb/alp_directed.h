#ifndef ALP_DIRECTED_H
#define ALP_DIRECTED_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Directed rename cases. The groups go through the harness, so the model and the operand checks see them as any
// other traffic, and each case prints its stimulus, what it expected and what it saw on CASE lines.
class AlpDirected {
 public:
  AlpDirected(AlpEnv& env, const AlpCfg& cfg, const Options& o);
  static bool wanted(const Options& o) { return o.has("directed"); }
  bool check(std::string& err) const;
  void hook();
  bool report();

 private:
  struct Shown {
    int tid = 0;
    long accept = 0;
    long expect = -1;                  // cycle it must show in, -1 for no exact cycle
  };

  void cycle(AlpEnv& e);
  void stray_case(AlpEnv& e);
  void wait_case(AlpEnv& e);
  void watch_output(AlpEnv& e);
  UopP make_uop(int tid, const UopDesc& d);
  bool present(int tid, const std::vector<UopP>& slots);
  UopDesc branch_desc() const;
  UopDesc write_desc(int dst, int src0, int src1, uint64_t value) const;
  void read_ckpt_free(long expected);
  void bad(const std::string& what);

  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::string name_;
  int delay_ = 1;                      // cycles from the acceptance to the stray mispredict
  long start_ = -1;
  int step_ = 0;
  long at_ = -1;                       // cycle of the current step
  int stray_id_ = 0;
  long accept_ = -1;                   // the x4 group, or the waiting group of thread 0
  long stray_at_ = -1;
  long irq_at_ = -1;
  std::deque<Shown> expect_;           // accepted groups of the case, oldest first per thread
  long shown_ = 0;
  int failures_ = 0;
  bool done_ = false;

  // ckpt-wait
  int fill_groups_ = 0;
  int other_groups_ = 0;
  long other_ready_low_ = 0;
  long other_late_ = 0;
  long wait_shown_ = -1;
  long resolve_at_ = -1;
  bool wait_accepted_ = false;
};

#endif
