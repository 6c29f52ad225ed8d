#ifndef ALP_COLLIDE_H
#define ALP_COLLIDE_H

#include <functional>
#include <string>

#include "alp_options.h"

// Requests that meet on one register, tag, checkpoint or port in one cycle
struct CollideKnobs {
  double resolve_mispredicted = 0.0;  // resolution of a mispredict's own checkpoint in the redirect cycle
  double resolve_twice = 0.0;         // a resolution presented on two slots of one cycle
  double commit_on_result = 0.0;      // a micro-op committed in the cycle its result is accepted
  bool check_ports = false;           // slots that a bank's two read ports cover must not be replayed
  bool check_retained_reads = false;  // integer reads of values in a retained bank must be replayed
  bool ret_read_aim = false;          // a kept-back stalled micro-op reads each integer retention entry
  long ret_read_delay = 3;            // ... from this many cycles after ret rose
  bool cache_int = true;              // integer cache enable written before traffic
  bool steer_last_ckpt = false;       // thread 0 is steered onto its last checkpoints, then shows two groups
  long steer_free = 200;              // cycles of plain traffic before each steered phase
  long steer_wait = 600;              // longest steered phase
};

struct CollideStats {
  // reference counts
  long release_elim = 0;          // tag released and eliminated onto in one cycle
  long multi_release = 0;         // tag released on two or more slots of one cycle
  long multi_release_free = 0;    // ... reaching a count of zero
  long rn2_kill_moves = 0;        // mispredict killing a group with a move two or more cycles after acceptance
  // checkpoints and credit
  long ckpt_reuse_earliest = 0;   // checkpoint shown four cycles after the cycle that freed it
  long ckpt_other_thread = 0;     // checkpoint freed by a mispredict, shown for the other thread within five cycles
  long last_credit_pairs = 0;     // two groups accepted back to back in rename with one credit between them
  long last_ckpt_pairs = 0;       // ... with free checkpoints for the older group only
  long steer_phases = 0;          // steered phases begun
  long steer_pairs = 0;           // ... ending in two groups accepted back to back
  long steer_timeouts = 0;        // ... given up after the longest phase
  long resolve_mispredicted = 0;  // resolution and mispredict of one checkpoint in one cycle
  long resolve_twice = 0;         // two resolutions of one checkpoint in one cycle
  // redirects
  long exception_commits = 0;     // exception or flush of a thread with commits of the thread in one cycle
  long both_redirects = 0;        // redirects of both threads in one cycle
  long multi_commit_lreg = 0;     // two or more commits of one cycle to one commit map entry
  long multi_commit_walked = 0;   // such an entry copied by a walk before it was written again
  // writeback and FP fills
  long free_in_wb = 0;            // register released to zero in the cycle its result is accepted
  long free_in_wb_reallocs = 0;   // ... allocated again
  long free_in_wb_rereads = 0;    // ... and read
  long wb_over_ports = 0;         // cycles with three or more results accepted for one bank
  long redirect_fills = 0;        // redirect of a thread that owns held FP fill entries
  long redirect_fills_survivor = 0;  // ... whose owner survives the redirect
  long fill_frees = 0;            // register freed while a slot's held fill entries may hold it
  long toggle_fills = 0;          // FP cache disabled while a slot holds fill entries
  long takeover_redirects = 0;    // sure take-over of a slot with the old owner's thread redirected as it lands
  long takeover_redirects_own = 0;  // ... with the new owner's thread redirected in that cycle too
  // read ports
  long port_checks = 0;           // slots checked as covered by the ports of their banks
  long shared_tag_reads = 0;      // ... in a bank with more reads than ports, of two tags at most
  long retry_priority = 0;        // retried slots checked as covered while their bank had more than two tags
  long retained_reads = 0;        // integer slots reading a value held in a retained bank
  long ret_read_aims = 0;         // ... issued as the aimed read of a retention entry
};

void collide_options(const Options& o, CollideKnobs& k);
// Prints the cover counts and fails the cover points a test names
bool collide_report(const Options& o, const CollideStats& s, const std::function<void(const std::string&)>& fail);

#endif
