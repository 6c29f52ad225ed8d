#ifndef ALP_MODEL_H
#define ALP_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "alp_cfg.h"
#include "alp_uop.h"

// Reference model of the renaming state and the register values
class AlpModel {
 public:
  // Physical register state
  struct Reg {
    int count = 0;
    long written = -1;  // cycle its result was accepted, -1 without a value
    uint64_t value = 0;
    long freed = -1000;  // cycle its count reached zero
    long dec_cycle[4] = {-1, -1, -1, -1};  // releases of the last four cycles
    int dec_count[4] = {0, 0, 0, 0};
    UopP producer;
    int owner = 0;  // thread that allocated it
  };

  struct Ckpt {
    bool live = false;
    int tid = 0;
    uint64_t seq = 0;
    int map[64];
  };

  void init(const AlpCfg* cfg);
  void reset();

  // Policy seen by the rename stage
  bool move_en = true;
  bool zero_en = true;
  // Cycles before the output whose releases the count check may leave out, so a move may stay a real copy
  int count_lag = 3;

  // Checks a renamed group and applies it. Returns the number of errors found.
  int rename_group(long cycle, int tid, std::vector<UopP>& slots);
  void commit(long cycle, int tid, const Uop& u);
  void squash(long cycle, const Uop& u);
  // Raw release used by error injection: returns false when the count was zero
  bool drop_ref(long cycle, int cls, int tag);
  void result(long cycle, int cls, int tag, uint64_t data);
  // A redirect acts when it is an exception or a flush, or a mispredict naming a checkpoint live for its thread.
  // One that does not act only sets the checkpoint error bit.
  bool redirect_acts(int tid, int kind, int ckpt) const;
  // False, with no effect, for a checkpoint not live for the thread
  bool mispredict(long cycle, int tid, int ckpt);
  void flush(long cycle, int tid);
  void resolve(int ckpt);

  int spec_map(int tid, int idx) const { return map_[tid][idx]; }
  int commit_map(int tid, int idx) const { return cmap_[tid][idx]; }
  const Reg& reg(int cls, int tag) const { return regs_[cls][tag]; }
  Reg& reg(int cls, int tag) { return regs_[cls][tag]; }
  bool ckpt_live(int id) const { return ckpts_[id].live; }
  int ckpt_owner(int id) const { return ckpts_[id].live ? ckpts_[id].tid : -1; }
  int live_ckpts(int tid) const;
  int free_regs(int cls) const;
  int count_of(int cls, int tag) const { return tag == cfg_->zero_tag ? 0 : regs_[cls][tag].count; }

  // Error reporting shared with the harness
  void error(long cycle, const std::string& what);
  int errors = 0;
  int max_errors = 20;
  bool quiet = false;

  // Cover and event counts
  long saturated_moves = 0;
  long eliminated_moves = 0;
  long zero_idioms = 0;
  long renamed_uops = 0;
  long reallocations = 0;

 private:
  void add_ref(int cls, int tag);
  void note_dec(long cycle, Reg& r);

  const AlpCfg* cfg_ = nullptr;
  int map_[2][64];
  int cmap_[2][64];
  std::vector<Reg> regs_[2];
  std::vector<Ckpt> ckpts_;
};

#endif
