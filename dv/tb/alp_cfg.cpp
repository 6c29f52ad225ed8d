#include "alp_cfg.h"

#include "../../include/alp_regs.h"

#include <cstdlib>
#include <fstream>
#include <regex>
#include <sstream>

bool AlpCfg::load(const std::string& path, std::string& err) {
  std::ifstream in(path);
  if (!in) {
    err = "cannot open build constants " + path;
    return false;
  }

  // localparam [range] NAME = VALUE;
  const std::regex line_re("^\\s*localparam\\s+(\\[[^\\]]*\\]\\s*)?([A-Z_0-9]+)\\s*=\\s*([^;]+);");
  const std::regex sized_re("^\\s*[0-9]*'[dD]([0-9]+)\\s*$");
  const std::regex dec_re("^\\s*([0-9]+)\\s*$");
  std::string text;
  while (std::getline(in, text)) {
    std::smatch m;
    if (!std::regex_search(text, m, line_re)) continue;
    const std::string name = m[2];
    const std::string value = m[3];
    std::smatch v;
    if (std::regex_match(value, v, dec_re) || std::regex_match(value, v, sized_re))
      raw[name] = std::stol(v[1]);
  }

  const char* needed[] = {"NUM_THREADS", "RN_WIDTH",     "NUM_SRCS",      "LREG_W",       "TAG_W",
                          "BANK_W",      "ENTRY_W",      "NUM_BANKS",     "INT_BANK_REGS", "FP_BANK_REGS",
                          "INT_RD_SLOTS", "INT_RD_OPS",  "FP_RD_SLOTS",   "FP_RD_OPS",    "INT_WB_PORTS",
                          "FP_WB_PORTS", "RL_SLOTS",     "NUM_CKPTS",     "CKPT_W",       "CKPT_PER_GROUP",
                          "CKPT_RESERVE", "WALK_RATE",   "WALK_STEPS",    "BR_RESOLVE",   "RN_CREDIT_MAX",
                          "WQ_ENTRIES",  "INT_RC_ENTRIES", "FP_RC_ENTRIES", "CFG_LARGE"};
  for (const char* name : needed) {
    if (!raw.count(name)) {
      err = std::string("build constant ") + name + " missing in " + path;
      return false;
    }
  }

  num_threads = raw["NUM_THREADS"];
  rn_width = raw["RN_WIDTH"];
  num_srcs = raw["NUM_SRCS"];
  lreg_w = raw["LREG_W"];
  tag_w = raw["TAG_W"];
  bank_w = raw["BANK_W"];
  entry_w = raw["ENTRY_W"];
  num_banks = raw["NUM_BANKS"];
  bank_regs[0] = raw["INT_BANK_REGS"];
  bank_regs[1] = raw["FP_BANK_REGS"];
  zero_tag = (1 << tag_w) - 1;
  rd_slots[0] = raw["INT_RD_SLOTS"];
  rd_ops[0] = raw["INT_RD_OPS"];
  rd_slots[1] = raw["FP_RD_SLOTS"];
  rd_ops[1] = raw["FP_RD_OPS"];
  wb_ports[0] = raw["INT_WB_PORTS"];
  wb_ports[1] = raw["FP_WB_PORTS"];
  rl_slots = raw["RL_SLOTS"];
  num_ckpts = raw["NUM_CKPTS"];
  ckpt_w = raw["CKPT_W"];
  ckpt_per_group = raw["CKPT_PER_GROUP"];
  ckpt_reserve = raw["CKPT_RESERVE"];
  walk_rate = raw["WALK_RATE"];
  walk_steps = raw["WALK_STEPS"];
  br_resolve = raw["BR_RESOLVE"];
  credit_max = raw["RN_CREDIT_MAX"];
  wq_entries = raw["WQ_ENTRIES"];
  rc_entries[0] = raw["INT_RC_ENTRIES"];
  rc_entries[1] = raw["FP_RC_ENTRIES"];
  large = raw["CFG_LARGE"] != 0;
  if (raw.count("COUNT_W")) count_max = (1 << raw["COUNT_W"]) - 1;
  return true;
}

long AlpCfg::get(const std::string& name, bool& ok) const {
  auto it = raw.find(name);
  ok = it != raw.end();
  return ok ? it->second : 0;
}

// CAPACITY FLOOR TESTS
bool FloorKnobs::active() const {
  for (const auto& p : preset)
    if (p[0] >= 0) return true;
  return rewrite > 0 || state_reads > 0 || covers_named;
}

static bool floor_pair(const std::string& text, int* pair) {
  const auto comma = text.find(',');
  if (comma == std::string::npos) return false;
  char* end = nullptr;
  const long gate = std::strtol(text.c_str(), &end, 10);
  if (end != text.c_str() + comma) return false;
  const long wake = std::strtol(text.c_str() + comma + 1, &end, 10);
  if (*end != 0 || gate < 0 || gate > 31 || wake < 0 || wake > 31) return false;
  pair[0] = static_cast<int>(gate);
  pair[1] = static_cast<int>(wake);
  return true;
}

bool floor_options(const Options& o, FloorKnobs& k, std::string& err) {
  static const char* const names[4] = {"floor-int", "floor-fp", "floor-int-lm", "floor-fp-lm"};
  for (int r = 0; r < 4; r++) {
    const std::string text = o.str(names[r], o.str("floors", ""));
    if (text.empty()) continue;
    if (!floor_pair(text, k.preset[r])) {
      err = std::string("--") + names[r] + " takes GATE,WAKE, each 0 to 31, not " + text;
      return false;
    }
  }
  k.rewrite = static_cast<long>(o.num("floor-rewrite", k.rewrite));
  k.aim = o.num("floor-aim", k.aim);
  k.lowest = o.num("floor-lowest", k.lowest);
  k.refused = o.num("floor-refused", k.refused);
  k.state_reads = static_cast<long>(o.num("floor-state-reads", k.state_reads));
  k.phase_aim = o.num("floor-phase-aim", 0) != 0;
  static const char* const needs[] = {"need-floor-writes", "need-floor-refused", "need-floor-gating",
                                      "need-floor-waking", "need-pair-switches", "need-shortfall-wakes",
                                      "need-gating-phases", "need-spare-held", "need-short-cycles"};
  for (const char* n : needs) k.covers_named |= o.num(n, 0) != 0;
  k.trace_from = static_cast<long>(o.num("floor-trace-from", -1));
  k.trace_to = static_cast<long>(o.num("floor-trace-to", k.trace_from + 100));
  k.covers_named |= k.trace_from >= 0;
  return true;
}

// The long-miss pair has no rule of its own, so its reset value is the register header's.
uint32_t floor_reset(const AlpCfg& cfg, int reg) {
  if (reg < 2) return floor_value(cfg.rn_width + 2, cfg.rn_width);
  return cfg.large ? ALP_FLOOR_LM_RESET_LARGE : ALP_FLOOR_LM_RESET_SMALL;
}
