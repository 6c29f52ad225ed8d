#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_syms.h"

namespace {

// Some unit testbenches destroy their model without calling final(), so the
// counts are also written every ALP_COV_PERIOD clocks (1000 by default).
// Those runs lose at most the counts of their last ALP_COV_PERIOD - 1 clocks.
long clocks = 0;
long write_period = 0;

void write_counts() {
  const char* dir = std::getenv("ALP_COV_DIR");
  const char* prefix = std::getenv("ALP_COV_PREFIX");
  if (!dir || !*dir) return;
  const VerilatedScope* scope = Verilated::dpiScope();
  if (!scope) return;
  VerilatedContext* context = scope->symsp()->_vm_contextp__;
  const std::string file = std::string(dir) + "/" + (prefix ? prefix : "unit") + "_" +
                           std::to_string(static_cast<long>(getpid())) + ".dat";
  context->coveragep()->write(file);
}

}  // namespace

extern "C" void alp_cov_tick() {
  if (write_period == 0) {
    const char* period = std::getenv("ALP_COV_PERIOD");
    write_period = period ? std::atol(period) : 1000;
    if (write_period < 1) write_period = 1;
  }
  clocks++;
  if (clocks % write_period == 0) write_counts();
}

extern "C" void alp_cov_final() { write_counts(); }
