#include "alp_regs.h"

// The register map is not yet specified, so every test step that needs it fails.
bool AlpRegs::need_map(const char* what) {
  why_ = std::string("register map not specified, cannot ") + what;
  env_.fail(why_);
  return false;
}

bool AlpRegs::setup(const Options& o) {
  if (o.num("move-en", 1) == 0 || o.num("zero-en", 1) == 0) return need_map("change a policy enable");
  if (o.has("cache-int") || o.has("cache-fp")) return need_map("set the register cache enables");
  if (o.has("apb-after-reset")) return need_map("read a register after reset");
  return true;
}

bool AlpRegs::finish(const Options& o) {
  if (o.has("expect-errors")) return need_map("read the error status");
  return true;
}

bool AlpRegs::read_share(double& share) {
  share = 0;
  why_ = "register map not specified, counters unreadable";
  return false;
}
