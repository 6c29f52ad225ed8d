#ifndef ALP_ENV_H
#define ALP_ENV_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Valp_top.h"
#include "alp_cfg.h"
#include "alp_collide.h"
#include "alp_model.h"
#include "alp_power.h"
#include "alp_stream.h"
#include "alp_uop.h"

// TESTBENCH KNOBS
struct EnvKnobs {
  int threads = 2;
  double group_full = 0.8;       // share of full-width groups
  double slot_hole = 0.0;        // empty slot inside a group
  double decode_idle = 0.05;
  double present_not_ready = 0.1;
  double mispredict = 0.05;      // share of branches mispredicted
  int wrong_path_max = 40;
  double exception = 0.0;        // per cycle
  double flush_empty = 0.2;      // share of flushes on an empty thread
  int credit = 15;
  int credit_delay_max = 3;
  int lat_min = 1;
  int lat_max = 6;
  double short_lat = 0.6;        // share of single-cycle latencies
  double wb_hold = 0.05;         // producer held back by writeback arbitration
  bool bank_focus = false;
  bool wb_present_not_ready = true;
  double bus_hint = 0.7;
  double spec_bus_hint = 0.5;    // bus hint for a producer due but held
  double held_bus_hint = 0.0;    // bus hint for a producer on the bus while writeback ready is low
  double exec_hint = 0.1;
  double bus_exec_hint = 0.0;    // execution hint share of operands whose producer is on the bus
  double zero_request = 0.3;
  int int_issue_limit = 99;
  int fp_issue_limit = 99;
  double issue_skip = 0.05;
  int commit_rate = 99;
  double commit_stall = 0.05;
  int branch_delay_min = 1;
  int branch_delay_max = 8;
  int squash_delay_max = 3;
  int max_attempts = 12;
  bool retry_timed = false;      // replayed micro-ops retried two cycles after issue, same slots
  bool cache_fp = true;
  long cache_fp_toggle = 0;      // FP cache enable flipped over APB every N cycles, 0 off
  // parked rename groups
  int park_thread = -1;          // thread driven into checkpoint stalls, -1 off
  long park_wait = 800;          // longest wait for the parked state
  long park_release = 200;       // cycles of free resolutions after each redirect
  int park_settle = 3;           // parked cycles before the redirect
  // three-source FP slot rule
  bool fp3_slot_rule = false;
  int fp3_bound = -1;            // attempts of a micro-op that follows the rule, -1 for the interface figure
  long watchdog = 3000;
  std::vector<long> reset_at;
  long release_free_at = -1;     // error injection cycles
  long write_free_at = -1;
  long x0_dst_at = -1;           // protocol error cycles, first chance at or after
  long third_branch_at = -1;
  long stray_resolve_at = -1;
  long stray_mispredict_at = -1;
  long credit_over_at = -1;
  double stray_mispredict = 0.0; // per cycle and thread, a mispredict naming a checkpoint not live for the thread
  bool leak_check = true;
  bool lm_stall_toggle = false;
  bool wrong_moves = false;
  int group_max = 99;
  bool short_aim = false;        // commit holds drain the integer offer with one-micro-op groups, then a full group
  long warmup = 50;
  bool trace = false;
  int reset_garbage = 255;       // ports driven at random while reset is asserted, a bit per port group
  PowerKnobs power;
  CollideKnobs collide;
  bool form_early = false;       // a waiting thread's next group is formed before it is presented, so its need is known
  int wb_bunch = 0;              // results of one bank held back and sent together, 0 off
  long wb_bunch_wait = 64;       // longest hold of a bunched result, cycles
  double thread_fp[2] = {-1, -1}; // FP destination share of one thread, stream and wrong paths, -1 for the defaults
  // directed cases
  int kill_phases = 0;           // phases of redirects with commits held, each followed by a free register probe
  long kill_phase_cycles = 300;
  bool read_age_aim = false;     // first attempts aimed at one, two or three cycles after the last producer
  int issue_delay = 0;           // first attempts held until this many cycles after the last producer
  double prefer0 = 0.5;          // chance that decode tries thread 0 first
  double fp3_breach = 0.0;       // chance that the issue model breaks the three-source slot rule on purpose
  bool wake_result_aim = false;  // micro-ops writing a waking bank issue first, with the shortest latency
  // issue window
  int inflight_max = 0;          // micro-ops of a thread between acceptance and commit, 0 for no limit
  bool issue_random = false;     // ready micro-ops issue in random order rather than oldest first
};

// OPERAND READS OF THE TRAFFIC, PER FILE
// Counted for the requests of traffic cycles, as the block's counters count them
struct ReadTally {
  long requests = 0;         // every requested operand
  long zero = 0;             // ZERO_TAG requests
  long replayed = 0;         // other operands of replayed slots
  long read = 0;             // other operands of slots not replayed, execution hints included
  long bypass = 0;           // ... with an execution hint, a matched bus hint or a writeback-stage value
  long slots = 0;            // requesting slots
  long replayed_slots = 0;
  long hint_replayed_slots = 0;  // ... with an unmatched bus hint
};

struct EnvStats {
  long cycles = 0;
  long groups_out = 0;
  long uops_out = 0;
  long rename_cycles = 0;        // cycles counted for the rename rate
  long rename_uops = 0;
  long issued_uops = 0;          // micro-ops that presented operand requests, first attempts
  long attempts = 0;
  long replays = 0;
  long conflict_replays = 0;     // replays with no unmatched bus hint
  long hint_replays = 0;
  long hint_replays_held = 0;    // ... with the producer presented while writeback ready was low
  long operands = 0;             // requested, excluding execution hints
  long operands_exec = 0;
  long operands_zero = 0;
  long operands_bus = 0;
  long operands_wb1 = 0;         // producer accepted the cycle before R0
  long operands_near = 0;        // producer accepted three cycles or less before R0
  long operands_checked = 0;
  ReadTally reads[2];
  long read_issued_uops = 0;     // first attempts of traffic cycles
  long window_attempts = 0;      // attempts in the window cycles
  long window_operands = 0;      // operands, as counted above, in the window cycles
  long window_operands_near = 0;
  long mispredicts = 0;
  long exceptions = 0;
  long commits = 0;
  long squashes = 0;
  long results = 0;
  long walk_cycles = 0;          // cycles with a walk on one thread
  long walk_other_full = 0;      // full groups of the other thread accepted meanwhile
  long stale_reads = 0;          // reads of a tag freed and reallocated since its last read
  long mispredict_sat = 0;       // mispredict beside a move that saturates a count
  long ckpt_stalls = 0;
  long resets = 0;
  long wb_ready_low = 0;         // cycles with writeback ready low
  long wb_bunches = 0;           // bunches of one bank's results let go
  long wb_bunch_max = 0;         // most results in one bunch when it was let go
  long cache_fp_toggles = 0;
  long aimed_bursts = 0;         // held results of a stalled thread's bank let go at once
  long aimed_at[5] = {};         // ... by cycles after the retention decision seen at the ports, 0 for none
  long aimed_no_entry = 0;       // ... with no retention entry in the eight cycles after them
  long aimed_seen = 0;           // ... let go after a state read showed the bank closing
  long aimed_at_iso = 0;         // ... let go as iso rose, with no state read showing the bank closing
  long aim_wakes = 0;            // single held results let go to bring a retained bank out
  long aim_pause_cycles = 0;     // decode held so that rename offers no register in the aimed bank
  long wake_aimed = 0;           // micro-ops granted with their destination bank waking, shortest latency
  long ready_low_cycles = 0;     // decode had no ready thread
  long ready_low_ample = 0;      // ... while registers, checkpoints and credit were ample
  long window_cycles = 0;        // traffic cycles after the warm-up
  long window_uops = 0;          // micro-ops renamed in them
  long window_inflight = 0;      // sum over them of the micro-ops between acceptance and commit
  long window_inflight_max = 0;
  long timed_retries = 0;        // clean retries in the same slots two cycles after issue
  // parked rename groups
  long parked_cycles = 0;        // a thread parked for checkpoints
  long parked_other_full = 0;    // ... while the other thread had a full group accepted
  long parked_redirects[3] = {0, 0, 0};  // mispredict, exception, flush of a parked thread
  long park_timeouts = 0;
  // three-source FP slot rule
  long fp3_first[8] = {};        // first attempts with three tags in one bank, per FP slot
  long fp3_back_to_back[8] = {}; // ... in the cycle after the slot's previous one was served
  long fp3_fills = 0;            // such micro-ops replayed and later served
  long fp3_served = 0;           // rule-following micro-ops served after a replay
  long fp3_attempts_max = 0;
  long fp3_timed_served = 0;     // served after a series of timed retries in the owner's slot
  long fp3_timed_max = 0;
  long fp3_live_max = 0;         // three-source micro-ops renamed and not yet served
  long rename_counted_cycles = 0;  // a group waits while credit, checkpoints and free registers cover it
  long rename_counted_uops = 0;    // micro-ops accepted in those cycles
  long rename_counted_ready_low = 0;
  // move chains across back-to-back groups
  long chain_reach[8] = {};      // chains that reached this many groups
  long chain_start[8] = {};      // chains of three groups or more by the root's count before the first link
  long chain_reread = 0;         // ... that re-read the same source register
  long chain_saturated = 0;      // links not eliminated because the count was full
  long chain_mispredict_sat = 0; // mispredicts killing, or beside, a move onto a chain's root that fills its count
  // redirects
  long rn2_kills = 0;            // groups killed two or more cycles after acceptance
  long free_probes = 0;          // free register probes after a phase of redirects
  // power and writeback corners
  long empty_bank_last = 0;      // last new tag of a group in a bank empty for the whole gating delay
  long read_age[4] = {};         // reads without a hint one, two and three cycles after the producer was accepted
  long stale_frees = 0;          // registers freed one or two cycles after their result was accepted
  long stale_reallocs = 0;       // ... allocated again
  long stale_rereads = 0;        // ... and read with the new value
  long stale_queued_frees = 0;   // registers released while their result surely waits in the delayed-write queue
  long stale_queued_reallocs = 0;  // ... allocated again
  long stale_queued_rereads = 0;   // ... and read with the new value
  // broken three-source slot rule
  long fp3_breaches = 0;         // first attempts in a slot that surely holds fill entries of another micro-op
  long fp3_breach_pairs = 0;     // ... in the cycle the owner is retried in another slot
  // rename figure and long-miss stall
  long rename_two_per_bank = 0;  // covered cycles not counted, the two-per-bank rule leaving the group short
  long lm_counted_cycles = 0;    // counted cycles inside the first long-miss stall
  long lm_counted_uops = 0;
  long lm_run_uops = 0;          // micro-ops of the running threads renamed in the first long-miss stall
  // mispredicts naming a checkpoint not live for their thread
  long strays_free = 0;          // the checkpoint is free
  long strays_other = 0;         // ... held by the other thread
  long strays_group_taken = 0;   // a group of the thread accepted in the same cycle
  long strays_groups_inside = 0; // groups of the thread accepted earlier and still in rename
};

class AlpEnv {
  friend class AlpFloors;  // floor test covers read the harness's view of the waiting group
  friend class AlpRetClose;  // retention entry aim drives decode and the stall input
  friend class AlpDirected;  // directed cases present their own groups and hold resolutions

 public:
  AlpEnv(VerilatedContext* ctx, Valp_top* top, const AlpCfg* cfg, const EnvKnobs& knobs, uint64_t seed);
  void set_stream(int tid, UopStream* stream) { threads_[tid].stream = stream; }
  // Runs the traffic phase, the drain and the leak check. True when nothing failed.
  bool run(long cycles);
  const EnvStats& stats() const { return stats_; }
  const CollideStats& collide_stats() const { return collide_; }
  AlpModel& model() { return model_; }
  AlpPower& power() { return power_; }
  uint32_t ctrl_value = 0x3F;    // CTRL as the test wrote it before traffic
  uint64_t lm_stall_mask = ~0ULL;  // long-miss stall bits let through to the port

  // APB master
  struct ApbOp {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    bool expect_error = false;
    uint32_t strb = 0xf;         // write strobes
    std::function<void(uint32_t, bool)> done;
  };
  void apb(const ApbOp& op) { apb_queue_.push_back(op); }
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == 0; }
  // Runs plain cycles, with traffic off, until the APB queue is empty
  bool apb_flush(long limit = 200);
  void set_traffic(bool on) { traffic_ = on; }
  bool step();  // one clock cycle, false on a failure that stops the run
  long cycle() const { return cycle_; }
  void fail(const std::string& what) { model_.error(cycle_, what); }
  bool failed() const { return model_.errors > 0 || stopped_; }
  std::function<void(AlpEnv&)> on_cycle;  // test hook, called before inputs are driven
  std::function<void(AlpEnv&)> on_reset;  // after every reset
  std::function<void(AlpEnv&)> on_traffic_end;
  bool issue_hold = false;     // no operand requests, so that counters can settle before they are frozen
  long traffic_end = -1;       // end of the traffic when set, in place of the run length
  // the operand and window figures start again, as the block's counters do when cleared
  void restart_window();
  int accepted_uops(int tid) const;  // between acceptance and commit
  std::function<void(AlpEnv&)> on_sample;      // every cycle, after the port checks and before the clock edge
  std::function<void(AlpEnv&)> on_stray_ckpt;  // a resolution or mispredict of a free checkpoint was driven
  std::function<void(AlpEnv&)> on_decode;      // directed decode, in place of the random one
  const Valp_top& pins() const { return *top_; }
  bool measuring() const { return measuring_; }
  // another resolution of a free checkpoint, at the first chance from the given cycle on
  void arm_stray_resolve(long at) {
    k_.stray_resolve_at = at;
    stray_resolve_done_ = false;
  }
  bool stopped() const { return stopped_; }
  // verdicts of the wake stall blame on fixed bank states
  bool blame_cases();
  // counts the rename cycles and judges the wait cycles still waiting for the banks of the groups ahead
  void finish_measure() {
    resolve_rename(true);
    resolve_waits(true);
  }
  uint32_t expected_errors = 0;  // error status bits the injected errors must set
  // Protocol errors asked for but never driven
  std::string injections_missed() const;
  bool irq() const { return top_->irq; }
  int written_class() const { return inject_cls_; }

 private:
  struct Thread {
    UopStream* stream = nullptr;
    long pos = 0;
    uint64_t lval[64] = {};
    uint64_t arch[64] = {};
    bool wrong = false;
    long wrong_len = 0;
    uint64_t snap[64] = {};
    UopP wbranch;
    std::vector<UopP> pending;
    bool has_pending = false;
    struct Group {
      std::vector<UopP> slots;
      long accept_cycle;
    };
    std::deque<Group> accepted;
    std::deque<UopP> rob;
    std::deque<std::pair<long, UopP>> squashq;
    bool ended = false;
    long walk_until = -1;
  };
  struct Operand {
    int k;
    int tag;
    int hint;
    bool bus_miss;
    long producer_wb;
    bool held = false;           // producer presented while writeback ready is low
  };
  struct SlotRec {
    int cls;
    int slot;
    UopP u;
    std::vector<Operand> ops;
    bool replayed = false;
    bool fp3_sure = false;       // three reads of one bank that surely need three ports
  };
  struct IssueRec {
    long cycle;
    bool tallied = false;        // issued in a traffic cycle, counted in the read tallies
    std::vector<SlotRec> slots;
  };

  void do_reset(int cycles, bool garbage);
  bool bank_closed(int cls, int bank) const;
  void inject_rename_errors(int tid);
  void inject_stray_ckpt();
  bool ckpt_surely_free(int id) const;
  bool drive_stray_mispredict(int tid, int id);
  void inject_strays();
  bool block_empty() const;
  int retry_bound(const Uop& u) const;
  bool writes_waking_bank(const Uop& u) const;
  int exec_latency(const Uop& u);
  void clear_inputs();
  void sample_outputs();
  void check_reset_outputs();
  void observe_rename();
  void observe_replays();
  void observe_data();
  void drive_writeback();
  void bunch_order(int cls, std::vector<UopP>& list);
  void aim_banks(const std::vector<UopP>& ready);
  void aim_track();
  void aim_result(const UopP& p);
  long aim_decision(int cls, int bank) const;
  void aim_state(int cls, long setup, uint32_t data);
  void drive_redirects_and_commits();
  void drive_resolutions();
  void drive_decode();
  void present_group(int tid);
  void drive_issue();
  void drive_credit();
  void drive_apb();
  void drive_power();
  void squash_thread(int tid, uint64_t from_seq, bool inclusive);
  bool form_group(int tid);
  int aimed_group_size(int width);
  UopP next_uop(int tid);
  bool committable(const UopP& u) const;
  void eval_low();
  void eval_high();
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int rnd(int lo, int hi) { return lo >= hi ? lo : lo + static_cast<int>(rng_() % (hi - lo + 1)); }
  bool work_left() const;
  bool leak_check();
  bool kill_phase();
  bool free_probe();
  void note_chain(int tid, const Thread::Group& g, bool before);
  void note_bank_live();
  void note_release(int cls, int tag, long written);
  // long-miss stall and power policy traffic
  void update_stall();
  void end_stall();
  void report_stall(const char* when);
  bool decode_capped(int tid) const;
  int inflight(int tid) const;
  void power_traffic();
  void note_wait();
  bool power_reset_due();
  void queue_state_read(bool after_reset);
  // parked rename groups and the three-source FP slot rule
  void review_reset();
  bool park_active() const { return k_.park_thread >= 0 && k_.park_thread < k_.threads && measuring_; }
  bool park_detect(int tid) const;
  double park_mispredict_chance(int tid) const;
  bool park_holds(int tid) const;
  void park_redirect();
  void review_cycle_end();
  int fp3_pick_slot(const UopP& p, int fp_ops, uint64_t taken, uint64_t held) const;
  void fp3_on_attempt(const UopP& p, const std::vector<Operand>& fp_ops, int slot, bool clean, bool timed);
  void fp3_on_replay(const UopP& p, const IssueRec& rec);
  void fp3_on_served(const UopP& p);
  int fp3_breach_slot(const UopP& p, uint64_t taken);
  bool fp3_sure_fill(const SlotRec& sr) const;
  void fp3_note_breaches(IssueRec& rec);
  bool group_covered(int tid, bool* need);
  void note_group_wait();
  void note_kill(int t);
  struct WaitRecord;
  void note_blame(bool waiting, bool counted);
  void note_closing();
  bool wake_blame(const WaitRecord& r) const;
  void resolve_waits(bool all);
  void queue_power_counters();
  void note_shown_banks(int tid, long accept_cycle, const std::vector<UopP>& slots);
  void resolve_rename(bool all);
  // requests meeting on one resource
  void collide_reset();
  void collide_note_kill(int t);
  void collide_resolutions();
  void collide_cycle_end();
  void collide_ports();
  void collide_retained_reads();
  int collide_held_bank(const Uop& u, bool aim) const;
  int collide_ret_aim(const UopP& p, bool drawn);
  void collide_ret_release();
  void collide_pick_commits();
  bool collide_commit_now(const UopP& u) const;
  // last checkpoints steered
  bool steer_on(int tid) const { return k_.collide.steer_last_ckpt && tid == 0 && steer_phase_ != 0; }
  int steer_room(int tid, long freed_before) const;
  int steer_branch_cap(int tid) const;
  int steer_resolve_cap(int tid) const;
  void steer_cycle();
  bool steer_decode();
  void steer_note_accept();

  VerilatedContext* ctx_;
  Valp_top* top_;
  const AlpCfg* cfg_;
  EnvKnobs k_;
  std::mt19937_64 rng_;
  AlpModel model_;
  EnvStats stats_;
  MixKnobs wrong_mix_;

  long cycle_ = 0;
  long since_reset_ = 0;
  long reset_cycle_ = 0;
  bool in_reset_ = false;
  bool traffic_ = true;
  bool decode_on_ = true;
  bool commit_on_ = true;
  bool x0_armed_ = false;
  bool x0_done_ = false;
  bool third_armed_ = false;
  bool third_done_ = false;
  bool stray_resolve_done_ = false;
  bool stray_mispredict_done_ = false;
  bool credit_over_done_ = false;
  bool hold_decode_ = false;
  bool hold_resolve_[2] = {false, false};  // resolutions of the thread held by a directed case
  bool hold_credit_ = false;               // credit returns held back by a directed case
  bool stopped_ = false;
  bool measuring_ = false;
  long last_progress_ = 0;
  uint64_t seq_ = 0;
  Thread threads_[2];
  std::vector<UopP> pool_;
  std::vector<UopP> exec_;
  std::deque<IssueRec> issued_;
  std::set<std::pair<int, int>> accepted_now_;
  std::vector<std::pair<int, int>> presented_wb_;

  // sampled outputs
  int rdy_[2] = {0, 0};
  int wb_rdy_[2] = {0, 0};

  // drive state of this cycle
  int presented_tid_ = -1;
  bool redirect_[2] = {false, false};
  std::vector<UopP> commits_now_;
  std::vector<UopP> squashes_now_;
  std::vector<int> resolves_now_;
  std::vector<UopP> accepted_results_;
  int redirect_kind_[2] = {0, 0};
  int redirect_ckpt_[2] = {0, 0};
  bool inject_release_free_ = false;
  bool inject_write_free_ = false;
  int inject_cls_ = 0;
  int inject_tag_ = 0;

  // credit
  long credit_granted_ = 0;
  long groups_since_reset_ = 0;
  long credit_to_grant_ = 0;
  std::deque<long> credit_returns_;
  bool credit_now_ = false;

  // power
  AlpPower power_;
  long traffic_start_ = 0;
  bool stall_on_ = false;
  int stall_index_ = -1;
  long stall_start_ = -1;
  long stall_end_ = -1;
  bool miss_pending_ = false;
  bool stalls_over_ = false;
  bool hold_now_ = false;
  int power_resets_done_ = 0;
  int toggle_index_ = 0;
  long last_redirect_[2] = {-100, -100};
  uint32_t power_counters_[5] = {0, 0, 0, 0, 0};
  bool group_waits_[2] = {false, false};  // this cycle, before the edge
  bool group_cover_[2] = {false, false};
  bool group_need_[2][2] = {{false, false}, {false, false}};  // classes the waiting group writes
  bool rename_counted_ = false;
  // rename figure: cycles waiting for the banks of the groups ahead
  struct RenameRecord {
    long cycle = 0;
    int presented = -1;
    bool cover[2] = {false, false};      // credit, checkpoints and the file's free registers cover the thread's group
    bool ready[2] = {false, false};
    int want[2][2] = {{0, 0}, {0, 0}};   // destinations per thread and class
    int uops = 0;                         // micro-ops accepted in the cycle
    bool stall_window = false;
    std::vector<int> free_regs[2];        // per bank, freed at least three cycles before
    std::vector<std::pair<int, long>> ahead;  // thread and accept cycle of the groups in rename
  };
  std::deque<RenameRecord> rename_records_;
  // wake stall blame: cycles waiting for the banks of the groups ahead
  struct WaitGroup {
    int tid = 0;
    long accept = 0;
    int want[2] = {0, 0};                 // destinations per class that are not zero idioms
    int branches = 0;
  };
  struct WaitRecord {
    long cycle = 0;
    bool waiting = false;                 // a covered group waits with its thread's ready low
    bool counted = false;                 // outside the reset window
    bool open = false;                    // a thread waits with nothing of its own holding it
    std::vector<WaitGroup> groups;        // groups accepted before the cycle and still in rename, oldest first
    int credit = 0;                       // output credit left after the groups shown so far
    int live_ckpts[2] = {0, 0};           // per thread, in the model
    std::vector<int> free_regs[2];        // per bank, freed at least three cycles before
    std::vector<char> free_tags[2];       // per tag, the registers counted in free_regs
    std::vector<char> offered[2];         // per bank, at the ports
  };
  bool offer_blame(const WaitRecord& r, const WaitGroup& group, const std::vector<const WaitGroup*>& ahead) const;
  std::deque<WaitRecord> wait_records_;
  std::map<std::pair<int, long>, long> shown_cycle_;  // cycle in which a group showed on the output
  std::map<std::pair<int, long>, long> killed_at_;    // cycle in which a redirect or reset killed a group
  std::vector<WaitGroup> killed_now_;                 // groups killed in this cycle, still in rename in it
  long killed_now_cycle_ = -1;
  WaitGroup wait_group(int tid, const Thread::Group& g) const;
  std::map<std::pair<int, long>, std::vector<int>> shown_banks_;  // new tags per class and bank of a shown group
  std::map<std::pair<int, long>, std::vector<std::pair<int, int>>> shown_tags_;  // class and new tag of a shown group
  int group_want_[2][2] = {{0, 0}, {0, 0}};
  int power_ack_resets_done_ = 0;
  int bunch_bank_[2] = {0, 0};
  bool bunch_open_[2] = {false, false};
  uint64_t aim_owned_[2] = {0, 0};    // banks held by the stalled thread alone
  int aim_release_[2] = {-1, -1};     // bank whose held results go out this cycle
  UopP aim_wake_[2];                  // single result let go into a retained bank this cycle
  struct AimBank {
    long owned_since = -1;            // the stalled thread alone has live registers in it
    long on_since = -1;               // on at the ports
    long last_write = -1000;          // last array write, from the results accepted
    int queued = 0;                   // its results waiting in the delayed-write queue
    long plan = -1;                   // retention decision expected in this cycle
    long closing_seen = -1;           // setup cycle of a state read that showed it closing
    long entry = -1;                  // decision cycle seen at the ports, three before iso rose
    long released = -1;               // last aimed release, waiting for its entry
    bool woken = false;               // a single result was let go to bring it out of retention
  };
  std::vector<AimBank> aim_[2];
  std::vector<int> aim_accepted_[2];  // results accepted in the cycle before, per bank
  int aim_sent_[2] = {0, 0};          // held results of the aimed bank accepted in the cycle before
  uint64_t aim_iso_[2] = {0, 0};      // iso of the cycle before
  long rename_empty_since_ = -1;      // no group of either thread inside rename since
  bool aim_pause_ = false;            // decode holds this cycle
  int aim_pause_run_ = 0;
  long aim_pause_rest_ = -1;          // decode not held again before this cycle
  long phase_pause_until_ = -1;       // decode held before this cycle, for a short group late in a gating
  bool aim_state_read_[2] = {false, false};  // a bank state read of the file is queued

  // APB
  std::deque<ApbOp> apb_queue_;
  int apb_phase_ = 0;
  uint32_t apb_pwdata_ = 0;
  uint32_t apb_pprot_ = 0;

  // read history for the stale-tag cover: last allocation cycle seen by a read
  std::vector<long> last_read_alloc_[2];
  std::vector<long> alloc_cycle_[2];
  long last_sat_cycle_ = -100;
  long last_mispredict_cycle_ = -100;

  // parked rename groups
  bool park_hold_ = false;       // resolutions of the parked thread held
  int park_kind_ = 0;            // redirect of the next parked phase
  long park_phase_start_ = 0;
  int parked_run_ = 0;
  bool parked_now_ = false;
  // move chains
  int chain_tid_ = -1;
  long chain_cycle_ = -10;
  int chain_src_ = -1;           // logical source and destination of the last link
  int chain_dst_ = -1;
  int chain_len_ = 0;
  int chain_mode_ = 0;           // 0 not known, 1 each link reads the one before, 2 each re-reads the same source
  int chain_link_ = -1;          // slot of the link in the group being shown
  int chain_count_ = 0;          // root's count before the first link
  // banks, last cycle with a live register
  std::vector<long> bank_live_[2];
  // registers freed just after their result, and allocated again
  std::vector<long> stale_free_[2];
  std::vector<long> stale_alloc_[2];
  std::vector<char> stale_queued_[2];  // the register's last release met its result in the queue
  // requests meeting on one resource
  CollideStats collide_;
  std::vector<UopP> collide_shown_;     // slots of the group shown this cycle
  bool collide_live_[16] = {};          // checkpoint live at the end of the cycle before
  long collide_freed_at_[16] = {};      // cycle that last freed the checkpoint
  int collide_freed_by_[16] = {};       // thread whose mispredict freed it, -1 otherwise
  int collide_owner_[16] = {};          // thread of the group that took it
  int collide_live_run_[2][8] = {};     // cycles in a row with a live register in the bank
  std::vector<int> collide_must_;       // slots of the last issue that the ports cover
  std::vector<int> collide_must_replay_;  // slots of the last issue that read a retained bank
  long collide_ret_since_[8] = {};      // cycle ret of an integer bank rose, -1 while low
  bool collide_ret_aimed_[8] = {};      // the aim has read the bank in its present retention
  UopP collide_ret_hold_[8];            // stalled micro-op kept back for the next retention of the bank
  bool collide_cache_fp_ = true;        // FP cache enable of the cycle before
  int collide_fill_tid_[8] = {-1, -1, -1, -1, -1, -1, -1, -1};  // thread owning each FP slot's fills, cycle before
  long collide_breaches_ = 0;           // sure breaches of the slot rule seen so far
  std::vector<std::pair<int, int>> collide_takeovers_;  // threads of the old and new owners of this cycle's take-overs
  std::vector<UopP> collide_commit_ok_; // micro-ops that may commit in the cycle of their result
  std::vector<char> collide_wb_free_[2];  // 1 freed with its result in the writeback stage, 2 allocated again
  bool collide_walk_mark_[2][64] = {};  // commit map entry last written by two commits of one cycle
  // last checkpoints steered
  int steer_phase_ = 0;                 // 0 plain traffic, 1 filling the checkpoints, 2 presenting the pair
  long steer_start_ = 0;                // cycle the phase began
  int steer_leave_ = 1;                 // checkpoints left free for the pair
  int steer_sent_ = 0;                  // groups of the pair accepted
  long steer_first_at_ = -1;            // cycle the first of them was accepted
  // three-source FP slot rule
  bool fp3_sure_[8] = {};        // the owner's replay surely took the slot's fill entries
  long fp3_fill_at_[8] = {};     // cycle of that replay
  std::vector<int> fp3_maybe_[8];  // tags that the slot's fill entries may hold
  UopP fp3_owner_[8];
  long fp3_free_at_[8] = {};
  long fp3_served_at_[8] = {-10, -10, -10, -10, -10, -10, -10, -10};
};

#endif
