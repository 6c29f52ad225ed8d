#ifndef ALP_REGS_H
#define ALP_REGS_H

#include <cstdint>
#include <string>

#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_options.h"

// Register accesses of a test over APB: policy enables, error status, counters
class AlpRegs {
 public:
  AlpRegs(AlpEnv& env, const AlpCfg& cfg) : env_(env), cfg_(cfg) {}
  bool setup(const Options& o);
  bool finish(const Options& o);
  bool read_share(double& share);
  const std::string& why() const { return why_; }

 private:
  bool need_map(const char* what);
  AlpEnv& env_;
  const AlpCfg& cfg_;
  std::string why_;
};

#endif
