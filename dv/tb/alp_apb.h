#ifndef ALP_APB_H
#define ALP_APB_H

#include <cstdint>
#include <string>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Register accesses of a test over APB: identity, policy enables, error status, counters
class AlpRegs {
 public:
  AlpRegs(AlpEnv& env, const AlpCfg& cfg) : env_(env), cfg_(cfg) {}
  bool setup(const Options& o);
  bool finish(const Options& o);
  bool read_share(double& share);
  const std::string& why() const { return why_; }

 private:
  void read_expect(uint32_t addr, uint32_t value, const char* name);
  void queue_identity();
  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::string why_;
  bool counters_read_ = false;
  uint32_t counters_[19] = {};
};

#endif
