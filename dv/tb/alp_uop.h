#ifndef ALP_UOP_H
#define ALP_UOP_H

#include <cstdint>
#include <memory>
#include <string>

// One register operand: class and logical number
struct Lreg {
  bool valid = false;
  int fp = 0;
  int num = 0;
  int index() const { return fp * 32 + num; }
};

// STREAM RECORD
struct UopDesc {
  bool move = false;
  bool zero = false;
  bool branch = false;
  Lreg dst;
  Lreg src[3];
  uint64_t value = 0;
};

// IN-FLIGHT MICRO-OP
struct Uop {
  UopDesc d;
  uint64_t seq = 0;
  int tid = 0;
  long pos = -1;  // stream index, -1 on a wrong path
  bool wrong = false;
  uint64_t src_value[3] = {0, 0, 0};

  // rename result
  long out_cycle = -1;
  int dst_tag = -1;
  int prev_tag = -1;
  int src_tag[3] = {-1, -1, -1};
  bool src_ready[3] = {false, false, false};
  bool elim = false;
  bool ckpt_valid = false;
  int ckpt_id = -1;

  // issue and execution
  bool needs_issue = false;
  int attempts = 0;
  long last_issue = -1;      // cycle of the last attempt
  uint64_t last_slots[2] = {0, 0};
  int bounded_run = 0;       // attempts in a row under the retry bound conditions
  long issue_cycle = -1;
  long exec_ready = -1;   // result due on the bus
  bool presented = false;
  long miss_until = -1;   // result held by a long miss until this cycle
  long wb_cycle = -1;
  bool executed = false;
  long done_cycle = -1;

  // branch outcome
  bool mispredict = false;
  bool resolved = false;
  long resolve_cycle = -1;

  bool squashed = false;
  bool committed = false;

  // protocol errors driven on purpose
  bool x0_dst = false;   // shown with integer x0 as destination
  bool no_ckpt = false;  // third branch of its group

  // three-source FP slot rule
  int fp3_slot = -1;       // FP read slot whose fill entries it holds
  int fp3_attempts = 0;    // attempts since its slot's fill entries were free
  bool fp3_timed = false;  // every retry in its slot two cycles after the replay
  bool fp3_one_bank = false;
  int read_age = 0;        // aimed age of the first attempt, 0 for none
};

typedef std::shared_ptr<Uop> UopP;

std::string lreg_name(const Lreg& r);

#endif
