#ifndef ALP_POWER_H
#define ALP_POWER_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Valp_top.h"
#include "alp_cfg.h"
#include "alp_model.h"
#include "alp_regmap.h"

// SWITCHES, LONG-MISS STALLS AND POWER POLICY OF A TEST
struct PowerKnobs {
  int ack_rise_min = 0;          // acknowledge delay after the enable rises, cycles
  int ack_rise_max = 1;
  int ack_fall_min = 0;          // acknowledge delay after the enable falls
  int ack_fall_max = 1;
  int ack_sync = 2;              // synchronizer flops in front of the power manager
  int wake_cycles = 4;           // wake with an acknowledge within one cycle
  int exit_bound = 1;            // retention exit, ret falling to iso falling
  int settle = 16;               // closing and wake time allowed after a policy change
  long gate_delay = -1;          // thresholds written before traffic, -1 keeps the reset value
  long ret_idle = -1;
  long gate_headroom = -1;
  int lm_thread = -1;            // thread that stalls on a long miss, -1 for none
  long lm_at = 300;              // first stall, cycles after traffic starts
  long lm_cycles = 0;            // stall length
  int lm_count = 1;              // stalls in the test
  long lm_gap = 400;             // cycles between stalls
  int lm_inflight = 48;          // micro-ops the stalled thread holds before decode stops
  double lm_issue = 1.0;         // chance per cycle that the stalled thread issues
  int lm_result_early = 0;       // missing result arrives this many cycles before the stall ends
  long lm_wb_burst = 0;          // stalled thread's results held and sent together every N cycles
  bool lm_burst_aim = false;     // ... all at once while a bank of the thread closes for retention
  long hold_period = 0;          // commits of every thread held for hold_len of every hold_period cycles
  long hold_len = 0;
  long policy_toggle = 0;        // CTRL power enables rewritten every N cycles
  int power_resets = 0;          // resets taken while a bank is gated, waking or retained
  long state_reads = 0;          // BANK_STATE read every N cycles
  bool measure = false;
  int run_inflight = 0;          // micro-ops a running thread holds before decode stops, 0 for no limit
  bool check_counters = false;   // power counters read and compared at the end of the test
  int ack_transport = 0;         // switch follows every enable change after this many cycles, 0 for the default
  bool check_wakes = false;      // every wake of a gated bank answers a shortfall
  int reset_ack_resets = 0;      // resets taken while a switch acknowledge lags its enable
  int wake_stall_limit = 4;      // longest wake stall allowed, 0 for no check
  long reset_window = 18;        // cycles after reset in which rename waits for the first wakes
  long stall_report = 0;         // in-flight state of the long-miss thread every N cycles and at each stall start
  // capacity floors
  long floor_set[kFloorRegs] = {-1, -1, -1, -1};  // register values written before traffic, -1 keeps the reset value
  long floor_toggle = 0;         // floor registers rewritten every N cycles under traffic, 0 off
};

// FREE REGISTERS AS THE HARNESS SEES THEM BEFORE A CYCLE'S EDGE
struct FreeView {
  long cycle = -1;
  std::vector<int> free_regs[2];   // per bank, no live register by the interface's count timing
  std::vector<int> just_freed[2];  // per bank, last reference released in the cycle before, still live
  std::vector<long> empty_since[2];  // per bank, first cycle of its current run with no live register, -1 if live
  int rn1_groups = 0;              // groups accepted before the cycle and not yet shown
  int young_need[2] = {0, 0};      // register need of the youngest of them per class
  int need_max[2] = {0, 0};        // largest register need of any of them
  bool young_only_registers = false;  // credit and checkpoints cover the youngest, and no walk or redirect holds it
};

struct PowerStats {
  long window_cycles = 0;        // first stall window
  long bank_cycles[2] = {0, 0};
  long gated_cycles[2] = {0, 0};
  long ret_cycles[2] = {0, 0};
  long occupancy_sum = 0;        // live integer registers summed over the window
  int occupancy_max = 0;
  long wakes = 0;
  long wakes_fast = 0;           // acknowledge within one cycle
  int wake_max_fast = 0;
  int wake_max_slow = 0;
  long exits = 0;
  int exit_max = 0;
  long gate_entries = 0;
  long ret_entries = 0;
  long ret_abandons = 0;          // retention entries that raised iso and never reached ret
  int wake_stall_max = 0;        // longest wake stall, outside the reset windows
  long wake_stall_cycles = 0;
  long wake_stall_window = 0;    // wake stall cycles inside the reset windows, not checked
  int other_stall_max = 0;       // same wait with every bank of the file on
  long forced_allocs = 0;        // allocation into a bank gated just before, powered banks short
  long alloc_ack_low = 0;        // allocation into a bank whose acknowledge is still low
  long wake_results = 0;         // results accepted for a bank that is not on
  long ret_results = 0;          // results accepted for a retained bank
  long entry_results = 0;        // results accepted around a retention entry
  long burst_results = 0;        // four or more results for one bank around a retention entry
  long entry_reads = 0;          // reads issued around a retention entry
  long on_ack_low = 0;           // bank-cycles not isolated with the acknowledge low (after a reset)
  long toggles_gated = 0;        // GATE_EN cleared with a bank gated
  long toggles_retained = 0;     // RET_EN cleared with a bank retained
  long resets_gated = 0;
  long resets_waking = 0;
  long resets_retained = 0;
  long state_reads = 0;
  long wake_checks = 0;          // wakes of gated banks checked against the shortfall
  long wake_checks_reset = 0;    // ... not judged, because reset came in the two cycles after the wake
  long wake_checks_waiting = 0;  // ... answered by a group that may have waited in the first rename stage
  long wake_checks_freed = 0;    // ... short only with the registers released in the cycle before the base held live
  long wake_checks_unseen = 0;   // ... short only without a bank whose gating may have started and been abandoned
  long gate_checks = 0;          // gate decisions checked against the headroom and the spare capacity
  long ret_checks = 0;           // retention entries checked against the spare capacity without the bank
  long short_checks = 0;         // decisions after a group surely short of registers, checked for cover
  long short_banks_max = 0;      // most banks brought back by one such decision
  long order_checks = 0;         // such decisions checked for the order gating, gated, retained
  long chain_checks = 0;         // ... that brought back a retained or closing bank with fewer than two free registers
  long chain_checks_multi = 0;   // ... of two or more such banks, checked to bring back all
  long full_checks = 0;          // such decisions with a full retained or closing bank, checked to leave it
  long full_checks_reached = 0;  // ... that brought back every bank with a rank
  long full_own_exits = 0;       // full banks of such decisions left unjudged for a cause of their own
  long takebacks = 0;            // banks brought back during their gating handshake
  long takebacks_after_off = 0;  // ... after switch_en had fallen
  long live_while_off = 0;       // bank-cycles of a bank taken back with switch_en low and live registers
  long alloc_takeback = 0;       // new tags in a bank taken back with switch_en still low
  long lm_decisions = 0;         // gate, wake and retention decisions checked under the long-miss pair
  long floor_writes = 0;         // floor register writes taken
  long floor_refused = 0;        // floor register writes refused
  long floor_pair_switches = 0;  // cycles in which the pair in force changed
  long wake_bursts = 0;
  int wake_burst_max = 0;        // most banks of one file starting to wake within a wake time
  long enable_rises_after_reset = 0;
  long resets_ack_high = 0;      // resets taken while a switch is turning off
  long resets_ack_low = 0;       // resets taken while a switch is turning on
  // counters read over APB against the ports, gated int, gated FP, retained int, retained FP, wakes
  bool counters_read = false;
  uint32_t counters[5] = {0, 0, 0, 0, 0};
  long port_counts[5] = {0, 0, 0, 0, 0};
};

class AlpPower {
 public:
  typedef std::function<void(const std::string&)> FailFn;
  AlpPower(Valp_top* top, const AlpCfg* cfg, const AlpModel* model, const PowerKnobs& knobs, uint64_t seed,
           FailFn fail);

  // Switch model: acknowledges of this cycle, driven with the other inputs while the clock is low
  void drive_ack(long cycle);
  bool ack(int cls, int bank) const { return ack_[cls][bank] != 0; }
  // Port sample of a cycle, taken after the inputs are driven; runs the port checks
  void sample(long cycle, bool in_reset, uint64_t lm_stall);
  void reset_asserted(long cycle);
  // A completed APB write; floor registers follow it from the next cycle. Returns false when the register map
  // refuses it, and fails the test when PSLVERR says otherwise.
  bool apb_write(long cycle, uint32_t addr, uint32_t data, uint32_t strb, bool pslverr);
  // Would the register map refuse this write of a floor register, given the writes already queued
  bool floor_refused(uint32_t addr, uint32_t data, uint32_t strb) const;
  // floor register as the last write taken leaves it
  uint32_t floor_register(int index) const {
    uint32_t value = floor_reg_[index];
    for (const FloorWrite& w : floor_pending_)
      if (w.index == index) value = w.value;
    return value;
  }
  // offered for allocation in a past cycle as far as the ports show, or -1 when the cycle is out of the history
  int offered_at(long cycle, int cls, int bank) const;
  long last_cycle() const { return cycle_; }
  // iso rose in a cycle of [from, to]: a gating or retention entry decided four cycles earlier
  bool iso_rose_in(int cls, int bank, long from, long to) const;
  bool takeback_off(long cycle, int cls, int bank) const;

  // Events seen by the harness in the current cycle
  void on_alloc(long cycle, int cls, int tag);
  void on_result(long cycle, int cls, int tag);
  void on_read(long cycle, int cls, int tag);
  long last_access(int cls, int bank) const { return std::max(last_result_[cls][bank], last_read_[cls][bank]); }
  long last_read(int cls, int bank) const { return last_read_[cls][bank]; }
  // A group waits at the input; blamed when the wait is a wake stall, counted outside the reset window
  void on_wait(long cycle, bool waiting, bool blamed, bool counted);
  // The bank is offered for allocation as far as the ports show: on, waking or leaving retention
  bool offered(int cls, int bank) const;
  bool waking(int cls, int bank) const { return trans_[cls][bank] == WAKE; }
  // iso high in every cycle from since to the current one
  bool isolated_since(int cls, int bank, long since) const;

  // Windows and policy
  void window(bool on) { in_window_ = on; }
  bool in_window() const { return in_window_; }
  void policy(long cycle, bool gate_en, bool ret_en);
  void counters_start(long cycle);
  void counters_stop(long cycle);
  void counters_read(const uint32_t* values);
  void counters_resume(long cycle);
  // Free registers of the cycle, for the wake check
  void note_free(const FreeView& view);
  // Renamed group on the output: a new tag, or a destination that took no new tag
  void note_shown(long cycle);
  void note_new_tag(long cycle, int cls, int tag);
  void note_no_tag(long cycle, int cls);
  // Redirect: groups accepted before the cycle that it kills, and the destinations of the oldest, which may be in
  // the second rename stage
  void note_kill(long cycle, int groups, const int* rn2_dst, const int* need);

  // State of the ports of the current cycle
  uint64_t en(int cls) const { return cur_.en[cls]; }
  uint64_t iso(int cls) const { return cur_.iso[cls]; }
  uint64_t ret(int cls) const { return cur_.ret[cls]; }
  bool any_gated() const;
  bool any_waking() const;
  bool any_retained() const;
  bool any_off_ack_high() const;  // switch_en low with the acknowledge still high
  bool any_on_ack_low() const;    // switch_en high with the acknowledge still low
  // Bank state code read over APB against the ports around its setup phase
  void check_state(long setup_cycle, int cls, uint32_t value);

  const PowerStats& stats() const { return s_; }
  PowerStats& stats() { return s_; }
  const PowerKnobs& knobs() const { return k_; }
  void report(const std::string& build) const;

 private:
  struct Ports {
    long cycle = -1;
    bool reset = false;
    uint64_t en[2] = {0, 0};
    uint64_t iso[2] = {0, 0};
    uint64_t ret[2] = {0, 0};
    uint64_t ack[2] = {0, 0};
    uint64_t lm = 0;
    uint64_t waking[2] = {0, 0};
    uint64_t exiting[2] = {0, 0};
    long on_since[2][8] = {};   // first cycle of the bank's current run in the on state, -1 when not on
    uint32_t floor[kFloorRegs] = {0, 0, 0, 0};  // floor registers as the units see them in the cycle
  };
  // floors of a decision, the lowest and highest the interface's timing allows: the pair from the registered
  // stall input of the cycle before (or the one before that), the registers of the cycle (or the one before)
  struct FloorRange {
    bool known = false;
    bool long_miss = false;      // the long-miss pair may be in force
    int gate_lo = 0;
    int gate_hi = 0;
    int wake_lo = 0;
    int wake_hi = 0;
  };
  FloorRange floors(long decision, int cls) const;
  const Ports* at(long cycle) const;
  int live(int cls, int bank, int* owners) const;
  void check_bank(int cls, int bank);
  int rnd(int lo, int hi) { return lo >= hi ? lo : lo + static_cast<int>(rng_() % (hi - lo + 1)); }
  void fail(const std::string& what) { fail_(what); }

  Valp_top* top_;
  const AlpCfg* cfg_;
  const AlpModel* model_;
  PowerKnobs k_;
  std::mt19937_64 rng_;
  FailFn fail_;
  PowerStats s_;

  // switch model
  std::vector<int> ack_[2];
  std::vector<long> ack_due_[2];
  std::vector<int> ack_delay_[2];   // delay of the last rise
  std::vector<int> prev_en_[2];

  std::deque<Ports> hist_;
  Ports cur_;
  long cycle_ = 0;
  bool in_window_ = false;

  // per-bank event times
  std::vector<long> en_rise_[2];
  std::vector<long> en_fall_[2];
  std::vector<long> ret_rise_[2];
  std::vector<long> ret_fall_[2];
  std::vector<long> iso_rise_[2];
  std::vector<long> owner_low_[2];  // first cycle the retained bank's owner stall was low
  std::vector<int> results_now_[2];
  std::vector<long> last_result_[2];
  std::vector<long> last_read_[2];
  std::vector<long> last_burst_[2];
  std::vector<int> short_at_rise_[2];
  enum Transition { NONE, WAKE, EXIT };
  std::vector<int> trans_[2];       // transition towards on in progress
  std::vector<long> trans_start_[2];

  // policy as last written, with the cycle the write took effect
  bool gate_en_ = true;
  bool ret_en_ = true;
  long policy_cycle_ = -1000;

  // wake stall runs
  int wait_run_ = 0;
  int other_run_ = 0;

  // counter window
  bool counting_ = false;
  long count_[5] = {0, 0, 0, 0, 0};

  // switch with a fixed delay on both edges
  std::deque<uint64_t> en_line_[2];
  void drive_transport(long cycle);
  // wake check
  std::deque<FreeView> views_;
  long reset_end_ = -1000;
  std::vector<long> ack_low_seen_[2];  // last cycle the acknowledge was low
  std::vector<long> ack_low_from_[2];  // first cycle of the acknowledge's current low run
  long burst_start_[2] = {-1000, -1000};
  int burst_banks_[2] = {0, 0};
  struct WakeCheck {
    long cycle;
    int cls;
    int bank;     // -1 for the count of banks started in the cycle
    int started;
    long first_base;  // earliest base cycle of a gating bank taken back
  };
  std::vector<WakeCheck> wake_pending_;  // wakes judged two cycles later, once the entries of their base cycle show
  // held candidates as far as the output shows them: new tags of the group shown in a cycle, destinations that
  // took none, and destinations of a group that a redirect may have killed in the second rename stage
  struct Held {
    long cycle = -1;
    bool shown = false;
    std::vector<int> new_tags[2];
    int no_tag[2] = {0, 0};
    int killed_groups = 0;
    int killed_rn2[2] = {0, 0};
    int killed_need[2] = {0, 0};  // largest candidate need of a killed group
  };
  std::deque<Held> held_;
  Held& held_at(long cycle);
  const Held* held_find(long cycle) const;
  struct Figures {
    bool known = false;
    int free_regs = 0;
    int spare = 0;
    int gated = 0;   // banks with switch_en low in the decision cycle
    int free_released = 0;   // the figures with the registers released in the cycle before counted free
    int spare_released = 0;
    int unseen_banks = 0;    // banks left out because their gating may have started unseen
    int free_unseen = 0;     // the figures with those banks counted
    int spare_unseen = 0;
    int capacity = 0;        // group capacity for the group in the first rename stage, before its offer
    int takeback_banks = 0;  // banks in their gating handshake that a wake may have taken back
    int available = 0;       // banks not offered with a free register: closing, gating, gated or retained
  };
  // the two figures of a base cycle, low (every uncertain candidate held, every bank that may be closing left out)
  // or high (none)
  Figures figures(long base, int cls, bool low, int exclude = -1) const;
  bool gated_sure(long cycle, int cls, int bank) const;
  bool maybe_taken_back(long base, int cls, int bank) const;
  long takeback_rise(int cls, int bank, long cycle) const;
  int rn1_count(long base) const;
  void check_shortfall(long cycle, int cls);
  int brought_banks(long decision, int cls, std::vector<char>& brought, std::vector<int>& group) const;
  void check_retention(long cycle, int cls, int bank);
  uint32_t floor_reg_[kFloorRegs] = {0, 0, 0, 0};
  struct FloorWrite {
    long effective;
    int index;
    uint32_t value;
  };
  std::deque<FloorWrite> floor_pending_;
  bool pair_lm_ = false;
  struct ShortCheck {
    long cycle;
    int cls;
  };
  std::vector<ShortCheck> short_pending_;
  uint64_t takeback_now_[2] = {0, 0};       // banks of each file whose switch_en rises this cycle out of a gating handshake   // decisions after a sure shortfall, judged once take-backs show
  const FreeView* view_at(long cycle) const;
  bool may_be_closing(long base, int cls, int bank) const;
  bool may_be_closing_ret(long decision, int cls, int bank) const;
  bool own_exit(long decision, int cls, int bank) const;
  bool ret_rose_in(int cls, int bank, long from, long to) const;
  void check_abandon(int cls, int bank, long decided);
  bool decided_in(long base, int cls) const;
  bool group_waited(long base) const;
  long headroom() const { return k_.gate_headroom >= 0 ? k_.gate_headroom : 16; }
  void start_wake(long cycle, int cls, int bank, bool takeback);
  void check_wake(long cycle, int cls, int bank, long first_base);
  void check_gate(long cycle, int cls, int bank);
  void check_enable_rise(long cycle, int cls, int bank);
  void check_wake_count(long cycle, int cls, int started);
};

#endif
