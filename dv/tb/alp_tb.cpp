#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Valp_top.h"
#include "alp_cfg.h"
#include "alp_env.h"
#include "alp_floor.h"
#include "alp_options.h"
#include "alp_apb.h"
#include "alp_csr.h"
#include "alp_directed.h"
#include "alp_regmap.h"
#include "alp_retclose.h"
#include "alp_stream.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

static Options parse_options(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a[0] == '+') continue;  // simulator plusargs
    if (a.rfind("--", 0) != 0) {
      o.bad.push_back(a);
      continue;
    }
    a = a.substr(2);
    const auto eq = a.find('=');
    if (eq != std::string::npos)
      o.values[a.substr(0, eq)] = a.substr(eq + 1);
    else if (i + 1 < argc && argv[i + 1][0] != '-' && argv[i + 1][0] != '+')
      o.values[a] = argv[++i];
    else
      o.values[a] = "1";
  }
  return o;
}

static void apply_knobs(const Options& o, EnvKnobs& k) {
  k.threads = static_cast<int>(o.num("threads", k.threads));
  k.group_full = o.num("group-full", k.group_full);
  k.slot_hole = o.num("slot-hole", k.slot_hole);
  k.decode_idle = o.num("decode-idle", k.decode_idle);
  k.present_not_ready = o.num("present-not-ready", k.present_not_ready);
  k.mispredict = o.num("mispredict", k.mispredict);
  k.wrong_path_max = static_cast<int>(o.num("wrong-path-max", k.wrong_path_max));
  k.exception = o.num("exception", k.exception);
  k.flush_empty = o.num("flush-empty", k.flush_empty);
  k.credit = static_cast<int>(o.num("credit", k.credit));
  k.credit_delay_max = static_cast<int>(o.num("credit-delay", k.credit_delay_max));
  k.lat_min = static_cast<int>(o.num("lat-min", k.lat_min));
  k.lat_max = static_cast<int>(o.num("lat-max", k.lat_max));
  k.short_lat = o.num("short-lat", k.short_lat);
  k.wb_hold = o.num("wb-hold", k.wb_hold);
  k.bank_focus = o.num("bank-focus", k.bank_focus) != 0;
  k.wb_present_not_ready = o.num("wb-present-not-ready", k.wb_present_not_ready) != 0;
  k.bus_hint = o.num("bus-hint", k.bus_hint);
  k.spec_bus_hint = o.num("spec-bus-hint", k.spec_bus_hint);
  k.held_bus_hint = o.num("held-bus-hint", k.held_bus_hint);
  k.exec_hint = o.num("exec-hint", k.exec_hint);
  k.bus_exec_hint = o.num("bus-exec-hint", k.bus_exec_hint);
  k.zero_request = o.num("zero-request", k.zero_request);
  k.int_issue_limit = static_cast<int>(o.num("int-issue", k.int_issue_limit));
  k.fp_issue_limit = static_cast<int>(o.num("fp-issue", k.fp_issue_limit));
  k.issue_skip = o.num("issue-skip", k.issue_skip);
  k.commit_rate = static_cast<int>(o.num("commit-rate", k.commit_rate));
  k.commit_stall = o.num("commit-stall", k.commit_stall);
  k.branch_delay_min = static_cast<int>(o.num("branch-delay-min", k.branch_delay_min));
  k.branch_delay_max = static_cast<int>(o.num("branch-delay-max", k.branch_delay_max));
  k.squash_delay_max = static_cast<int>(o.num("squash-delay", k.squash_delay_max));
  PowerKnobs& p = k.power;
  p.ack_rise_max = static_cast<int>(o.num("ack-delay", p.ack_rise_max));
  if (o.num("ack-slow", 0) != 0) p.ack_rise_max = p.ack_fall_max = 6;
  p.ack_rise_min = static_cast<int>(o.num("ack-rise-min", p.ack_rise_min));
  p.ack_rise_max = static_cast<int>(o.num("ack-rise-max", p.ack_rise_max));
  p.ack_fall_min = static_cast<int>(o.num("ack-fall-min", p.ack_fall_min));
  p.ack_fall_max = static_cast<int>(o.num("ack-fall-max", p.ack_fall_max));
  p.gate_delay = static_cast<long>(o.num("gate-delay", p.gate_delay));
  p.ret_idle = static_cast<long>(o.num("ret-idle", p.ret_idle));
  p.gate_headroom = static_cast<long>(o.num("gate-headroom", p.gate_headroom));
  p.lm_thread = static_cast<int>(o.num("lm-thread", p.lm_thread));
  p.lm_at = static_cast<long>(o.num("lm-at", p.lm_at));
  p.lm_cycles = static_cast<long>(o.num("lm-cycles", p.lm_cycles));
  p.lm_count = static_cast<int>(o.num("lm-count", p.lm_count));
  p.lm_gap = static_cast<long>(o.num("lm-gap", p.lm_gap));
  p.lm_inflight = static_cast<int>(o.num("lm-inflight", p.lm_inflight));
  p.lm_issue = o.num("lm-issue", p.lm_issue);
  p.lm_result_early = static_cast<int>(o.num("lm-result-early", p.lm_result_early));
  p.lm_wb_burst = static_cast<long>(o.num("lm-wb-burst", p.lm_wb_burst));
  p.lm_burst_aim = o.num("lm-burst-aim", 0) != 0;
  p.hold_period = static_cast<long>(o.num("hold-period", p.hold_period));
  p.hold_len = static_cast<long>(o.num("hold-len", p.hold_len));
  p.policy_toggle = static_cast<long>(o.num("policy-toggle", p.policy_toggle));
  p.power_resets = static_cast<int>(o.num("power-resets", p.power_resets));
  p.state_reads = static_cast<long>(o.num("state-reads", p.state_reads));
  p.measure = o.num("measure-power", 0) != 0;
  p.run_inflight = static_cast<int>(o.num("run-inflight", p.run_inflight));
  p.check_counters = o.num("power-counters", 0) != 0;
  p.stall_report = static_cast<long>(o.num("stall-report", p.stall_report));
  p.check_wakes = o.num("check-wakes", 0) != 0;
  p.reset_ack_resets = static_cast<int>(o.num("ack-resets", 0));
  p.ack_transport = static_cast<int>(o.num("ack-transport", 0));
  if (p.ack_transport > 0) {
    p.ack_rise_min = p.ack_rise_max = p.ack_transport;
    p.ack_fall_min = p.ack_fall_max = p.ack_transport;
  }
  // The four-cycle wake stall limit holds for switches within the interface's delay, outside the reset windows
  p.reset_window = static_cast<long>(o.num("reset-window", p.reset_window));
  p.wake_stall_limit = static_cast<int>(o.num("wake-stall-limit", p.wake_stall_limit));
  if (p.ack_rise_max > 1 || p.ack_fall_max > 1) p.wake_stall_limit = 0;
  // Capacity floors written before traffic: --floor-int, --floor-fp, --floor-int-lm and --floor-fp-lm take
  // GATE,WAKE, and --floors-lowest 1 writes the lowest legal pair (2,0) to all four. --floor-toggle N rewrites them
  // under traffic every N cycles.
  static const char* floor_options[kFloorRegs] = {"floor-int", "floor-fp", "floor-int-lm", "floor-fp-lm"};
  for (int i = 0; i < kFloorRegs; i++) {
    if (o.num("floors-lowest", 0) != 0) p.floor_set[i] = floor_value(kFloorMinGap, 0);
    if (!o.has(floor_options[i])) continue;
    const std::string text = o.str(floor_options[i], "");
    const size_t comma = text.find(',');
    const int gate = std::atoi(text.substr(0, comma).c_str());
    const int wake = comma == std::string::npos ? 0 : std::atoi(text.substr(comma + 1).c_str());
    p.floor_set[i] = floor_value(gate, wake);
  }
  p.floor_toggle = static_cast<long>(o.num("floor-toggle", p.floor_toggle));
  // --mix-fp0 and --mix-fp1 set the FP destination share of one thread, its wrong paths included
  for (int t = 0; t < 2; t++) k.thread_fp[t] = o.num("mix-fp" + std::to_string(t), -1);
  k.wb_bunch = static_cast<int>(o.num("wb-bunch", k.wb_bunch));
  k.wb_bunch_wait = static_cast<long>(o.num("wb-bunch-wait", k.wb_bunch_wait));
  k.form_early = o.num("measure-rename", 0) != 0 || p.measure || o.num("measure-wake", 0) != 0;
  k.max_attempts = static_cast<int>(o.num("max-attempts", k.max_attempts));
  k.retry_timed = o.num("retry-timed", 0) != 0;
  k.cache_fp = o.num("cache-fp", 1) != 0;
  k.cache_fp_toggle = static_cast<long>(o.num("cache-fp-toggle", k.cache_fp_toggle));
  // parked rename groups, three-source FP slot rule
  k.park_thread = static_cast<int>(o.num("park-thread", k.park_thread));
  k.park_wait = static_cast<long>(o.num("park-wait", k.park_wait));
  k.park_release = static_cast<long>(o.num("park-release", k.park_release));
  k.park_settle = static_cast<int>(o.num("park-settle", k.park_settle));
  // The interface's issue rule for replayed three-source micro-ops holds in
  // every test; only a test of the rule's breach turns it off.
  k.fp3_slot_rule = o.num("fp3-slot-rule", 1) != 0;
  k.fp3_bound = static_cast<int>(o.num("fp3-bound", k.fp3_bound));
  k.fp3_breach = o.num("fp3-breach", k.fp3_breach);
  k.wake_result_aim = o.num("wake-result-aim", 0) != 0;
  collide_options(o, k.collide);
  if (k.fp3_breach > 0) k.fp3_slot_rule = false;
  // directed cases
  k.kill_phases = static_cast<int>(o.num("kill-phases", k.kill_phases));
  k.kill_phase_cycles = static_cast<long>(o.num("kill-phase-cycles", k.kill_phase_cycles));
  k.read_age_aim = o.num("read-age-aim", 0) != 0;
  k.issue_delay = static_cast<int>(o.num("issue-delay", k.issue_delay));
  k.prefer0 = o.num("prefer0", k.prefer0);
  k.watchdog = static_cast<long>(o.num("watchdog", k.watchdog));
  k.release_free_at = static_cast<long>(o.num("release-free-at", k.release_free_at));
  k.write_free_at = static_cast<long>(o.num("write-free-at", k.write_free_at));
  k.x0_dst_at = static_cast<long>(o.num("x0-dst-at", k.x0_dst_at));
  k.third_branch_at = static_cast<long>(o.num("third-branch-at", k.third_branch_at));
  k.stray_resolve_at = static_cast<long>(o.num("stray-resolve-at", k.stray_resolve_at));
  k.stray_mispredict_at = static_cast<long>(o.num("stray-mispredict-at", k.stray_mispredict_at));
  k.credit_over_at = static_cast<long>(o.num("credit-over-at", k.credit_over_at));
  k.stray_mispredict = o.num("stray-mispredicts", k.stray_mispredict);
  k.leak_check = o.num("leak-check", k.leak_check) != 0;
  k.lm_stall_toggle = o.num("lm-stall", k.lm_stall_toggle) != 0;
  k.wrong_moves = o.num("wrong-moves", k.wrong_moves) != 0;
  k.group_max = static_cast<int>(o.num("group-max", k.group_max));
  k.short_aim = o.num("short-aim", 0) != 0;
  k.warmup = static_cast<long>(o.num("warmup", k.warmup));
  k.inflight_max = static_cast<int>(o.num("inflight-max", k.inflight_max));
  k.issue_random = o.str("issue-order", "oldest") == "random";
  k.trace = o.num("trace", 0) != 0;
  k.reset_garbage = static_cast<int>(o.num("reset-garbage", k.reset_garbage));
  if (o.has("reset-at")) {
    std::string list = o.str("reset-at", "");
    size_t p = 0;
    while (p < list.size()) {
      size_t q = list.find(',', p);
      if (q == std::string::npos) q = list.size();
      k.reset_at.push_back(std::atol(list.substr(p, q - p).c_str()));
      p = q + 1;
    }
  }
}

static UopStream::Kind stream_kind(const std::string& name) {
  if (name == "move-loop") return UopStream::MOVE_LOOP;
  if (name == "boundary") return UopStream::BOUNDARY;
  if (name == "fp3") return UopStream::FP3;
  if (name == "fp3-bank") return UopStream::FP3_BANK;
  if (name == "branchy") return UopStream::BRANCHY;
  if (name == "move-chain") return UopStream::MOVE_CHAIN;
  if (name == "three-back") return UopStream::THREE_BACK;
  return UopStream::RANDOM;
}

// READ MIX
// A full-rate stream loses issue slots to the pipeline fill at the window edges and to the retries of replays.
constexpr double kMixIssueShare = 0.98;  // of the integer issue slots, averaged over the traffic cycles
constexpr double kMixNearShare = 0.5;    // operands produced within three cycles

static void measure(const char* name, const std::string& build, double value, const char* unit = "") {
  std::printf("MEASURE %s %s %.4f%s\n", name, build.c_str(), value, unit);
}

static bool target(const char* name, const std::string& build, double value, double bound, bool at_least) {
  const bool ok = at_least ? value >= bound : value < bound;
  std::printf("TARGET %s %s %s %.4f %s %.4f\n", ok ? "PASS" : "FAIL", name, build.c_str(), value,
              at_least ? ">=" : "<", bound);
  return ok;
}

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  Options o = parse_options(argc, argv);
  if (!o.bad.empty()) {
    std::printf("FAIL bad argument %s\n", o.bad[0].c_str());
    return 2;
  }
  const std::string name = o.str("name", "test");
  AlpCfg cfg;
  std::string err;
  if (!cfg.load(o.str("cfg", ""), err)) {
    std::printf("FAIL %s: %s\n", name.c_str(), err.c_str());
    return 2;
  }
  const std::string build = cfg.large ? "large" : "small";
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const long cycles = static_cast<long>(o.num("cycles", 5000));

  auto top = std::make_unique<Valp_top>(ctx.get());
  EnvKnobs knobs;
  apply_knobs(o, knobs);
  if (knobs.cache_fp_toggle > 0 && knobs.power.policy_toggle > 0) {
    std::printf("FAIL %s: --cache-fp-toggle and --policy-toggle both rewrite CTRL and cannot be combined\n",
                name.c_str());
    return 2;
  }
  const std::string issue_order = o.str("issue-order", "oldest");
  if (issue_order != "oldest" && issue_order != "random") {
    std::printf("FAIL %s: --issue-order takes oldest or random\n", name.c_str());
    return 2;
  }
  AlpEnv env(ctx.get(), top.get(), &cfg, knobs, seed);
  env.model().move_en = o.num("move-en", 1) != 0;
  env.model().zero_en = o.num("zero-en", 1) != 0;
  env.model().count_lag = std::max(1, std::min(4, static_cast<int>(o.num("count-lag", 3))));

  // STREAMS
  UopStream streams[2];
  MixKnobs mix;
  mix.fp = o.num("mix-fp", mix.fp);
  mix.move = o.num("mix-move", mix.move);
  mix.zero = o.num("mix-zero", mix.zero);
  mix.branch = o.num("mix-branch", mix.branch);
  mix.near = o.num("mix-near", mix.near);
  mix.near_window = static_cast<int>(o.num("mix-window", mix.near_window));
  mix.regs = static_cast<int>(o.num("mix-regs", mix.regs));
  mix.x0 = o.num("mix-x0", mix.x0);
  mix.no_dst = o.num("mix-no-dst", mix.no_dst);
  mix.group_width = cfg.rn_width;
  mix.old_rewrite = static_cast<int>(o.num("old-rewrite", mix.old_rewrite));
  for (int t = 0; t < 2; t++) {
    const std::string file = o.str("stream" + std::to_string(t), "");
    if (!file.empty()) {
      if (!streams[t].open_file(file, err)) {
        std::printf("FAIL %s: %s\n", name.c_str(), err.c_str());
        return 2;
      }
    } else {
      const std::string kind = o.str("gen" + std::to_string(t), o.str("gen", "random"));
      MixKnobs own = mix;
      own.fp = knobs.thread_fp[t] >= 0 ? knobs.thread_fp[t] : mix.fp;
      streams[t].set_random(seed * 7919 + t, own, stream_kind(kind));
    }
    env.set_stream(t, &streams[t]);
  }

  // REGISTER ACCESSES
  AlpRegs regs(env, cfg);
  std::unique_ptr<AlpCsr> csr;
  if (o.num("csr-check", 0) != 0) {
    csr.reset(new AlpCsr(env, cfg, o, seed));
    csr->setup();
  }
  FloorKnobs floor_knobs;
  if (!floor_options(o, floor_knobs, err)) {
    std::printf("FAIL %s: %s\n", name.c_str(), err.c_str());
    return 2;
  }
  std::unique_ptr<AlpFloors> floors;
  if (floor_knobs.active()) {
    floors.reset(new AlpFloors(env, cfg, floor_knobs, o, seed));
    floors->setup();
  }
  bool ok = regs.setup(o);
  if (csr) csr->hook();
  // the harness keeps its own copy of the floor reset values; a build whose constants differ needs it updated
  for (int i = 0; i < kFloorRegs; i++) {
    static const char* gate_names[2] = {"FLOOR_GATE_RESET", "FLOOR_LM_GATE_RESET"};
    static const char* wake_names[2] = {"FLOOR_WAKE_RESET", "FLOOR_LM_WAKE_RESET"};
    bool has_gate = false, has_wake = false;
    const long gate = cfg.get(gate_names[i >= 2], has_gate);
    const long wake = cfg.get(wake_names[i >= 2], has_wake);
    const uint32_t mine = floor_reset(cfg.rn_width, i >= 2);
    if (!has_gate || !has_wake) {
      env.fail(std::string("build constants ") + gate_names[i >= 2] + " and " + wake_names[i >= 2] + " missing");
      ok = false;
      break;
    }
    if (floor_value(gate, wake) != mine) {
      env.fail("build constants give floor reset " + std::to_string(gate) + "," + std::to_string(wake) +
               " where the harness register map has " + std::to_string(floor_gate(mine)) + "," +
               std::to_string(floor_wake(mine)));
      ok = false;
      break;
    }
  }
  if (floors) floors->hook();
  std::unique_ptr<AlpRetClose> ret_close;
  if (AlpRetClose::wanted(o)) {
    ret_close.reset(new AlpRetClose(env, cfg, o, seed));
    ret_close->hook();
  }
  std::unique_ptr<AlpDirected> directed;
  if (AlpDirected::wanted(o)) {
    directed.reset(new AlpDirected(env, cfg, o));
    if (!directed->check(err)) {
      std::printf("FAIL %s: %s\n", name.c_str(), err.c_str());
      return 2;
    }
    directed->hook();
  }
  if (ok && o.num("blame-cases", 0) != 0) ok = env.blame_cases();
  if (ok) ok = env.run(cycles);
  env.finish_measure();
  if (ok || !env.stopped()) ok = regs.finish(o) && ok;
  if (csr) ok = csr->report() && ok;
  if (floors) ok = floors->report() && ok;
  if (ret_close) ok = ret_close->report() && ok;
  if (directed) ok = directed->report() && ok;
  if (!ok && !env.failed()) env.fail("test step failed");

  // FIGURES
  const EnvStats& s = env.stats();
  const AlpModel& m = env.model();
  std::printf("STATS cycles %ld groups %ld uops %ld commits %ld squashes %ld results %ld mispredicts %ld "
              "exceptions %ld resets %ld\n",
              s.cycles, s.groups_out, s.uops_out, s.commits, s.squashes, s.results, s.mispredicts, s.exceptions,
              s.resets);
  std::printf("STATS eliminated %ld saturated %ld zero_idioms %ld reallocations %ld operands_checked %ld "
              "replays %ld conflict_replays %ld hint_replays %ld hint_replays_held %ld\n",
              m.eliminated_moves, m.saturated_moves, m.zero_idioms, m.reallocations, s.operands_checked, s.replays,
              s.conflict_replays, s.hint_replays, s.hint_replays_held);
  std::printf("STATS ready_low_cycles %ld ready_low_with_ample_resources %ld wb_ready_low_cycles %ld wb_bunches %ld "
              "wb_bunch_max %ld cache_fp_toggles %ld aimed_bursts %ld\n",
              s.ready_low_cycles, s.ready_low_ample, s.wb_ready_low, s.wb_bunches, s.wb_bunch_max, s.cache_fp_toggles,
              s.aimed_bursts);
  if (knobs.power.lm_burst_aim)
    std::printf("COVER aimed_bursts %ld after_decision_1 %ld after_2 %ld after_3 %ld after_4 %ld not_after %ld "
                "no_entry %ld after_state_read %ld at_iso %ld retained_bank_wakes %ld decode_hold_cycles %ld\n",
                s.aimed_bursts, s.aimed_at[1], s.aimed_at[2], s.aimed_at[3], s.aimed_at[4], s.aimed_at[0],
                s.aimed_no_entry, s.aimed_seen, s.aimed_at_iso, s.aim_wakes, s.aim_pause_cycles);
  if (knobs.wake_result_aim) std::printf("COVER wake_aimed_uops %ld\n", s.wake_aimed);
  std::printf("COVER mispredict_with_saturation %ld stale_tag_reads %ld walk_cycles %ld walk_other_full_groups %ld\n",
              s.mispredict_sat, s.stale_reads, s.walk_cycles, s.walk_other_full);

  // covers that a test names must be hit
  auto need_cover = [&](const char* opt, long value, const char* what) {
    if (o.num(opt, 0) != 0 && value <= 0) {
      env.fail(std::string("cover point not hit: ") + what);
      ok = false;
    }
  };
  need_cover("need-mispredict-sat", s.mispredict_sat, "mispredict next to a saturated move");
  need_cover("need-stale", s.stale_reads, "read of a freed and reallocated tag");
  need_cover("need-walk-other", s.walk_other_full, "full group of one thread during the other's walk");
  need_cover("need-saturation", m.saturated_moves, "move count saturation");
  need_cover("need-mispredict", s.mispredicts, "mispredict");
  need_cover("need-exception", s.exceptions, "exception or flush");
  need_cover("need-replay", s.replays, "replay");
  need_cover("need-timed-retry", s.timed_retries, "retry in the same slots two cycles after issue");
  need_cover("need-wb-backpressure", s.wb_ready_low, "writeback ready low");
  need_cover("need-hint-replay", s.hint_replays, "replay on an unmatched bus hint");
  need_cover("need-hint-held", s.hint_replays_held, "replay on a bus hint for a result held by writeback ready");
  std::printf("COVER stray_mispredicts free %ld held_by_other %ld group_taken %ld groups_inside %ld\n",
              s.strays_free, s.strays_other, s.strays_group_taken, s.strays_groups_inside);

  // DIRECTED CASES
  // a --need option with a number above one asks for at least that many
  auto need_count = [&](const char* opt, long value, const char* what) {
    const long want = static_cast<long>(o.num(opt, 0));
    if (want > 0 && value < want) {
      env.fail(std::string("cover point not hit: ") + what + " (" + std::to_string(value) + " of " +
               std::to_string(want) + ")");
      ok = false;
    }
  };
  std::printf("COVER chain_reach_3 %ld 4 %ld 5 %ld 6 %ld start_count_3 %ld 4 %ld 5 %ld 6 %ld reread %ld "
              "saturated_links %ld mispredict_chain_full %ld\n",
              s.chain_reach[3], s.chain_reach[4], s.chain_reach[5], s.chain_reach[6], s.chain_start[3],
              s.chain_start[4], s.chain_start[5], s.chain_start[6], s.chain_reread, s.chain_saturated,
              s.chain_mispredict_sat);
  std::printf("COVER rn2_kills %ld free_probes %ld empty_bank_last %ld read_age_1 %ld 2 %ld 3 %ld stale_frees %ld "
              "stale_reallocs %ld stale_rereads %ld fp3_breaches %ld fp3_breach_pairs %ld\n",
              s.rn2_kills, s.free_probes, s.empty_bank_last, s.read_age[1], s.read_age[2], s.read_age[3],
              s.stale_frees, s.stale_reallocs, s.stale_rereads, s.fp3_breaches, s.fp3_breach_pairs);
  if (o.num("need-chains", 0) != 0) {
    for (int n = 3; n <= 6; n++) {
      const std::string len = std::to_string(n);
      need_cover("need-chains", s.chain_reach[n], ("move chain of " + len + " back-to-back groups").c_str());
      need_cover("need-chains", s.chain_start[n], ("move chain from a root count of " + len).c_str());
    }
    need_cover("need-chains", s.chain_saturated, "chain link not eliminated on a full count");
    need_cover("need-chains", s.chain_reread, "chain re-reading one source in back-to-back groups");
  }
  need_cover("need-chain-mispredict", s.chain_mispredict_sat, "mispredict in the cycle a chain's root count fills");
  need_count("need-rn2-kills", s.rn2_kills, "groups killed in the second rename stage");
  need_count("need-strays", s.strays_free, "mispredicts naming a free checkpoint");
  need_count("need-strays", s.strays_group_taken, "... beside a group of the thread accepted in that cycle");
  need_count("need-strays", s.strays_groups_inside, "... with groups of the thread inside rename");
  if (knobs.threads == 2)
    need_count("need-strays", s.strays_other, "mispredicts naming a checkpoint held by the other thread");
  need_count("need-free-probes", s.free_probes, "free register probes after redirect phases");
  need_count("need-empty-bank-last", s.empty_bank_last, "last new tag of a group in a bank empty for the gating delay");
  for (int age = 1; age <= 3; age++)
    need_count("need-read-ages", s.read_age[age],
               ("read without a hint " + std::to_string(age) + " cycles after the result").c_str());
  need_count("need-stale-write", s.stale_frees, "register freed one or two cycles after its result");
  need_count("need-stale-write", s.stale_reallocs, "such a register allocated again");
  need_count("need-stale-write", s.stale_rereads, "such a register read with its new value");
  std::printf("COVER stale_queued_frees %ld stale_queued_reallocs %ld stale_queued_rereads %ld\n",
              s.stale_queued_frees, s.stale_queued_reallocs, s.stale_queued_rereads);
  need_count("need-stale-queue", s.stale_queued_frees, "register released while its result waits in the queue");
  need_count("need-stale-queue", s.stale_queued_reallocs, "such a register allocated again");
  need_count("need-stale-queue", s.stale_queued_rereads, "such a register read with its new value");
  need_count("need-fp3-breach", s.fp3_breaches, "first attempt in a slot holding another micro-op's fills");
  need_count("need-fp3-breach-pair", s.fp3_breach_pairs, "... while the owner is retried in another slot");
  ok = collide_report(o, env.collide_stats(), [&](const std::string& what) { env.fail(what); }) && ok;

  // PARKED GROUPS AND THREE-SOURCE FP SLOTS
  if (knobs.park_thread >= 0) {
    std::printf("COVER parked_cycles %ld parked_other_full_groups %ld parked_mispredicts %ld parked_exceptions %ld "
                "parked_flushes %ld park_timeouts %ld\n",
                s.parked_cycles, s.parked_other_full, s.parked_redirects[0], s.parked_redirects[1],
                s.parked_redirects[2], s.park_timeouts);
    need_cover("need-parked", knobs.threads == 2 ? s.parked_other_full : s.parked_cycles,
               knobs.threads == 2 ? "full group of one thread while the other is parked for checkpoints"
                                  : "group parked for checkpoints");
  }
  need_cover("need-parked-mispredict", s.parked_redirects[0], "mispredict of a thread with its group parked");
  need_cover("need-parked-exception", s.parked_redirects[1], "exception of a thread with its group parked");
  need_cover("need-parked-flush", s.parked_redirects[2], "flush of a thread with its group parked");
  if (knobs.fp3_slot_rule) {
    long first_min = -1;
    long back_min = -1;
    std::printf("COVER fp3_one_bank_first");
    for (int slot = 0; slot < cfg.rd_slots[1]; slot++) {
      std::printf(" %ld", s.fp3_first[slot]);
      first_min = first_min < 0 ? s.fp3_first[slot] : std::min(first_min, s.fp3_first[slot]);
      back_min = back_min < 0 ? s.fp3_back_to_back[slot] : std::min(back_min, s.fp3_back_to_back[slot]);
    }
    std::printf(" back_to_back");
    for (int slot = 0; slot < cfg.rd_slots[1]; slot++) std::printf(" %ld", s.fp3_back_to_back[slot]);
    std::printf(" one_bank_served_after_replay %ld served_after_replay %ld live_max %ld cache_entries %d\n",
                s.fp3_fills, s.fp3_served, s.fp3_live_max, cfg.rc_entries[1]);
    measure("fp3_attempts_longest", build, s.fp3_attempts_max);
    measure("fp3_attempts_longest_timed", build, s.fp3_timed_max);
    need_cover("need-fp3-one-bank", first_min, "three-source micro-op with three tags in one bank on every FP slot");
    need_cover("need-fp3-back-to-back", back_min, "such micro-ops back to back on every FP slot");
    need_cover("need-fp3-fill", s.fp3_fills, "three tags in one bank, replayed and served on a retry");
    need_cover("need-fp3-timed", s.fp3_timed_served, "owner served after timed retries in its slot");
    need_cover("need-fp3-full", s.fp3_live_max > cfg.rc_entries[1] ? 1 : 0,
               "more live three-source micro-ops than FP cache entries");
  }

  // POWER
  const PowerStats& ps = env.power().stats();
  env.power().report(build);
  need_cover("need-gated", ps.gate_entries, "bank gated");
  need_cover("need-retained", ps.ret_entries, "bank retained");
  need_cover("need-wake", ps.wakes, "bank woken");
  need_cover("need-exit", ps.exits, "retention exit");
  need_cover("need-forced-alloc", ps.forced_allocs, "allocation into a bank woken while the powered banks were short");
  need_cover("need-alloc-ack-low", ps.alloc_ack_low, "allocation into a bank whose acknowledge is low");
  need_cover("need-wake-result", ps.wake_results, "result accepted for a bank that is not on");
  need_cover("need-ret-result", ps.ret_results, "result accepted for a retained bank");
  need_cover("need-entry-result", ps.entry_results, "result accepted just before a retention entry");
  need_cover("need-burst-result", ps.burst_results, "results bunched on one bank around a retention entry");
  need_cover("need-entry-read", ps.entry_reads, "read issued just before a retention entry");
  need_cover("need-toggle-gated", ps.toggles_gated, "GATE_EN cleared with a bank gated");
  need_cover("need-toggle-retained", ps.toggles_retained, "RET_EN cleared with a bank retained");
  need_cover("need-reset-gated", ps.resets_gated, "reset with a bank gated");
  need_cover("need-reset-waking", ps.resets_waking, "reset with a bank waking");
  need_cover("need-reset-retained", ps.resets_retained, "reset with a bank retained");
  need_cover("need-state-reads", ps.state_reads, "bank state read");
  if (o.num("need-slow-wake", 0) != 0 && ps.wake_max_slow <= 0) {
    env.fail("cover point not hit: wake with a late acknowledge");
    ok = false;
  }
  if (knobs.power.measure) {
    const double bank_cycles = static_cast<double>(ps.bank_cycles[0]);
    const double share = bank_cycles > 0 ? (ps.gated_cycles[0] + ps.ret_cycles[0]) / bank_cycles : 0;
    const int int_regs = cfg.num_banks * cfg.bank_regs[0];
    const double occupancy = ps.window_cycles ? static_cast<double>(ps.occupancy_sum) / ps.window_cycles / int_regs : 1;
    measure("long_miss_occupancy", build, occupancy);
    measure("long_miss_occupancy_max", build, static_cast<double>(ps.occupancy_max) / int_regs);
    measure("long_miss_gated_or_retained_int", build, share);
    measure("wake_stall_longest", build, ps.wake_stall_max, " cycles");
    // the running thread's rename over the stall: per cycle of the window and per counted cycle in it
    if (knobs.threads > 1 && ps.window_cycles > 0) {
      measure("long_miss_running_uops_per_cycle", build, static_cast<double>(s.lm_run_uops) / ps.window_cycles);
      measure("long_miss_running_uops_per_counted_cycle", build,
              s.lm_counted_cycles ? static_cast<double>(s.lm_counted_uops) / s.lm_counted_cycles : 0);
      measure("long_miss_running_counted_cycles", build, static_cast<double>(s.lm_counted_cycles));
    } else {
      std::printf("MEASURE long_miss_running_uops_per_cycle %s not applicable: one thread\n", build.c_str());
    }
    if (ps.window_cycles == 0) {
      std::printf("TARGET FAIL long_miss_gated_or_retained_int %s not measured: no long-miss window\n", build.c_str());
      ok = false;
    } else if (ps.occupancy_max * 2 >= int_regs) {
      std::printf("TARGET FAIL long_miss_gated_or_retained_int %s not measured: occupancy reached half\n",
                  build.c_str());
      ok = false;
    } else {
      ok = target("long_miss_gated_or_retained_int", build, share, 0.40, true) && ok;
    }
    // at most 4 cycles, so below 5
    ok = target("wake_stall_longest", build, ps.wake_stall_max, 5, false) && ok;
    if (!ps.counters_read) {
      std::printf("FAIL power counters were not read over APB\n");
      env.fail("power counters were not read over APB");
      ok = false;
    }
  }
  if (o.num("measure-wake", 0) != 0) {
    measure("wake_cycles_fast_ack_longest", build, ps.wake_max_fast, " cycles");
    measure("wake_cycles_slow_ack_longest", build, ps.wake_max_slow, " cycles");
    // the four-cycle bound holds for acknowledges within the interface's delay; slower ones are reported apart
    if (knobs.power.ack_rise_max <= 1) {
      measure("wake_stall_longest", build, ps.wake_stall_max, " cycles");
      ok = target("wake_stall_longest", build, ps.wake_stall_max, 5, false) && ok;
    } else {
      measure("wake_stall_longest_slow_ack", build, ps.wake_stall_max, " cycles");
    }
  }

  if (o.num("measure-rename", 0) != 0) {
    // counted cycles: a group waits while credit, checkpoints and the model's free registers cover it
    const std::string phase = o.num("gate-en", 1) == 0 && o.num("ret-en", 1) == 0 ? "power_off" : "reset_policy";
    const std::string fig = "rename_uops_per_cycle_" + phase;
    const long counted = s.rename_counted_cycles;
    const double rate = counted ? static_cast<double>(s.rename_counted_uops) / counted : 0;
    const double all = s.window_cycles ? static_cast<double>(s.window_uops) / s.window_cycles : 0;
    measure(fig.c_str(), build, rate);
    measure(("rename_width_share_" + phase).c_str(), build, rate / cfg.rn_width);
    measure(("rename_counted_cycles_" + phase).c_str(), build, static_cast<double>(counted));
    measure(("rename_counted_cycles_ready_low_" + phase).c_str(), build,
            static_cast<double>(s.rename_counted_ready_low));
    measure(("rename_uops_per_traffic_cycle_" + phase).c_str(), build, all);
    measure(("rename_short_by_two_per_bank_" + phase).c_str(), build, static_cast<double>(s.rename_two_per_bank));
    if (counted == 0) {
      std::printf("TARGET FAIL %s %s not measured: no counted cycle\n", fig.c_str(), build.c_str());
      ok = false;
    } else {
      ok = target(fig.c_str(), build, rate, cfg.rn_width, true) && ok;
    }
  }
  if (knobs.power.check_counters && !ps.counters_read) {
    env.fail("power counters were not read over APB at the end of the test");
    ok = false;
  }
  need_cover("need-ack-resets", ps.resets_ack_high + ps.resets_ack_low, "reset while a switch acknowledge lags");
  need_cover("need-ack-high-reset", ps.resets_ack_high, "reset while a switch is turning off");
  need_cover("need-enable-after-reset", ps.enable_rises_after_reset, "switch enable rising after a reset");
  need_cover("need-wake-checks", ps.wake_checks, "wake of a gated bank checked against the shortfall");
  need_cover("need-chain-wakes", ps.chain_checks,
             "shortfall decision bringing back the retained or closing banks with one free register");
  need_cover("need-full-stays", ps.full_checks_reached,
             "shortfall decision reaching the last wake rank with a full retained or closing bank left in retention");
  if (o.num("check-wakes", 0) != 0) {
    measure("wake_burst_banks_max", build, ps.wake_burst_max);
    measure("wake_bursts", build, static_cast<double>(ps.wake_bursts));
  }
  if (o.num("measure-read", 0) != 0) {
    const std::string mix_name = knobs.threads == 2 ? "two_thread" : "single_thread";
    const double near = s.operands ? static_cast<double>(s.operands_near) / s.operands : 0;
    const double replay = s.issued_uops ? static_cast<double>(s.conflict_replays) / s.issued_uops : 1;
    const double issue_all = s.window_cycles ? static_cast<double>(s.attempts) / s.window_cycles : 0;
    std::printf("MEASURE issues_per_cycle_with_drain_%s %s %.4f\n", mix_name.c_str(), build.c_str(), issue_all);
    std::printf("MEASURE operands_within_3_cycles_with_drain_%s %s %.4f\n", mix_name.c_str(), build.c_str(), near);
    // the mix is judged on the traffic cycles after the warm-up alone
    const double issue = s.window_cycles ? static_cast<double>(s.window_attempts) / s.window_cycles : 0;
    const double near_window =
        s.window_operands ? static_cast<double>(s.window_operands_near) / s.window_operands : 0;
    std::printf("MEASURE issues_per_cycle_%s %s %.4f\n", mix_name.c_str(), build.c_str(), issue);
    std::printf("MEASURE operands_within_3_cycles_%s %s %.4f\n", mix_name.c_str(), build.c_str(), near_window);
    std::printf("MEASURE read_window_cycles_%s %s %ld\n", mix_name.c_str(), build.c_str(), s.window_cycles);
    const double held = s.window_cycles ? static_cast<double>(s.window_inflight) / s.window_cycles : 0;
    std::printf("MEASURE uops_in_flight_mean_%s %s %.2f\n", mix_name.c_str(), build.c_str(), held);
    std::printf("MEASURE uops_in_flight_max_%s %s %ld\n", mix_name.c_str(), build.c_str(), s.window_inflight_max);
    // bus and writeback-stage deliveries seen from the issue side, a floor on the block's share
    const double floor_share = s.operands ? static_cast<double>(s.operands_bus + s.operands_wb1) / s.operands : 0;
    std::printf("MEASURE bus_and_wb_stage_share_%s %s %.4f\n", mix_name.c_str(), build.c_str(), floor_share);
    std::printf("MEASURE replays_per_uop_harness_%s %s %.4f\n", mix_name.c_str(), build.c_str(), replay);
    // array port reads plus deliveries, a shared port read counted once
    double port_share = -1;
    if (regs.read_share(port_share))
      std::printf("MEASURE bypass_cache_queue_share_of_port_reads_%s %s %.4f\n", mix_name.c_str(), build.c_str(),
                  port_share);
    // the targets count operands read, and conflict replays per issued micro-op
    ReadFigures rf;
    if (regs.read_figures(s, rf)) {
      std::printf("MEASURE operands_read_%s %s %.0f\n", mix_name.c_str(), build.c_str(), rf.operands_read);
      std::printf("MEASURE bypass_cache_queue_share_%s %s %.4f\n", mix_name.c_str(), build.c_str(), rf.share);
      std::printf("MEASURE replays_per_uop_%s %s %.4f\n", mix_name.c_str(), build.c_str(), rf.replays);
      ok = target(("bypass_cache_queue_share_" + mix_name).c_str(), build, rf.share, 0.60, true) && ok;
      ok = target(("replays_per_uop_" + mix_name).c_str(), build, rf.replays, 0.02, false) && ok;
    } else {
      std::printf("TARGET FAIL bypass_cache_queue_share_%s %s not measured: %s\n", mix_name.c_str(), build.c_str(),
                  regs.why().c_str());
      std::printf("TARGET FAIL replays_per_uop_%s %s not measured: %s\n", mix_name.c_str(), build.c_str(),
                  regs.why().c_str());
      ok = false;
    }
    // The requirements' mix fills the integer issue slots and has at least half of the operands produced within
    // three cycles. A test that claims it fails when its traffic falls short.
    const double issue_floor = kMixIssueShare * cfg.rd_slots[0];
    const bool mix_ok = issue >= issue_floor && near_window >= kMixNearShare;
    std::printf("MEASURE read_mix_as_required_%s %s %d\n", mix_name.c_str(), build.c_str(), mix_ok ? 1 : 0);
    if (o.num("need-read-mix", 0) != 0 && !mix_ok) {
      std::printf("TARGET FAIL read mix %s %s: %.4f issues per cycle (at least %.2f), %.4f of operands within three "
                  "cycles (at least %.2f)\n",
                  mix_name.c_str(), build.c_str(), issue, issue_floor, near_window, kMixNearShare);
      ok = false;
    }
  }

#if VM_COVERAGE
  if (o.has("coverage")) ctx->coveragep()->write(o.str("coverage", "coverage.dat").c_str());
#endif
  top->final();
  const bool pass = ok && !env.failed();
  std::printf("%s %s (%d errors)\n", pass ? "PASS" : "FAIL", name.c_str(), env.model().errors);
  return pass ? 0 : 1;
}
