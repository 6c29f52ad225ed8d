#ifndef ALP_DIRECTED_H
#define ALP_DIRECTED_H

#include <cstdint>
#include <deque>
#include <map>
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

  // a group of the passed-over case, from its acceptance to its output
  struct CaseGroup {
    int tid = 0;
    long accept = 0;
    uint32_t slots = 0;                // slot valid bits as presented
    uint32_t branches = 0;             // branch slots
    int need = 0;                      // checkpoints it takes
    int dests = 0;                     // slots with a destination
    long first_cover = -1;             // first RN1 cycle with its checkpoints open to it
    long covered = 0;                  // RN1 cycles with its checkpoints open to it, before the one it left in
  };

  void cycle(AlpEnv& e);
  void stray_case(AlpEnv& e);
  void wait_case(AlpEnv& e);
  void passed_case(AlpEnv& e);
  void passed_watch(AlpEnv& e);
  void turn_case(AlpEnv& e);
  void turn_watch(AlpEnv& e);
  void resolve_case(AlpEnv& e);
  void resolve_watch(AlpEnv& e);
  void contest_case(AlpEnv& e);
  void limit_case(AlpEnv& e);
  void limit_queue(int tid, const std::vector<UopDesc>& descs);
  void limit_readers(int tid);
  void limit_churn(int tid, int groups);
  void limit_judge();
  bool limit_shown(const std::vector<UopP>& slots) const;
  void choice_watch(AlpEnv& e);
  std::vector<UopP> plain(int tid, int slots, int branches);
  bool resolve_all(AlpEnv& e);
  bool watched() const;
  bool present_case(int tid, const std::vector<UopP>& slots);
  std::vector<UopP> follower(int tid);
  bool resolve_now(AlpEnv& e, int id);
  int held_at(long cycle, int tid) const;
  int takeable_at(long cycle, int tid) const;
  int offer_at(long cycle, int tid) const;
  long credit_at(long cycle) const;
  void watch_output(AlpEnv& e);
  UopP make_uop(int tid, const UopDesc& d);
  bool present(int tid, const std::vector<UopP>& slots);
  UopDesc branch_desc() const;
  UopDesc write_desc(int dst, int src0, int src1, uint64_t value) const;
  UopDesc move_desc(int tid, int dst, int src) const;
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

  // ckpt-passed
  int rounds_ = 8;
  int round_ = 0;
  long stream_end_ = -1;
  long last_branchy_ = -1;             // cycle thread 0 last presented its group of two branches
  bool follower_due_ = false;          // thread 0 presents a branch-free group next
  int other_groups_round_ = 0;         // thread 1 groups of the round
  std::vector<int> base_ids_;          // checkpoints thread 0 keeps for the round
  int followers_ = 0;
  std::deque<CaseGroup> open_[2];      // accepted and not yet shown, oldest first
  struct Span {
    int tid;
    long taken;                        // RN1 cycle of the group that reserved it
    long freed;                        // cycle of its resolution, -1 while live
  };
  std::vector<Span> spans_[16];
  std::map<long, long> granted_;       // output credits granted before the cycle
  std::map<long, long> shown_upto_;    // groups shown up to and including the cycle
  std::map<long, int> reserved_by_;    // thread whose group shown in the cycle reserved checkpoints, -1 none
  long meetings_ = 0;                  // a passed-over group met the other thread's last reservation
  long meetings_follower_ = 0;         // ... while the reserving thread had its next group ready
  long held_back_ = 0;                 // output holes with a ready group beside a group short of checkpoints
  long turn_waits_ = 0;                // output holes where one group waited for the other's contested checkpoints
  long last_turn_wait_ = -10;          // RN1 cycle of the last such hole
  long lost_other_ = 0;                // output holes with a ready group and no such group beside it
  long longest_wait_ = 0;              // cycles from a covering offer to the group leaving RN1
  long case_shown_ = 0;
  long round_meetings_ = 0;            // figures at the start of the round
  long round_held_ = 0;
  long round_wait_ = 0;
  long round_covered_ = 0;
  long most_covered_ = 0;              // most covered RN1 cycles of one group before it left RN1
  int cases_printed_ = 0;

  // ckpt-turn-credit
  int turn_delay_ = 0;                 // cycles from the first RN1 cycle of both contested groups to the first credit
  int setup_groups_ = 0;               // thread 0's groups with branches before thread 1's
  long credit_from_ = -1;              // R, the first cycle with a credit returned
  long granted_at_credit_ = 0;         // credits granted before R
  long pair_accept_[2] = {-1, -1};     // the two contested groups, by thread
  long pair_shown_[2] = {-1, -1};
  int first_tid_ = -1;                 // thread of the contested group shown first
  long turn_resolve_at_ = -1;          // resolution that frees a checkpoint for the other group

  // lost rename cycles, for every case watched through the passed-over bookkeeping
  long rn1_cycles_ = 0;                // RN1 cycles judged
  long both_waiting_ = 0;              // ... with a group of each thread in RN1
  long contests_ = 0;                  // ... whose takeable checkpoints cover either group alone but not both
  long covered_ = 0;                   // ... with a waiting group that checkpoints, credit and registers allow
  long lost_ = 0;                      // covered cycles in which no group entered RN2
  long lost_both_ = 0;                 // ... with a group of each thread in RN1
  long lost_fresh_ = 0;                // ... with a checkpoint freed for groups in that cycle
  long turn_waits_no_credit_ = 0;      // contested holes with no credit or registers for either group
  long turn_checks_ = 0;               // contests entered right after a reservation, whose turn is known
  long turn_wrong_ = 0;                // ... entered by the thread that had just reserved

  // ckpt-turn-resolve
  int resolve_ckpt_ = -1;              // K, thread 1's last checkpoint before the contest
  long accept_two_ = -1;               // A, thread 0's group of two branches
  long resolve_r_ = -1;                // R, the first credit and the resolution of K
  long shown_first_ = -1;              // RN2 entries seen from the output, by the group
  int first_thread_ = -1;
  long accept_one_ = -1;               // thread 1's one-branch group
  long shown_one_ = -1;

  // ckpt-contest
  long contest_end_ = -1;
  int contest_next_ = 0;               // thread that presents when both are ready
  long contest_groups_[2] = {0, 0};
  long contest_resolves_ = 0;
  long min_contests_ = 100;

  // move-limit
  bool chain_ = false;                 // the moves behind the failed one form a chain rather than a fan
  int limit_slots_ = 0;                // slots of the group led by the failing move
  std::deque<std::vector<UopP>> queued_;  // groups waiting to be presented, in program order
  std::vector<UopP> root_;             // the root's producer and the moves onto it
  std::vector<UopP> limit_;            // the group led by the move that fails
  int churn_groups_ = 0;
  int reader_groups_ = 0;
  int churn_round_ = 0;
  int limit_eliminated_ = 0;           // slots of the limit group seen eliminated
  bool limit_judged_ = false;
};

#endif
