#ifndef ALP_APB_H
#define ALP_APB_H

#include <cstdint>
#include <string>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Operand read figures from the counters
struct ReadFigures {
  double share = 0;             // bypass, cache and queue deliveries per operand read
  double operands_read = 0;
  double conflict_replays = 0;  // replayed slots other than for an unmatched bus hint
  double replays = 0;           // ... per issued micro-op
};

// Register accesses of a test over APB: identity, policy enables, error status, counters
class AlpRegs {
 public:
  AlpRegs(AlpEnv& env, const AlpCfg& cfg) : env_(env), cfg_(cfg) {}
  bool setup(const Options& o);
  bool finish(const Options& o);
  bool read_share(double& share);
  bool read_figures(const EnvStats& s, ReadFigures& f);
  const std::string& why() const { return why_; }

 private:
  void read_expect(uint32_t addr, uint32_t value, const char* name);
  void queue_identity();
  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::string why_;
  bool counters_read_ = false;
  // counters cleared in the traffic (--count-from), -1 until done
  long count_from_ = -1;
  long count_cycles_ = 0;
  long traffic_start_ = -1;
  long cleared_at_ = -1;
  bool clearing_ = false;
  uint32_t counters_[19] = {};
};

#endif
