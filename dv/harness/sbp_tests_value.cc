// Value predictor tests on the wide way and the set holds

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <filesystem>
#include <iterator>
#include <map>
#include <memory>
#include <random>

#include <unistd.h>

#include "ref_top.h"
#include "sbp_apb.h"
#include "sbp_bench.h"
#include "sbp_regs.h"

namespace sbp {

namespace {

// Instances before a coverage window starts: enough for the confidence rule
// to reach 7 (43 correct trainings on average)
constexpr uint32_t kWarmup = 500;

// A wrong value is forgiven this many instances after a change of the pattern
constexpr uint32_t kSettle = 64;

// A resident at full confidence loses the wide way to the fifth training of
// other loads that want it, one below full confidence to the fourth
constexpr uint64_t kTakeAtFull = 5;
constexpr uint64_t kTakeBelowFull = 4;

// keep of the wide way after a training that leaves its load there
constexpr uint8_t kKeepSet = 3;

// A sweep clears 256 rows; STATUS must show it ended by 272 cycles after the write
constexpr uint64_t kSweepLimit = 272;

// VP_SWEEP must read set within this many STATUS reads after the write that sets VP_EN
constexpr int kSweepPolls = 4;

// Ahead of the first training accepted after a lost mark, at most 15
// operations land; the hold ends in the cycle after that training lands
constexpr uint64_t kHoldLandings = 16;

// Least holds that start with an eligible pick of the held set in S4 or S5
constexpr uint64_t kHoldMeets = 5;

// Chance of a commit stall per cycle in top_value_mark_burst. Rare stalls vary
// the number of blocks between the committing block and the block in S3, so
// that a block of a newly held set is in S4 or S5 at more than one timing.
constexpr double kBurstCommitStall = 0.05;

// A load of a program as the value predictor names it
struct LoadId {
  uint64_t pc = 0;
  ref::VpSetIdx set = 0;
  ref::VpTag tag = 0;
  ref::Offset offset = 0;

  bool is(const ref::VpTrain &op) const { return op.set == set && op.tag == tag && op.offset == offset; }
  bool is(const ref::VpRelease &release) const {
    return release.entry.set == set && release.entry.tag == tag && release.offset == offset;
  }
  bool in(const ref::VpEntry &entry) const {
    return entry.meta.valid && entry.meta.tag == tag && entry.meta.offset == offset;
  }
};

LoadId load_id(uint64_t pc) { return LoadId{pc, ref::vp_set_of(pc), ref::vp_tag_of(pc), ref::offset_of(pc)}; }

// The one marked instruction of a role
bool marked(const Trace &trace, const std::string &role, uint64_t &pc) {
  auto found = trace.marks.find(role);
  if (found == trace.marks.end() || found->second.empty()) return false;
  pc = found->second.front();
  return true;
}

// Way of a load in its set, -1 when it has none
int way_of(const ref::RefVp &vp, const LoadId &load) {
  for (unsigned way = 0; way < ref::VpWays; way++) {
    if (load.in(vp.entry(load.set, way))) return static_cast<int>(way);
  }
  return -1;
}

std::string percent(double part, double whole) {
  char text[32];
  snprintf(text, sizeof(text), "%.2f%%", whole > 0 ? 100.0 * part / whole : 0.0);
  return text;
}

// Used values of every marked load must be right away from a change
void check_wrong_values(const Trace &trace, const CoreStats &core, const Fail &fail) {
  auto found = trace.marks.find("load");
  if (found == trace.marks.end()) {
    fail("no marked load");
    return;
  }
  for (uint64_t pc : found->second) {
    LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
    printf("  load %s: %" PRIu64 " committed, %" PRIu64 " used, %" PRIu64 " wrong, %" PRIu64
           " wrong outside a change\n",
           hex(pc).c_str(), whole.committed, whole.used, whole.wrong, whole.wrong_late);
    if (whole.wrong_late > 0) fail("load " + hex(pc) + " used a wrong value away from any change of its pattern");
  }
}

// Coverage of one load over an instance range against a floor
double coverage_of(const Trace &trace, const CoreStats &core, const std::string &what, uint64_t pc, uint32_t from,
                   uint32_t to) {
  LoadFigures part = load_figures(trace, core, pc, from, to);
  std::string last = to == ~0u ? "the end" : std::to_string(to);
  printf("  %s %s instances %u to %s: %" PRIu64 " used of %" PRIu64 " committed, coverage %s\n", what.c_str(),
         hex(pc).c_str(), from, last.c_str(), part.used, part.committed,
         percent(static_cast<double>(part.used), static_cast<double>(part.committed)).c_str());
  return part.committed ? part.coverage() : -1;
}

// Run one generated program at full fetch under light commit stalls and
// redirects, with a watch that follows the reference model in every cycle
template <typename Watch>
std::shared_ptr<Watch> add_watched(TestSpec &spec, const std::string &program, uint64_t seed,
                                   void (*follow)(Watch &, const Trace &, const ref::RefTop &, uint64_t),
                                   std::function<void(const Watch &, const Trace &, const PhaseResult &, const Fail &)> judge) {
  spec.programs = {program};
  spec.seed = seed;
  spec.core.fetch_ready = 1.0;
  spec.core.commit_stall = 0.02;
  spec.core.extra_redirect = 0.01;
  spec.core.wb_min = 1;
  spec.core.wb_max = 4;
  auto watch = std::make_shared<Watch>();
  spec.watch = [watch, follow](const Trace &trace, const ref::RefTop &top, uint64_t cycle) {
    follow(*watch, trace, top, cycle);
  };
  spec.checks.push_back([watch, judge](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
    judge(*watch, trace, runs[0], fail);
  });
  return watch;
}

// Roles swap on the wide way

struct SwapWatch {
  bool model = false;
  bool ready = false;
  LoadId resident;
  LoadId newcomer;
  uint64_t resident_landings = 0;
  uint8_t resident_conf = 0;        // in the wide way after its latest landing
  uint64_t since_resident = 0;      // newcomer trainings wanting the wide way since then
  uint64_t takes = 0;               // the newcomer took the wide way
  uint64_t take_cycle = 0;
  uint64_t take_after = 0;          // its trainings since the resident's last landing, at the take
  uint64_t take_expected = 0;
  uint64_t takes_before_stop = 0;   // the resident landed again after a take
  uint64_t newcomer_released_before = 0;
  uint64_t newcomer_released_after = 0;
  uint64_t resident_released = 0;
  uint64_t paired_losses = 0;
  bool wide_is_newcomer_at_end = false;
};

void swap_watch(SwapWatch &watch, const Trace &trace, const ref::RefTop &top, uint64_t cycle) {
  if (!watch.ready) {
    uint64_t resident = 0, newcomer = 0;
    if (!marked(trace, "resident", resident) || !marked(trace, "newcomer", newcomer)) return;
    watch.resident = load_id(resident);
    watch.newcomer = load_id(newcomer);
    watch.ready = true;
  }
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train) continue;
    if (watch.resident.is(note.op)) {
      watch.resident_landings++;
      if (watch.takes > 0) watch.takes_before_stop++;
      watch.since_resident = 0;
      if (note.to_way == static_cast<int>(ref::VpWideWay)) watch.resident_conf = vp.entry(watch.resident.set, ref::VpWideWay).meta.conf;
    } else if (watch.newcomer.is(note.op) && note.from_way != static_cast<int>(ref::VpWideWay)) {
      watch.since_resident++;
      if (note.lost_wide && note.second) watch.paired_losses++;
      if (note.to_way == static_cast<int>(ref::VpWideWay) && watch.resident_landings > 0) {
        watch.takes++;
        watch.take_cycle = cycle;
        watch.take_after = watch.since_resident;
        watch.take_expected = watch.resident_conf == ref::VpConfMax ? kTakeAtFull : kTakeBelowFull;
        printf("  model: the newcomer took the wide way at cycle %" PRIu64 " with its training %" PRIu64
               " after the resident's last (resident conf %u, expected at training %" PRIu64 ")\n",
               cycle, watch.take_after, watch.resident_conf, watch.take_expected);
      }
    }
  }
  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    if (watch.newcomer.is(release)) (watch.takes ? watch.newcomer_released_after : watch.newcomer_released_before)++;
    if (watch.resident.is(release)) watch.resident_released++;
  }
  watch.wide_is_newcomer_at_end = watch.newcomer.in(vp.entry(watch.newcomer.set, ref::VpWideWay));
}

void add_wide_swap(TestSpec &spec) {
  add_watched<SwapWatch>(spec, "wide_swap", 71, swap_watch, [](const SwapWatch &watch, const Trace &trace,
                                                                const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    uint64_t resident = 0, newcomer = 0;
    if (!marked(trace, "resident", resident) || !marked(trace, "newcomer", newcomer)) {
      fail("the program marks no resident or newcomer");
      return;
    }
    check_wrong_values(trace, core, fail);

    // The resident is predicted while both run, the newcomer once it has the way
    const uint32_t together = 3000;
    double first = coverage_of(trace, core, "resident", resident, kWarmup, together);
    double second = coverage_of(trace, core, "newcomer", newcomer, together + kWarmup, ~0u);
    double early = coverage_of(trace, core, "newcomer", newcomer, 0, together);
    if (first < 0.5) fail("the resident was used for less than half of its instances while both loads ran");
    if (early != 0) fail("the newcomer was used while the resident held the wide way");
    if (second < 0.5) fail("the newcomer was used for less than half of its instances after it ran alone");

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the wide way was not followed");
      return;
    }
    printf("  model: resident landed %" PRIu64 " times and was released %" PRIu64 " times; newcomer released %" PRIu64
           " times before the take and %" PRIu64 " after, %" PRIu64 " losing trainings landed beside the head\n",
           watch.resident_landings, watch.resident_released, watch.newcomer_released_before,
           watch.newcomer_released_after, watch.paired_losses);
    if (watch.takes != 1) fail("the newcomer took the wide way " + std::to_string(watch.takes) + " times, expected once");
    if (watch.takes_before_stop > 0) fail("the newcomer took the wide way while the resident still trained");
    if (watch.takes == 1 && watch.take_after != watch.take_expected) {
      fail("the newcomer took the wide way at its training " + std::to_string(watch.take_after) +
           " after the resident's last, expected " + std::to_string(watch.take_expected));
    }
    if (watch.newcomer_released_before > 0) fail("the newcomer was released before it held the wide way");
    if (watch.newcomer_released_after < 100) fail("the newcomer was released fewer than 100 times after the take");
    if (watch.paired_losses < 1000) fail("fewer than 1,000 losing trainings landed beside the head");
    if (!watch.wide_is_newcomer_at_end) fail("the newcomer is not in the wide way at the end");
  });
}

// Two narrow entries of one set turning wide together

struct PairWatch {
  bool model = false;
  bool ready = false;
  LoadId first;
  LoadId second;
  uint64_t together = 0;       // cycles in which both committed with wide values
  bool armed = false;          // both committed wide together, their landings are awaited
  int turned = 0;              // of those, narrow entries that wanted the wide way and landed
  int turned_ways[2] = {-1, -1};
  uint64_t events = 0;         // pairs that landed, each checked
  uint64_t distinct_ways = 0;
  uint64_t one_wide = 0;       // exactly one of the two in the wide way afterwards
  uint64_t other_gone = 0;     // and the other in no way of the set
  uint64_t first_released = 0;
  uint64_t second_released = 0;
  std::vector<std::string> problems;
};

bool wide_value(uint64_t value) {
  const uint64_t top = value >> 15;
  return top != 0 && top != (~uint64_t{0} >> 15);
}

void pair_watch(PairWatch &watch, const Trace &trace, const ref::RefTop &top, uint64_t cycle) {
  if (!watch.ready) {
    auto found = trace.marks.find("load");
    if (found == trace.marks.end() || found->second.size() != 2) return;
    watch.first = load_id(found->second[0]);
    watch.second = load_id(found->second[1]);
    watch.ready = true;
  }
  watch.model = true;
  const ref::RefVp &vp = top.vp();

  // Follow the landings of the two trainings that turn wide
  for (const ref::VpLanded &note : vp.landed()) {
    if (!watch.armed || note.op.op != ref::VpOp::Train || note.op.set != watch.first.set) continue;
    bool mine = watch.first.is(note.op) || watch.second.is(note.op);
    bool narrow_hit = note.from_way >= 0 && note.from_way != static_cast<int>(ref::VpWideWay);
    if (!mine || !wide_value(note.op.value)) continue;
    if (!narrow_hit) {
      watch.problems.push_back("cycle " + std::to_string(cycle) + ": a load that turned wide was not a narrow hit");
      watch.armed = false;
      continue;
    }
    watch.turned_ways[watch.turned++] = note.from_way;
  }
  if (watch.armed && watch.turned == 2) {
    watch.armed = false;
    watch.events++;
    if (watch.turned_ways[0] != watch.turned_ways[1]) watch.distinct_ways++;
    int first_way = way_of(vp, watch.first);
    int second_way = way_of(vp, watch.second);
    const int wide = static_cast<int>(ref::VpWideWay);
    bool one = (first_way == wide) != (second_way == wide);
    bool gone = one && (first_way == wide ? second_way : first_way) < 0;
    watch.one_wide += one ? 1 : 0;
    watch.other_gone += gone ? 1 : 0;
    printf("  model: cycle %" PRIu64 ", both entries turned wide from narrow ways %d and %d; now in ways %d and %d\n",
           cycle, watch.turned_ways[0], watch.turned_ways[1], first_way, second_way);
  }

  // Both loads committed with wide values in one cycle
  const ref::VpIn &in = top.wires().vp_in;
  bool first_wide = false, second_wide = false;
  for (const ref::CommitLane &lane : in.commit) {
    if (!lane.valid || !lane.is_load || !wide_value(lane.value)) continue;
    first_wide = first_wide || lane.offset == watch.first.offset;
    second_wide = second_wide || lane.offset == watch.second.offset;
  }
  if (first_wide && second_wide && !watch.armed) {
    bool both_narrow = true;
    for (const LoadId &load : {watch.first, watch.second}) {
      int way = way_of(vp, load);
      both_narrow = both_narrow && way >= 0 && way != static_cast<int>(ref::VpWideWay);
    }
    if (both_narrow) {
      watch.together++;
      watch.armed = true;
      watch.turned = 0;
    }
  }

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    if (watch.first.is(release)) watch.first_released++;
    if (watch.second.is(release)) watch.second_released++;
  }
}

void add_wide_pair(TestSpec &spec) {
  add_watched<PairWatch>(spec, "wide_pair", 72, pair_watch, [](const PairWatch &watch, const Trace &trace,
                                                               const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    check_wrong_values(trace, core, fail);
    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the wide moves were not followed");
      return;
    }
    printf("  model: %" PRIu64 " cycles with both loads committing wide values from narrow entries, %" PRIu64
           " pairs landed, %" PRIu64 " from different narrow ways, %" PRIu64 " with exactly one in the wide way, %" PRIu64
           " with the other in no way (all must match, at least 6)\n",
           watch.together, watch.events, watch.distinct_ways, watch.one_wide, watch.other_gone);
    printf("  model: first load released %" PRIu64 " times, second %" PRIu64 " times\n", watch.first_released,
           watch.second_released);
    for (const std::string &problem : watch.problems) fail(problem);
    if (watch.events < 6) fail("fewer than 6 pairs of narrow entries turned wide together");
    if (watch.events != watch.together) fail("not every pair that committed together was seen to land");
    if (watch.distinct_ways != watch.events) fail("a pair did not come from two different narrow ways");
    if (watch.one_wide != watch.events) fail("a pair did not leave exactly one entry in the wide way");
    if (watch.other_gone != watch.events) fail("the entry that lost the wide way kept a way");
    if (watch.first_released < 200) fail("the load in the wide way was released fewer than 200 times");
  });
}

// Lost drop marks under a burst of pointer loads

struct BurstWatch {
  bool model = false;
  bool ready = false;
  LoadId quiet;
  std::vector<uint64_t> quiet_pcs;
  bool quiet_confident = false;    // reached full confidence once
  uint64_t quiet_lost = 0;         // cycles in which a confident quiet entry lost its way or its confidence untrained
  uint64_t quiet_checked = 0;
  uint64_t lost_marks = 0;
  uint64_t sweeps_seen = 0;
  bool sweep_before = true;        // the sweep after reset is running
  std::map<ref::VpSetIdx, uint64_t> held_since;
  std::map<ref::VpSetIdx, uint64_t> last_loss;  // clock cycle of the last lost mark of each set
  struct Wait {
    ref::VpTrain train;
    uint64_t ahead = 0;     // trainings of its load still ahead of it in the queue
    uint64_t landings = 0;  // operations landed since its acceptance
  };
  std::map<ref::VpSetIdx, Wait> waiting;
  std::map<uint64_t, uint64_t> queued;  // trainings of each load accepted and not yet landed
  uint64_t holds = 0;
  uint64_t holds_ended = 0;
  uint64_t longest = 0;
  uint64_t most_landings = 0;
  uint64_t released_while_held = 0;
  uint64_t hold_meets_confident = 0;
  uint64_t hold_meets_eligible = 0;

  // Loads whose training lost its mark, until their own next training lands,
  // and those of them whose hold another load's training ended
  std::map<ref::VpSetIdx, std::vector<ref::VpTrain>> pending_lost;
  std::vector<ref::VpTrain> exposed;
  uint64_t exposed_loads = 0;
  uint64_t exposed_releases = 0;
  std::vector<std::string> problems;
};

void burst_watch(BurstWatch &watch, const Trace &trace, const ref::RefTop &top, uint64_t cycle) {
  if (!watch.ready) {
    uint64_t quiet = 0;
    if (!marked(trace, "quiet", quiet)) return;
    watch.quiet = load_id(quiet);
    watch.ready = true;
  }
  watch.model = true;
  const ref::RefVp &vp = top.vp();

  // No sweep after the one that follows reset
  if (!vp.sweep_busy()) watch.sweep_before = false;
  if (vp.sweep_busy() && !watch.sweep_before) {
    watch.sweeps_seen++;
    watch.sweep_before = true;
  }

  // The confident quiet entry keeps its way and confidence whatever the burst does
  bool quiet_trained = false;
  for (const ref::VpLanded &note : vp.landed()) quiet_trained = quiet_trained || watch.quiet.is(note.op);
  int way = way_of(vp, watch.quiet);
  uint8_t conf = way >= 0 ? vp.entry(watch.quiet.set, static_cast<unsigned>(way)).meta.conf : 0;
  if (watch.quiet_confident && !quiet_trained) {
    watch.quiet_checked++;
    if (conf != ref::VpConfMax) watch.quiet_lost++;
  }
  watch.quiet_confident = conf == ref::VpConfMax;

  // Follow the loads whose training lost its mark
  auto same = [](const ref::VpTrain &a, const ref::VpTrain &b) {
    return a.set == b.set && a.tag == b.tag && a.offset == b.offset;
  };
  for (const ref::VpTrain &train : vp.lost()) {
    std::vector<ref::VpTrain> &pending = watch.pending_lost[train.set];
    if (std::none_of(pending.begin(), pending.end(), [&](const ref::VpTrain &other) { return same(other, train); })) {
      pending.push_back(train);
    }
  }
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train) continue;
    if (note.op.unhold && watch.held_since.count(note.op.set) && !vp.held(note.op.set)) {
      for (const ref::VpTrain &train : watch.pending_lost[note.op.set]) {
        if (same(train, note.op)) continue;
        watch.exposed.push_back(train);
        watch.exposed_loads++;
      }
    }
    std::vector<ref::VpTrain> &pending = watch.pending_lost[note.op.set];
    pending.erase(std::remove_if(pending.begin(), pending.end(),
                                 [&](const ref::VpTrain &other) { return same(other, note.op); }),
                  pending.end());
    watch.exposed.erase(std::remove_if(watch.exposed.begin(), watch.exposed.end(),
                                       [&](const ref::VpTrain &other) { return same(other, note.op); }),
                        watch.exposed.end());
  }
  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    for (const ref::VpTrain &train : watch.exposed) {
      if (train.set == release.entry.set && train.tag == release.entry.tag && train.offset == release.offset) {
        watch.exposed_releases++;
      }
    }
  }

  // The training that must end a hold: the first of its set accepted after the last lost mark.
  // A constant load trains the same value every time, so the trainings of its load ahead of
  // it are counted off instead of matching the value.
  auto load_key = [](const ref::VpTrain &op) {
    return uint64_t{op.set} << 16 | uint64_t{op.tag} << 8 | uint64_t{op.offset};
  };
  std::map<ref::VpSetIdx, bool> awaited_now;
  for (auto &[set, wait] : watch.waiting) {
    for (const ref::VpLanded &note : vp.landed()) {
      wait.landings++;
      const ref::VpTrain &op = note.op;
      if (op.op != ref::VpOp::Train || !same(op, wait.train)) continue;
      if (wait.ahead == 0) {
        // Stop here, so that a second entry landing beside it is not counted
        awaited_now[set] = true;
        break;
      }
      wait.ahead--;
    }
  }
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train) continue;
    uint64_t &queued = watch.queued[load_key(note.op)];
    if (queued > 0) queued--;
  }

  // A hold ends exactly in the cycle after that training lands
  std::vector<ref::VpSetIdx> ended;
  for (const auto &[set, since] : watch.held_since) {
    if (vp.held(set)) continue;
    ended.push_back(set);
    watch.longest = std::max(watch.longest, cycle - since);
    watch.holds_ended++;
    auto wait = watch.waiting.find(set);
    if (!awaited_now[set]) {
      watch.problems.push_back("cycle " + std::to_string(cycle) + ": the hold of set " + std::to_string(set) +
                               " ended without the landing of the first training accepted after its last lost mark");
    } else {
      watch.most_landings = std::max(watch.most_landings, wait->second.landings);
      if (wait->second.landings > kHoldLandings) {
        watch.problems.push_back("cycle " + std::to_string(cycle) + ": the hold of set " + std::to_string(set) +
                                 " lasted " + std::to_string(wait->second.landings) +
                                 " landings past the acceptance of its first training");
      }
    }
  }
  for (ref::VpSetIdx set : ended) watch.held_since.erase(set);
  for (const auto &[set, landed] : awaited_now) {
    if (!landed) continue;
    if (vp.held(set)) {
      watch.problems.push_back("cycle " + std::to_string(cycle) + ": set " + std::to_string(set) +
                               " is still held after the first training accepted after its last lost mark landed");
    }
    watch.waiting.erase(set);
  }

  // Trainings accepted in the last clock, and marks lost in it
  for (const ref::VpTrain &train : vp.accepted()) {
    if (train.op != ref::VpOp::Train) continue;
    uint64_t &queued = watch.queued[load_key(train)];
    auto lost = watch.last_loss.find(train.set);
    if (!watch.waiting.count(train.set) && lost != watch.last_loss.end() && cycle - 1 > lost->second) {
      watch.waiting[train.set] = BurstWatch::Wait{train, queued, 0};
    }
    queued++;
  }
  for (const ref::VpTrain &train : vp.lost()) {
    watch.last_loss[train.set] = cycle - 1;
    watch.waiting.erase(train.set);
    watch.lost_marks++;
  }

  // New holds, and the picks of their sets in S4 and S5
  for (ref::VpSetIdx set = 0; set < ref::VpSets; set++) {
    if (!vp.held(set) || watch.held_since.count(set)) continue;
    watch.held_since[set] = cycle;
    watch.holds++;
    for (const ref::VpStagePick &pick : vp.late_picks()) {
      if (pick.set != set || pick.conf != ref::VpConfMax) continue;
      watch.hold_meets_confident++;
      if (pick.eligible) watch.hold_meets_eligible++;
    }
  }

  // Nothing of a held set is released
  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (release.valid && vp.held(release.entry.set)) watch.released_while_held++;
  }
}

void add_mark_burst(TestSpec &spec) {
  add_watched<BurstWatch>(spec, "mark_burst", 73, burst_watch, [](const BurstWatch &watch, const Trace &trace,
                                                                  const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    uint64_t quiet = 0;
    if (!marked(trace, "quiet", quiet)) {
      fail("the program marks no quiet load");
      return;
    }
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));

    // A load whose hold another load's training ended may use wrong values
    // until its own training lands; the model counts those releases
    uint64_t wrong = 0;
    for (uint64_t pc : trace.marks.at("load")) {
      LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
      wrong += whole.wrong_late;
    }

    // The quiet load is predicted at once after the burst, so its entry survived
    const uint32_t before = 149;
    double after = coverage_of(trace, core, "quiet", quiet, before, before + 100);
    if (after < 0.5) fail("the quiet load was used for less than half of its first 100 instances after the burst");
    if (counter_of(run, "train_drop") <= 0) fail("the burst dropped no training");

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the holds were not followed");
      return;
    }
    printf("  model: %" PRIu64 " lost marks, %" PRIu64 " holds, %" PRIu64 " ended, longest %" PRIu64
           " cycles, at most %" PRIu64 " landings from the acceptance of the first training after the last lost mark "
           "(limit %" PRIu64 "), %" PRIu64 " releases of a held set, %" PRIu64 " sweeps after reset\n",
           watch.lost_marks, watch.holds, watch.holds_ended, watch.longest, watch.most_landings, kHoldLandings,
           watch.released_while_held, watch.sweeps_seen);
    printf("  model: %" PRIu64 " picks at full confidence of a newly held set in S4 or S5, %" PRIu64
           " of them eligible (at least %" PRIu64 "); quiet entry checked in %" PRIu64 " cycles, lost in %" PRIu64 "\n",
           watch.hold_meets_confident, watch.hold_meets_eligible, kHoldMeets, watch.quiet_checked, watch.quiet_lost);
    printf("  wrong used values %" PRIu64 ", at most the %" PRIu64 " releases of %" PRIu64
           " loads whose hold another load's training ended\n",
           wrong, watch.exposed_releases, watch.exposed_loads);
    if (wrong > watch.exposed_releases) fail("more wrong values were used than the ended holds explain");
    for (size_t i = 0; i < watch.problems.size() && i < 10; i++) fail(watch.problems[i]);
    if (watch.problems.size() > 10) fail(std::to_string(watch.problems.size() - 10) + " more hold problems");
    if (watch.lost_marks == 0 || watch.holds == 0) fail("no drop lost its mark, so no set was held");
    if (watch.holds_ended == 0) fail("no hold ended");
    if (watch.released_while_held > 0) fail("a held set released a prediction");
    if (watch.sweeps_seen > 0) fail("the value table was swept after reset");
    if (watch.quiet_checked == 0) fail("the quiet entry never reached full confidence");
    if (watch.quiet_lost > 0) fail("the confident quiet entry lost its way or confidence without a training");
    if (watch.hold_meets_eligible < kHoldMeets) {
      fail("fewer than " + std::to_string(kHoldMeets) + " holds started with an eligible pick of its set in S4 or S5");
    }
  });

  // Hold the core to a steady rhythm, so the burst drops trainings, but for rare commit stalls
  spec.core.commit_stall = kBurstCommitStall;
  spec.core.extra_redirect = 0;
  spec.core.resolve_min = spec.core.resolve_max = 3;
  spec.core.pd_min = spec.core.pd_max = 3;
  spec.core.rename_min = spec.core.rename_max = 2;
  spec.core.wb_max = 1;
}

// Short pauses of the value predictor while loads commit

struct PauseStep {
  uint64_t at_load = 0;  // committed loads before the pause starts
  uint64_t gap = 0;      // cycles with VP_EN clear
};

const PauseStep kPauses[] = {{1400, 2}, {2700, 3}, {4000, 2}, {5300, 3}, {6600, 2}, {7900, 3}, {9200, 2}, {10500, 3}};

struct Pause {
  uint64_t gap = 0;
  size_t start_pos = 0;        // committed instructions when the clearing write was queued
  bool status_before = false;  // STATUS read just before the pause
  bool sweep_before = false;   // VP_SWEEP set in it
  uint64_t clear_done = 0;     // cycles in which the two CTRL writes completed
  uint64_t set_done = 0;
  uint64_t off_cycles = 0;     // cycles with VP_EN clear in the model
  uint64_t discard_cycles = 0; // cycles in which load lanes read their record with VP_EN clear
  uint64_t first_discard = 0;
  uint64_t barred = 0;         // confident picks in S4 or S5 kept from release after the discard
  uint64_t late_releases = 0;  // releases from the third cycle after the discard to the sweep's end
  bool model_sweep = false;
  bool model_sweep_done = false;
  int polls = 0;
  uint64_t rise = 0;           // first STATUS capture with VP_SWEEP set
  uint64_t fall = 0;           // first capture with it clear again
  size_t resume_pos = 0;       // committed instructions when the fall was read
};

struct PauseWatch {
  bool model = false;
  uint64_t cycle = 0;          // the last cycle watched
  bool load_committed = false; // a load lane committed in that cycle
  bool confident = false;      // an eligible pick at full confidence in S4 or S5 then
  enum class Step { Wait, Clearing, Setting, Polling, Resume } step = Step::Wait;
  bool poll_out = false;
  std::vector<Pause> pauses;
  std::vector<std::string> problems;
};

void pause_watch(PauseWatch &watch, const Trace &, const ref::RefTop &top, uint64_t cycle) {
  watch.model = true;
  watch.cycle = cycle;
  const ref::VpIn &in = top.wires().vp_in;
  const ref::RefVp &vp = top.vp();
  std::vector<ref::VpStagePick> picks = vp.late_picks();

  // Follow the open pause until the model's sweep after it ends
  bool open = watch.step != PauseWatch::Step::Wait && !watch.pauses.empty() && !watch.pauses.back().model_sweep_done;
  if (open) {
    Pause &pause = watch.pauses.back();
    if (!in.cfg.en_vp) pause.off_cycles++;
    if (!in.cfg.en_vp && watch.load_committed) {
      if (pause.discard_cycles++ == 0) pause.first_discard = cycle;
    }
    // A pick judged in S3 after the discard is in S4 two cycles after it and
    // would release a cycle later; older picks may still release before that
    bool discarded = pause.discard_cycles > 0;
    if (discarded && cycle >= pause.first_discard + 2 && cycle <= pause.first_discard + 4) {
      for (const ref::VpStagePick &pick : picks) {
        if (pick.valid && pick.conf == ref::VpConfMax && !pick.eligible) pause.barred++;
      }
    }
    if (discarded && cycle >= pause.first_discard + 3) {
      for (const ref::VpRelease &release : top.wires().vp.release) {
        if (release.valid) pause.late_releases++;
      }
    }
    if (vp.sweep_busy()) pause.model_sweep = true;
    if (pause.model_sweep && !vp.sweep_busy()) pause.model_sweep_done = true;
  }

  watch.load_committed = false;
  for (const ref::CommitLane &lane : in.commit) watch.load_committed = watch.load_committed || (lane.valid && lane.is_load);
  watch.confident = false;
  for (const ref::VpStagePick &pick : picks) {
    watch.confident = watch.confident || (pick.valid && pick.conf == ref::VpConfMax && pick.eligible);
  }
}

// Clear VP_EN for the planned cycles, then poll STATUS through the sweep
void pause_step(PauseWatch &watch, ApbMaster &apb, const CoreStats &core) {
  const uint64_t next = watch.cycle + 1;
  auto status_read = [&watch](std::function<void(uint32_t)> seen) {
    watch.poll_out = true;
    return [&watch, seen](uint32_t data, bool error) {
      watch.poll_out = false;
      if (error) watch.problems.push_back("STATUS read answered with PSLVERR at cycle " + std::to_string(watch.cycle));
      seen(data);
    };
  };
  switch (watch.step) {
    case PauseWatch::Step::Wait: {
      size_t index = watch.pauses.size();
      if (index >= std::size(kPauses) || core.committed_loads < kPauses[index].at_load) break;
      if (!watch.model || !watch.confident || !apb.idle()) break;
      Pause pause;
      pause.gap = kPauses[index].gap;
      pause.start_pos = core.committed;
      watch.pauses.push_back(pause);
      apb.read(SBP_STATUS, status_read([&watch](uint32_t data) {
        watch.pauses.back().status_before = true;
        watch.pauses.back().sweep_before = (data & SBP_STATUS_VP_SWEEP) != 0;
      }));
      apb.write(SBP_CTRL, SBP_CTRL_RESET & ~SBP_CTRL_VP_EN, [&watch](uint32_t, bool error) {
        if (error) watch.problems.push_back("CTRL write answered with PSLVERR");
        watch.pauses.back().clear_done = watch.cycle;
        watch.step = PauseWatch::Step::Setting;
      });
      watch.step = PauseWatch::Step::Clearing;
      printf("  pause %zu: clearing VP_EN for %" PRIu64 " cycles from cycle %" PRIu64 ", after %" PRIu64
             " loads\n",
             index + 1, pause.gap, next + 4, core.committed_loads);
      break;
    }
    case PauseWatch::Step::Setting: {
      // A write queued now completes in the cycle after next
      Pause &pause = watch.pauses.back();
      if (next + 1 < pause.clear_done + pause.gap || !apb.idle()) break;
      apb.write(SBP_CTRL, SBP_CTRL_RESET, [&watch](uint32_t, bool error) {
        if (error) watch.problems.push_back("CTRL write answered with PSLVERR");
        watch.pauses.back().set_done = watch.cycle;
      });
      watch.step = PauseWatch::Step::Polling;
      break;
    }
    case PauseWatch::Step::Polling: {
      Pause &pause = watch.pauses.back();
      if (!apb.idle() || watch.poll_out) break;
      if (pause.set_done && next > pause.set_done + kSweepLimit) {
        watch.problems.push_back("pause " + std::to_string(watch.pauses.size()) + ": VP_SWEEP still set " +
                                 std::to_string(kSweepLimit) + " cycles after the write that set VP_EN");
        watch.step = PauseWatch::Step::Resume;
        break;
      }
      if (pause.rise && next < pause.rise + 8) break;
      apb.read(SBP_STATUS, status_read([&watch](uint32_t data) {
        Pause &pause = watch.pauses.back();
        uint64_t captured = watch.cycle - 1;
        bool sweep = (data & SBP_STATUS_VP_SWEEP) != 0;
        pause.polls++;
        if (sweep && !pause.rise) pause.rise = captured;
        if (!sweep && pause.rise) {
          pause.fall = captured;
          watch.step = PauseWatch::Step::Resume;
        } else if (!sweep && pause.polls >= kSweepPolls) {
          watch.step = PauseWatch::Step::Resume;
        }
      }));
      break;
    }
    case PauseWatch::Step::Resume:
      watch.pauses.back().resume_pos = core.committed;
      watch.step = PauseWatch::Step::Wait;
      break;
    default:
      break;
  }
}

// Load instance at or after a commit position
uint32_t instance_at(const Trace &trace, uint64_t pc, size_t pos) {
  for (; pos < trace.insts.size(); pos++) {
    if (trace.insts[pos].pc == pc) return trace.instance[pos];
  }
  return ~0u;
}

void add_vp_pause(TestSpec &spec) {
  auto watch = add_watched<PauseWatch>(spec, "stride_one", 74, pause_watch, [](const PauseWatch &watch,
                                                                             const Trace &trace,
                                                                             const PhaseResult &run,
                                                                             const Fail &fail) {
    const CoreStats &core = run.core;
    uint64_t load = 0;
    if (!marked(trace, "load", load)) {
      fail("the program marks no load");
      return;
    }
    check_wrong_values(trace, core, fail);
    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the pauses were not followed");
      return;
    }
    for (const std::string &problem : watch.problems) fail(problem);
    if (watch.pauses.size() != std::size(kPauses)) {
      fail(std::to_string(watch.pauses.size()) + " pauses started, expected " + std::to_string(std::size(kPauses)));
    }

    // Used before the first pause, and again after every sweep
    uint32_t from = kWarmup;
    uint64_t discarded_pauses = 0;
    uint64_t held_pauses = 0;
    for (size_t index = 0; index <= watch.pauses.size(); index++) {
      uint32_t to = index < watch.pauses.size() ? instance_at(trace, load, watch.pauses[index].start_pos) : ~0u;
      std::string what = index == 0 ? "load before pause 1" : "load after pause " + std::to_string(index);
      if (from >= to) {
        fail(what + ": no instance left after the warm-up");
      } else if (coverage_of(trace, core, what, load, from, to) < 0.5) {
        fail(what + ": used for less than half of its instances after the warm-up");
      }
      if (index == watch.pauses.size()) break;

      const Pause &pause = watch.pauses[index];
      std::string name = "pause " + std::to_string(index + 1);
      printf("  %s: CTRL writes completed in cycles %" PRIu64 " and %" PRIu64 ", VP_EN clear for %" PRIu64
             " cycles (planned %" PRIu64 "), load lanes discarded in %" PRIu64 " cycles, %" PRIu64
             " confident picks held in S4 or S5, %" PRIu64 " late releases; VP_SWEEP %s before, rose at %" PRIu64
             ", fell at %" PRIu64 "\n",
             name.c_str(), pause.clear_done, pause.set_done, pause.off_cycles, pause.gap, pause.discard_cycles,
             pause.barred, pause.late_releases, pause.sweep_before ? "set" : "clear", pause.rise, pause.fall);
      if (pause.off_cycles != pause.gap) fail(name + ": VP_EN was not clear for the planned cycles");
      if (!pause.status_before || pause.sweep_before) fail(name + ": VP_SWEEP was not read clear before the pause");
      from = instance_at(trace, load, pause.resume_pos) + kWarmup;
      if (pause.discard_cycles == 0) continue;
      discarded_pauses++;
      if (pause.barred > 0) held_pauses++;
      if (!pause.rise) fail(name + ": VP_SWEEP did not rise after a training was discarded");
      if (pause.rise && !pause.fall) fail(name + ": the sweep was not seen to end");
      if (pause.late_releases > 0) fail(name + ": values were released after the discard and before the sweep ended");
    }
    printf("  %" PRIu64 " pauses discarded a training, %" PRIu64 " of them held a confident pick (at least 3 each)\n",
           discarded_pauses, held_pauses);
    if (discarded_pauses < 3) fail("fewer than three pauses discarded a training");
    if (held_pauses < 3) fail("fewer than three pauses held a confident pick from release");
  });
  spec.apb_step = [watch](uint64_t, ApbMaster &apb, const CoreStats &core) { pause_step(*watch, apb, core); };
}

// A confident pointer load behind two learning loads

// Loop window of the pick program, its loads and the list it walks
constexpr uint64_t kPickBoot = 0x80000000;
constexpr uint64_t kPickLoop = kPickBoot + 0x200;
constexpr uint64_t kPickList = 0x3fc0001000ull;
constexpr uint64_t kPickStep = 56;
constexpr uint32_t kPickIterations = 6000;

// Print the running figures every this many cycles
constexpr uint64_t kPickReport = 4000;

// Least share of the pointer load's instances after the warm-up that must use a prediction
constexpr double kPickCoverage = 0.90;

// Append one instruction at pc and move pc past it
void put_inst(Trace &trace, uint64_t &pc, int size, Kind kind, uint64_t target, bool is_load, uint64_t value) {
  Inst inst;
  inst.pc = pc;
  inst.size = size;
  inst.kind = kind;
  inst.taken = target != 0;
  inst.target = target;
  inst.is_load = is_load;
  inst.value = value;
  trace.insts.push_back(inst);
  pc = inst.next_pc();
}

struct PickProgram {
  Trace trace;
  uint64_t first = 0;    // learning loads at offsets 0 and 2
  uint64_t second = 0;
  uint64_t pointer = 0;  // next-pointer load at offset 4
};

// Each iteration loads two random narrow values and then the next node of a
// list whose nodes lie kPickStep bytes apart
PickProgram make_pick_program() {
  PickProgram program;
  Trace &trace = program.trace;
  trace.name = "value_pick";
  std::mt19937_64 rng(75);
  uint64_t pc = kPickBoot;
  auto put = [&](int size, Kind kind, uint64_t target, bool is_load, uint64_t value) {
    put_inst(trace, pc, size, kind, target, is_load, value);
  };
  auto narrow = [&rng] { return static_cast<uint64_t>(static_cast<int64_t>(rng() % 60001) - 30000); };

  put(4, Kind::None, 0, false, 0);
  put(4, Kind::Jump, kPickLoop, false, 0);
  program.first = kPickLoop;
  program.second = kPickLoop + 4;
  program.pointer = kPickLoop + 8;
  for (uint32_t i = 0; i < kPickIterations; i++) {
    put(4, Kind::None, 0, true, narrow());
    put(4, Kind::None, 0, true, narrow());
    put(4, Kind::None, 0, true, kPickList + kPickStep * (i + 1));
    put(4, Kind::None, 0, false, 0);
    put(2, Kind::None, 0, false, 0);
    put(2, Kind::Cond, i + 1 < kPickIterations ? kPickLoop : 0, false, 0);
  }
  trace.build_static();
  return program;
}

// Used share of a load's instances from the warm-up up to a commit position
struct PickProgress {
  uint64_t committed = 0;
  uint64_t used = 0;
  size_t position = 0;
};

void pick_progress(PickProgress &progress, const Trace &trace, uint64_t pc, const CoreStats &core) {
  const size_t end = std::min<size_t>(core.committed, std::min(trace.insts.size(), core.value_use.size()));
  for (; progress.position < end; progress.position++) {
    const size_t pos = progress.position;
    if (trace.insts[pos].pc != pc || trace.instance[pos] < kWarmup) continue;
    progress.committed++;
    progress.used += core.value_use[pos] != kValueUnused ? 1 : 0;
  }
}

struct PickWatch {
  bool model = false;
  LoadId first;
  LoadId second;
  LoadId pointer;
  uint8_t pointer_conf = 0;
  int pointer_way = -1;
  uint64_t confident_picks = 0;  // blocks that picked the pointer load at full confidence
  uint64_t beside_first = 0;     // of those, with the first learning load as the other pick
  uint64_t released = 0;
  uint64_t first_released = 0;   // releases of either learning load
  std::vector<ref::FtqIdx> shown;  // blocks with picks in S4 or S5 in the last cycle
  PickProgress progress;
};

void pick_watch(PickWatch &watch, const Trace &, const ref::RefTop &top, uint64_t) {
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  watch.pointer_way = way_of(vp, watch.pointer);
  watch.pointer_conf =
      watch.pointer_way >= 0 ? vp.entry(watch.pointer.set, static_cast<unsigned>(watch.pointer_way)).meta.conf : 0;

  // Follow the picks of each block once, in the first cycle it shows them
  std::map<ref::FtqIdx, std::pair<bool, bool>> blocks;  // pointer load at full confidence, first load
  for (const ref::VpStagePick &pick : vp.late_picks()) {
    if (pick.set != watch.pointer.set || pick.tag != watch.pointer.tag) continue;
    auto &[pointer, first] = blocks[pick.ftq_idx];
    pointer = pointer || (pick.offset == watch.pointer.offset && pick.conf == ref::VpConfMax);
    first = first || pick.offset == watch.first.offset;
  }
  std::vector<ref::FtqIdx> shown;
  for (const auto &[idx, seen] : blocks) {
    shown.push_back(idx);
    if (std::find(watch.shown.begin(), watch.shown.end(), idx) != watch.shown.end()) continue;
    watch.confident_picks += seen.first ? 1 : 0;
    watch.beside_first += seen.first && seen.second ? 1 : 0;
  }
  watch.shown = shown;

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    if (watch.pointer.is(release)) watch.released++;
    if (watch.first.is(release) || watch.second.is(release)) watch.first_released++;
  }
}

void add_value_pick(TestSpec &spec) {
  auto program = std::make_shared<PickProgram>(make_pick_program());
  auto watch = add_watched<PickWatch>(spec, "", 75, pick_watch, [program](const PickWatch &watch, const Trace &trace,
                                                                         const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));
    for (uint64_t pc : {program->first, program->second, program->pointer}) {
      LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
      printf("  load %s: %" PRIu64 " committed, %" PRIu64 " used, %" PRIu64 " wrong\n", hex(pc).c_str(),
             whole.committed, whole.used, whole.wrong);
      if (whole.wrong > 0) fail("load " + hex(pc) + " used a wrong value");
    }

    // The learning loads must stay unconfident, else the pick rule is not exercised
    for (uint64_t pc : {program->first, program->second}) {
      if (coverage_of(trace, core, "learning load", pc, 0, ~0u) != 0) fail("learning load " + hex(pc) + " was used");
    }
    const double coverage = coverage_of(trace, core, "pointer load", program->pointer, kWarmup, ~0u);
    printf("  pointer load coverage after %u instances: %.2f%% (at least %.0f%%)\n", kWarmup, 100.0 * coverage,
           100.0 * kPickCoverage);
    if (coverage < kPickCoverage) {
      fail("the pointer load behind two learning loads was used for less than 90% of its instances after the warm-up");
    }

    if (!watch.model) {
      printf("  reference model off (+no_ref), picks not followed\n");
      return;
    }
    printf("  model: pointer load picked at full confidence in %" PRIu64 " blocks, %" PRIu64
           " of them beside the first learning load, released %" PRIu64 " times; learning loads released %" PRIu64
           " times\n",
           watch.confident_picks, watch.beside_first, watch.released, watch.first_released);
  });

  // Write the program to a trace file of its own and remove it after the check. The bench
  // takes a program only by the name of a synthetic program or as a trace file.
  const std::filesystem::path folder =
      std::filesystem::temp_directory_path() / ("sbp_value_pick_" + std::to_string(getpid()));
  std::filesystem::create_directories(folder);
  const std::string path = (folder / "value_pick.trace").string();
  if (!program->trace.save(path)) printf("ERROR cannot write %s\n", path.c_str());
  spec.programs = {path};
  spec.checks.push_back([folder](const Trace &, const std::vector<PhaseResult> &, const Fail &) {
    std::error_code ignored;
    std::filesystem::remove_all(folder, ignored);
  });

  watch->first = load_id(program->first);
  watch->second = load_id(program->second);
  watch->pointer = load_id(program->pointer);
  spec.apb_step = [watch, program](uint64_t cycle, ApbMaster &, const CoreStats &core) {
    if (cycle == 0 || cycle % kPickReport != 0) return;
    pick_progress(watch->progress, program->trace, program->pointer, core);
    const PickProgress &progress = watch->progress;
    printf("  cycle %" PRIu64 ": pointer load %" PRIu64 " used of %" PRIu64 " committed after the warm-up (%s)",
           cycle, progress.used, progress.committed,
           percent(static_cast<double>(progress.used), static_cast<double>(progress.committed)).c_str());
    if (watch->model) {
      printf(", model: entry in way %d at conf %u, %" PRIu64 " confident picks, %" PRIu64 " beside the first load",
             watch->pointer_way, watch->pointer_conf, watch->confident_picks, watch->beside_first);
    }
    printf("\n");
    fflush(stdout);
  };
}

// Loads of different windows that meet on pattern table entries

// Loop start and length of the index program
constexpr uint64_t kIndexBoot = 0x80000000;
constexpr uint32_t kIndexIterations = 3000;

// Print the running figures every this many cycles
constexpr uint64_t kIndexReport = 10000;

// Least landings of a colliding load on an entry that another load wrote last
constexpr uint64_t kIndexMeetings = 500;

// Least share of a control load's instances after the warm-up that must use a prediction
constexpr double kIndexCoverage = 0.5;

// A cycle of three values takes the slots 0, 3, 2 and a cycle of two takes 0, 3.
// A1 and B1 share the fold 0x05, so B1's pattern 8'h33 lands on A1's entry of
// 8'he3, which A1 trains towards slot 2 and B1 towards slot 0. The folds of A2
// and B2 differ by 0x5e, which cancels their offsets and puts two rotations of
// each on the other's entries with other slots to follow. E1 and E2 share a
// window and the folds of U and T differ by 0x04, so no control meets a load.
struct IndexLoad {
  const char *name;
  uint16_t set;
  uint8_t tag;
  uint8_t offset;
  bool collides;
  std::vector<int64_t> values;
};

const IndexLoad kIndexLoads[] = {
    {"A1", 0x011, 0x05, 2, true, {0x10, 0x2345, -300}},
    {"B1", 0x283, 0x21, 2, true, {77, -1200}},
    {"A2", 0x0a4, 0x0c, 6, true, {0x700, -2, 0x51}},
    {"B2", 0x183, 0x12, 3, true, {5, 3000, -41}},
    {"E1", 0x150, 0x1a, 0, false, {-7, 0x1234, 600}},
    {"E2", 0x150, 0x1a, 8, false, {0x55, 0x3ff0}},
    {"U", 0x0e6, 0x30, 4, false, {900, 17, -4}},
    {"T", 0x33d, 0x07, 4, false, {-20000, 250, 0x7000}},
};
constexpr size_t kIndexLoadCount = std::size(kIndexLoads);

uint64_t index_window(const IndexLoad &load) {
  return kIndexBoot | uint64_t{load.tag} << 15 | uint64_t{load.set} << 5;
}

uint64_t index_pc(const IndexLoad &load) { return index_window(load) | uint64_t{load.offset} << 1; }

// Pattern table entry of a load and pattern
unsigned gf4_times2(unsigned x) { return ((x >> 1 ^ x) & 1) << 1 | (x >> 1 & 1); }
unsigned gf4_times3(unsigned x) { return (x & 1) << 1 | ((x >> 1 ^ x) & 1); }

uint8_t pattern_entry(unsigned set, unsigned tag, unsigned offset, uint8_t pattern) {
  const unsigned fold = (set & 0xff) ^ (tag << 2 | (set >> 8 & 3));
  const unsigned s0 = pattern & 3;
  const unsigned s1 = pattern >> 2 & 3;
  const unsigned s2 = pattern >> 4 & 3;
  const unsigned s3 = pattern >> 6 & 3;
  const unsigned code = s1 ^ gf4_times2(s2) ^ gf4_times3(s3);
  return static_cast<uint8_t>((fold ^ (offset << 4 | s0 << 2 | code)) & 0xff);
}

struct IndexProgram {
  Trace trace;
  std::vector<uint64_t> pcs;  // in the order of kIndexLoads
};

// One window per set and tag, visited in a fixed ring. Every load takes the
// next value of its own cycle in every iteration.
IndexProgram make_index_program() {
  IndexProgram program;
  Trace &trace = program.trace;
  trace.name = "value_index";
  uint64_t pc = kIndexBoot;
  auto put = [&](int size, Kind kind, uint64_t target, bool is_load, uint64_t value) {
    put_inst(trace, pc, size, kind, target, is_load, value);
  };

  // Group the loads by window, in table order
  std::vector<std::vector<size_t>> windows;
  for (size_t k = 0; k < kIndexLoadCount; k++) {
    program.pcs.push_back(index_pc(kIndexLoads[k]));
    auto same = [&](const std::vector<size_t> &window) {
      return index_window(kIndexLoads[window.front()]) == index_window(kIndexLoads[k]);
    };
    auto found = std::find_if(windows.begin(), windows.end(), same);
    if (found == windows.end()) {
      windows.push_back({k});
    } else {
      found->push_back(k);
    }
  }

  put(4, Kind::None, 0, false, 0);
  put(4, Kind::Jump, index_window(kIndexLoads[windows.front().front()]), false, 0);
  for (uint32_t i = 0; i < kIndexIterations; i++) {
    for (size_t w = 0; w < windows.size(); w++) {
      for (size_t k : windows[w]) {
        const IndexLoad &load = kIndexLoads[k];

        // Fill up to the load's offset, with a halfword for an odd one
        while ((pc >> 1 & 0xf) + 2 <= load.offset) put(4, Kind::None, 0, false, 0);
        if ((pc >> 1 & 0xf) < load.offset) put(2, Kind::None, 0, false, 0);
        put(4, Kind::None, 0, true, static_cast<uint64_t>(load.values[i % load.values.size()]));
      }
      if (w + 1 < windows.size()) {
        put(4, Kind::Jump, index_window(kIndexLoads[windows[w + 1].front()]), false, 0);
      } else {
        bool again = i + 1 < kIndexIterations;
        put(4, Kind::Cond, again ? index_window(kIndexLoads[windows.front().front()]) : 0, false, 0);
      }
    }
  }
  trace.build_static();
  return program;
}

struct IndexWatch {
  bool model = false;
  std::vector<LoadId> loads;
  std::vector<uint8_t> pattern;     // of each load's entry after its last landing
  std::array<int, 256> writer{};    // load that wrote each entry last, -1 for none
  std::vector<uint64_t> updates;    // landings that updated the pattern table
  std::vector<uint64_t> meetings;   // updates of an entry that another load wrote last, counted for both loads
  std::vector<uint64_t> released;
  uint64_t strays = 0;              // landings of a load that the program does not have
  ref::VpTotals totals;
  std::vector<PickProgress> progress;
};

int index_load_of(const IndexWatch &watch, ref::VpSetIdx set, ref::VpTag tag, ref::Offset offset) {
  for (size_t k = 0; k < watch.loads.size(); k++) {
    const LoadId &load = watch.loads[k];
    if (load.set == set && load.tag == tag && load.offset == offset) return static_cast<int>(k);
  }
  return -1;
}

void index_watch(IndexWatch &watch, const Trace &, const ref::RefTop &top, uint64_t) {
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  watch.totals = vp.totals();

  // A sweep clears every counter
  if (vp.sweep_busy()) watch.writer.fill(-1);

  // Follow every update of the pattern table
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train) continue;
    const int k = index_load_of(watch, note.op.set, note.op.tag, note.op.offset);
    if (k < 0) {
      watch.strays++;
      continue;
    }
    if (note.hit) {
      const uint8_t entry = pattern_entry(note.op.set, note.op.tag, note.op.offset, watch.pattern[k]);
      const int last = watch.writer[entry];
      watch.updates[k]++;
      if (last >= 0 && last != k) {
        watch.meetings[k]++;
        watch.meetings[last]++;
      }
      watch.writer[entry] = k;
    }
    watch.pattern[k] = note.to_way >= 0 ? vp.entry(note.op.set, static_cast<unsigned>(note.to_way)).meta.pattern : 0;
  }

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    const int k = index_load_of(watch, release.entry.set, release.entry.tag, release.offset);
    if (k >= 0) watch.released[k]++;
  }
}

void add_value_index(TestSpec &spec) {
  auto program = std::make_shared<IndexProgram>(make_index_program());
  auto watch = add_watched<IndexWatch>(spec, "", 76, index_watch, [program](const IndexWatch &watch,
                                                                          const Trace &trace,
                                                                          const PhaseResult &run,
                                                                          const Fail &fail) {
    const CoreStats &core = run.core;
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));
    for (size_t k = 0; k < kIndexLoadCount; k++) {
      const IndexLoad &load = kIndexLoads[k];
      const uint64_t pc = program->pcs[k];
      LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
      LoadFigures late = load_figures(trace, core, pc, kWarmup, ~0u);
      printf("  %s load %s %s: %" PRIu64 " committed, %" PRIu64 " used, %" PRIu64 " wrong, coverage %s after %u\n",
             load.collides ? "colliding" : "control", load.name, hex(pc).c_str(), whole.committed, whole.used,
             whole.wrong, percent(static_cast<double>(late.used), static_cast<double>(late.committed)).c_str(),
             kWarmup);
      if (whole.committed != kIndexIterations) fail(std::string("load ") + load.name + " did not run every iteration");
      if (whole.wrong > 0) fail(std::string("load ") + load.name + " used a wrong value");

      // A shared entry never names a slot, so the load never reaches full confidence
      if (load.collides && whole.used > 0) fail(std::string("colliding load ") + load.name + " was used");
      if (!load.collides && (late.committed == 0 || late.coverage() < kIndexCoverage)) {
        fail(std::string("control load ") + load.name +
             " was used for less than half of its instances after the warm-up");
      }
    }

    if (!watch.model) {
      printf("  reference model off (+no_ref), entry meetings not counted\n");
      return;
    }
    for (size_t k = 0; k < kIndexLoadCount; k++) {
      const IndexLoad &load = kIndexLoads[k];
      printf("  model: %s %" PRIu64 " pattern table updates, %" PRIu64 " meetings with another load, %" PRIu64
             " releases\n",
             load.name, watch.updates[k], watch.meetings[k], watch.released[k]);
      if (load.collides && watch.released[k] > 0) fail(std::string("colliding load ") + load.name + " was released");
      if (load.collides && watch.meetings[k] < kIndexMeetings) {
        fail(std::string("colliding load ") + load.name + " met another load on fewer than " +
             std::to_string(kIndexMeetings) + " updates");
      }
      if (!load.collides && watch.meetings[k] > 0) {
        fail(std::string("control load ") + load.name + " shared a pattern table entry");
      }
    }
    if (watch.strays > 0) fail("the model landed trainings of loads that the program does not have");

    // Every shared entry alternates between its loads only while no training is dropped
    printf("  model: %" PRIu64 " trainings offered during a sweep, %" PRIu64 " dropped by a full queue\n",
           watch.totals.sweep_losses, watch.totals.dropped);
    if (watch.totals.dropped > 0) fail("the training queue dropped trainings");
  });

  // Write the program to a trace file of its own and remove it after the check
  const std::filesystem::path folder =
      std::filesystem::temp_directory_path() / ("sbp_value_index_" + std::to_string(getpid()));
  std::filesystem::create_directories(folder);
  const std::string path = (folder / "value_index.trace").string();
  if (!program->trace.save(path)) printf("ERROR cannot write %s\n", path.c_str());
  spec.programs = {path};
  spec.checks.push_back([folder](const Trace &, const std::vector<PhaseResult> &, const Fail &) {
    std::error_code ignored;
    std::filesystem::remove_all(folder, ignored);
  });

  for (uint64_t pc : program->pcs) watch->loads.push_back(load_id(pc));
  watch->pattern.assign(kIndexLoadCount, 0);
  watch->writer.fill(-1);
  watch->updates.assign(kIndexLoadCount, 0);
  watch->meetings.assign(kIndexLoadCount, 0);
  watch->released.assign(kIndexLoadCount, 0);
  watch->progress.assign(kIndexLoadCount, PickProgress{});
  spec.apb_step = [watch, program](uint64_t cycle, ApbMaster &, const CoreStats &core) {
    if (cycle == 0 || cycle % kIndexReport != 0) return;
    uint64_t used[2] = {}, committed[2] = {}, met[2] = {}, released[2] = {};
    for (size_t k = 0; k < kIndexLoadCount; k++) {
      const int group = kIndexLoads[k].collides ? 0 : 1;
      pick_progress(watch->progress[k], program->trace, program->pcs[k], core);
      used[group] += watch->progress[k].used;
      committed[group] += watch->progress[k].committed;
      met[group] += watch->meetings[k];
      released[group] += watch->released[k];
    }
    printf("  cycle %" PRIu64 ": colliding loads %" PRIu64 " used of %" PRIu64
           " after the warm-up, control loads %" PRIu64 " of %" PRIu64 " (%s)",
           cycle, used[0], committed[0], used[1], committed[1],
           percent(static_cast<double>(used[1]), static_cast<double>(committed[1])).c_str());
    if (watch->model) {
      printf(", model: meetings %" PRIu64 " and %" PRIu64 ", releases %" PRIu64 " and %" PRIu64, met[0], met[1],
             released[0], released[1]);
    }
    printf("\n");
    fflush(stdout);
  };
}

// A resident of the wide way aged by other loads that want it

// Loop window of the age program and its three loads, in program order
constexpr uint64_t kAgeBoot = 0x80000000;
constexpr uint64_t kAgeWindow = kAgeBoot + 0x400;
constexpr uint64_t kAgeResident = kAgeWindow;
constexpr uint64_t kAgeEarlier = kAgeWindow + 4;
constexpr uint64_t kAgeLater = kAgeWindow + 8;

// Rounds of each kind and the length of their phases in iterations
constexpr int kAgeRounds = 6;
constexpr int kAgeCool = 8;
constexpr int kAgeShortWarm = 5;
constexpr int kAgeLongWarm = 300;
constexpr int kAgeRun = 150;

// Least counts of the cases over the run
constexpr uint64_t kAgePairs = 20;
constexpr uint64_t kAgeTurned = 10;
constexpr uint64_t kAgeFourth = 10;

// Least releases of the new resident after each counted case, so that the
// lockstep comparison sees the training at which it took the way
constexpr uint64_t kAgeReleases = 20;

enum class AgeValue : uint8_t { Narrow, Wide, Stride };

struct AgeStep {
  bool resident = false;
  AgeValue earlier = AgeValue::Narrow;
  AgeValue later = AgeValue::Narrow;
};

// Each round ends with narrow values for every load, so that the wide entry
// moves back and the resident takes the free wide way in the next round. A
// short warm-up leaves the resident below full confidence, because every
// training raises it by one at most. The earlier and later loads turn wide
// for one iteration at a time from narrow entries that the iteration before
// allocated again.
Trace make_age_program() {
  std::vector<AgeStep> steps;
  auto add = [&steps](int count, bool resident, AgeValue earlier, AgeValue later) {
    for (int i = 0; i < count; i++) steps.push_back(AgeStep{resident, earlier, later});
  };
  for (int round = 0; round < kAgeRounds; round++) {
    // Resident at full confidence: one ageing, a pair that ages it twice, then
    // a pair whose earlier load ages its confidence to 6 and whose later load takes it
    add(kAgeCool, false, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeLongWarm, true, AgeValue::Narrow, AgeValue::Narrow);
    add(1, false, AgeValue::Wide, AgeValue::Narrow);
    add(1, false, AgeValue::Narrow, AgeValue::Narrow);
    add(1, false, AgeValue::Wide, AgeValue::Wide);
    add(1, false, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeRun, false, AgeValue::Wide, AgeValue::Stride);

    // Resident below full confidence: a pair that ages it twice, then a pair
    // whose earlier load ages keep to 0 and whose later load takes it as the fourth
    add(kAgeCool, false, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeShortWarm, true, AgeValue::Narrow, AgeValue::Narrow);
    add(1, false, AgeValue::Wide, AgeValue::Wide);
    add(1, false, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeRun, false, AgeValue::Wide, AgeValue::Stride);

    // Resident below full confidence, taken by the fourth training of one load
    add(kAgeCool, false, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeShortWarm, true, AgeValue::Narrow, AgeValue::Narrow);
    add(kAgeRun, false, AgeValue::Stride, AgeValue::Narrow);
  }

  Trace trace;
  trace.name = "value_wide_age";
  std::mt19937_64 rng(77);
  uint64_t pc = kAgeBoot;
  auto put = [&](int size, Kind kind, uint64_t target, bool is_load, uint64_t value) {
    put_inst(trace, pc, size, kind, target, is_load, value);
  };

  // Values of one load, with a new stride base for every stride run
  struct Source {
    uint64_t pc;
    uint64_t instances = 0;
    uint64_t runs = 0;
    uint64_t step = 0;
    AgeValue last = AgeValue::Narrow;
  };
  Source earlier{kAgeEarlier}, later{kAgeLater};
  uint64_t resident_instances = 0;
  auto value_of = [&](Source &source, AgeValue kind) -> uint64_t {
    if (source.instances > 0 && kind != source.last) trace.value_breaks[source.pc].push_back(source.instances);
    if (kind == AgeValue::Stride && (source.instances == 0 || source.last != AgeValue::Stride)) {
      source.runs++;
      source.step = 0;
    }
    source.last = kind;
    source.instances++;
    switch (kind) {
      case AgeValue::Narrow:
        return static_cast<uint64_t>(static_cast<int64_t>(rng() % 60001) - 30000);
      case AgeValue::Wide:
        return 0x100000000000ull | (rng() & 0xffffffffffull);
      default:
        return 0x567800000000ull + 0x10000000ull * source.runs + 24 * source.step++;
    }
  };

  put(4, Kind::None, 0, false, 0);
  put(4, Kind::Jump, steps.front().resident ? kAgeResident : kAgeEarlier, false, 0);
  for (size_t i = 0; i < steps.size(); i++) {
    const AgeStep &step = steps[i];
    if (step.resident) put(4, Kind::None, 0, true, 0x123400000000ull + 8 * resident_instances++);
    put(4, Kind::None, 0, true, value_of(earlier, step.earlier));
    put(4, Kind::None, 0, true, value_of(later, step.later));
    const bool last = i + 1 == steps.size();
    const bool again_resident = !last && steps[i + 1].resident;
    put(2, Kind::Cond, again_resident ? kAgeResident : 0, false, 0);
    if (!again_resident) put(2, Kind::Cond, last ? 0 : kAgeEarlier, false, 0);
  }
  trace.build_static();
  return trace;
}

// Way of a load in a row, -1 when it has none
int row_way(const ref::VpRow &row, const LoadId &load) {
  for (unsigned way = 0; way < ref::VpNarrowWays; way++) {
    const ref::VpMeta &meta = row.narrow[way].meta;
    if (meta.valid && meta.tag == load.tag && meta.offset == load.offset) return static_cast<int>(way);
  }
  const ref::VpMeta &wide = row.wide.meta;
  if (wide.valid && wide.tag == load.tag && wide.offset == load.offset) return static_cast<int>(ref::VpWideWay);
  return -1;
}

bool same_meta(const ref::VpMeta &a, const ref::VpMeta &b) {
  return a.valid == b.valid && a.tag == b.tag && a.offset == b.offset && a.conf == b.conf && a.chooser == b.chooser &&
         a.state == b.state && a.stride == b.stride && a.run == b.run && a.run_limit == b.run_limit &&
         a.rank == b.rank && a.pattern == b.pattern;
}

bool same_row(const ref::VpRow &a, const ref::VpRow &b) {
  if (a.keep != b.keep || !same_meta(a.wide.meta, b.wide.meta) || a.wide.values != b.wide.values) return false;
  for (unsigned way = 0; way < ref::VpNarrowWays; way++) {
    if (!same_meta(a.narrow[way].meta, b.narrow[way].meta) || a.narrow[way].values != b.narrow[way].values) {
      return false;
    }
  }
  return true;
}

// Wide way after a training that wants it, by the rule of the value predictor chapter
struct WideOutcome {
  bool takes = false;
  uint8_t keep = 0;
  uint8_t conf = 0;  // of the resident that stays
};

WideOutcome wide_rule(const ref::VpRow &row) {
  const ref::VpMeta &resident = row.wide.meta;
  if (!resident.valid || (resident.conf < ref::VpConfMax && row.keep == 0)) return WideOutcome{true, kKeepSet, 0};
  if (row.keep > 0) return WideOutcome{false, static_cast<uint8_t>(row.keep - 1), resident.conf};
  return WideOutcome{false, 0, static_cast<uint8_t>(resident.conf - 1)};
}

struct AgeWatch {
  bool model = false;
  LoadId loads[3];  // resident, earlier, later

  // The load in the wide way since its own last training
  bool holder = false;
  LoadId holder_load;
  uint8_t holder_conf = 0;      // after that training
  uint64_t others = 0;          // trainings of other loads that wanted the way since then
  bool disturbed = false;       // a confidence reset of the holder landed since then
  uint64_t generation = 0;      // counts the holders
  std::vector<uint64_t> holder_releases;

  // The last landing of the set, when it was a narrow entry that turned wide and lost
  bool earlier_valid = false;
  ref::VpLanded earlier;

  uint64_t wanting = 0;         // trainings that wanted the wide way, each checked
  uint64_t pairs = 0;           // the earlier lost, the later landed next on the row it left
  uint64_t pairs_taken = 0;     // of those, the later took the way
  uint64_t turned = 0;          // and only because of the earlier's ageing
  uint64_t takeovers = 0;
  uint64_t fourth = 0;          // a resident below full confidence taken by the fourth
  uint64_t fifth = 0;           // a resident at full confidence taken by the fifth
  uint64_t disturbed_takes = 0;
  struct Case {
    uint64_t cycle;
    uint64_t generation;
    const char *what;
  };
  std::vector<Case> cases;
  uint64_t strays = 0;
  ref::VpTotals totals;
  std::vector<std::string> problems;
};

void age_take(AgeWatch &watch, const ref::VpLanded &note, const LoadId &load, uint64_t cycle) {
  watch.takeovers++;
  const uint64_t at = watch.others + 1;
  if (watch.disturbed) {
    watch.disturbed_takes++;
    return;
  }
  const uint64_t bound = watch.holder_conf < ref::VpConfMax ? kTakeBelowFull : kTakeAtFull;
  if (at != bound) {
    watch.problems.push_back("cycle " + std::to_string(cycle) + ": load " + hex(load.pc) +
                             " took the wide way from a resident at conf " + std::to_string(watch.holder_conf) +
                             " with training " + std::to_string(at) + " of other loads after the resident's last, " +
                             "expected " + std::to_string(bound));
    return;
  }
  if (bound == kTakeAtFull) {
    watch.fifth++;
    return;
  }
  watch.fourth++;
  watch.cases.push_back(AgeWatch::Case{cycle, watch.generation + 1, "fourth"});
  printf("  model: cycle %" PRIu64 ", load %s took the wide way with training 4 after the resident's last "
         "(resident conf %u, keep %u before it)\n",
         cycle, hex(load.pc).c_str(), watch.holder_conf, note.before.keep);
}

void age_watch(AgeWatch &watch, const Trace &, const ref::RefTop &top, uint64_t cycle) {
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  watch.totals = vp.totals();
  const int wide = static_cast<int>(ref::VpWideWay);

  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.set != watch.loads[0].set) continue;
    const LoadId *load = nullptr;
    for (const LoadId &candidate : watch.loads) {
      if (candidate.is(note.op)) load = &candidate;
    }
    if (!load) {
      watch.strays++;
      continue;
    }
    const bool own = watch.holder && watch.holder_load.is(note.op);
    if (note.op.op == ref::VpOp::Reset) {
      if (own) watch.disturbed = true;
      watch.earlier_valid = false;
      continue;
    }

    // A narrow entry or a miss whose trained values are wide wants the wide way
    const bool narrow_hit = note.from_way >= 0 && note.from_way != wide;
    const bool wants = note.from_way != wide && wide_value(note.op.value);
    const WideOutcome expected = wide_rule(note.before);
    const int after_way = row_way(note.after, *load);
    const bool took = wants && after_way == wide;
    const std::string where = "cycle " + std::to_string(cycle) + ": load " + hex(load->pc);
    if (after_way == wide && note.after.keep != kKeepSet) {
      watch.problems.push_back(where + " is in the wide way after its training, but keep is " +
                               std::to_string(note.after.keep));
    }
    if (wants) {
      watch.wanting++;
      const ref::VpMeta &stays = note.after.wide.meta;
      if (expected.takes && after_way != wide) {
        watch.problems.push_back(where + " should have taken the wide way (resident conf " +
                                 std::to_string(note.before.wide.meta.conf) + ", keep " +
                                 std::to_string(note.before.keep) + ")");
      }
      if (!expected.takes) {
        ref::VpMeta aged = note.before.wide.meta;
        aged.conf = expected.conf;
        if (after_way >= 0) watch.problems.push_back(where + " lost the wide way but kept a way of its own");
        if (note.after.keep != expected.keep || !same_meta(stays, aged) ||
            note.after.wide.values != note.before.wide.values) {
          watch.problems.push_back(where + " lost the wide way, but the resident was not aged by one step (keep " +
                                   std::to_string(note.before.keep) + " to " + std::to_string(note.after.keep) +
                                   ", conf " + std::to_string(note.before.wide.meta.conf) + " to " +
                                   std::to_string(stays.conf) + ")");
        }
      }
    }

    // A pair: the earlier lost, and the later is judged on the row it left
    if (watch.earlier_valid && narrow_hit && wants &&
        !(note.op.tag == watch.earlier.op.tag && note.op.offset == watch.earlier.op.offset) &&
        same_row(note.before, watch.earlier.after)) {
      watch.pairs++;
      const WideOutcome unaged = wide_rule(watch.earlier.before);
      if (took) watch.pairs_taken++;
      if (took && !unaged.takes) {
        watch.turned++;
        watch.cases.push_back(AgeWatch::Case{cycle, watch.generation + 1, "turned"});
        printf("  model: cycle %" PRIu64 ", the earlier load aged the resident from keep %u conf %u to keep %u "
               "conf %u, and the later load took the wide way\n",
               cycle, watch.earlier.before.keep, watch.earlier.before.wide.meta.conf, note.before.keep,
               note.before.wide.meta.conf);
      }
    }
    watch.earlier_valid = narrow_hit && wants && !took;
    if (watch.earlier_valid) watch.earlier = note;

    // Follow the holder of the wide way
    if (took && watch.holder && !own && note.before.wide.meta.valid) age_take(watch, note, *load, cycle);
    if (after_way == wide && (own || took)) {
      if (!own || !watch.holder) {
        watch.generation++;
        watch.holder_releases.push_back(0);
      }
      watch.holder = true;
      watch.holder_load = *load;
      watch.holder_conf = note.after.wide.meta.conf;
      watch.others = 0;
      watch.disturbed = false;
    } else if (wants && watch.holder) {
      watch.others++;
    } else if (own && after_way != wide) {
      watch.holder = false;
    }
  }

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (release.valid && watch.holder && watch.holder_load.is(release)) watch.holder_releases.back()++;
  }
}

void add_wide_age(TestSpec &spec) {
  auto program = std::make_shared<Trace>(make_age_program());
  auto watch = add_watched<AgeWatch>(spec, "", 77, age_watch, [program](const AgeWatch &watch, const Trace &run_trace,
                                                                       const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    const Trace &trace = *program;
    if (run_trace.insts.size() != trace.insts.size()) fail("the run did not follow the generated program");
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));

    // Used values must be right away from a change of kind
    for (uint64_t pc : {kAgeResident, kAgeEarlier, kAgeLater}) {
      LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
      printf("  load %s: %" PRIu64 " committed, %" PRIu64 " used, %" PRIu64 " wrong, %" PRIu64
             " wrong outside a change\n",
             hex(pc).c_str(), whole.committed, whole.used, whole.wrong, whole.wrong_late);
      if (whole.wrong_late > 0) fail("load " + hex(pc) + " used a wrong value away from any change of its values");
    }

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the wide way was not followed");
      return;
    }
    printf("  model: %" PRIu64 " trainings wanted the wide way; %" PRIu64 " pairs in which the earlier lost it and "
           "the later was judged on the aged resident (at least %" PRIu64 "), %" PRIu64 " of them taken by the later, "
           "%" PRIu64 " only because of the ageing (at least %" PRIu64 ")\n",
           watch.wanting, watch.pairs, kAgePairs, watch.pairs_taken, watch.turned, kAgeTurned);
    printf("  model: %" PRIu64 " takeovers of a resident, %" PRIu64 " below full confidence by the fourth training "
           "(at least %" PRIu64 "), %" PRIu64 " at full confidence by the fifth, %" PRIu64
           " after a confidence reset of the resident\n",
           watch.takeovers, watch.fourth, kAgeFourth, watch.fifth, watch.disturbed_takes);
    printf("  model: %" PRIu64 " trainings offered during a sweep, %" PRIu64 " dropped by a full queue\n",
           watch.totals.sweep_losses, watch.totals.dropped);
    for (size_t i = 0; i < watch.problems.size() && i < 10; i++) fail(watch.problems[i]);
    if (watch.problems.size() > 10) fail(std::to_string(watch.problems.size() - 10) + " more wide-way problems");
    if (watch.strays > 0) fail("the model landed operations of loads that the program does not have in its set");
    if (watch.totals.dropped > 0) fail("the training queue dropped trainings, so the rounds did not run as planned");
    if (watch.pairs < kAgePairs) {
      fail("fewer than " + std::to_string(kAgePairs) +
           " pairs in which the earlier narrow entry lost the wide way and the later was judged on the aged resident");
    }
    if (watch.turned < kAgeTurned) {
      fail("fewer than " + std::to_string(kAgeTurned) +
           " pairs in which the later load took the wide way only because the earlier aged the resident");
    }
    if (watch.fourth < kAgeFourth) {
      fail("fewer than " + std::to_string(kAgeFourth) +
           " residents below full confidence were taken by the fourth training of other loads");
    }

    // Each new resident of a counted case must be released, so that the lockstep
    // comparison depends on the training at which it took the way
    uint64_t fewest = ~uint64_t{0};
    for (const AgeWatch::Case &taken : watch.cases) {
      const uint64_t released = watch.holder_releases[taken.generation - 1];
      fewest = std::min(fewest, released);
      if (released < kAgeReleases) {
        fail("the load that took the wide way at cycle " + std::to_string(taken.cycle) + " (" + taken.what +
             ") was released " + std::to_string(released) + " times while it held it, fewer than " +
             std::to_string(kAgeReleases));
      }
    }
    if (!watch.cases.empty()) {
      printf("  model: every new resident of a counted case released at least %" PRIu64 " times (at least %" PRIu64
             ")\n",
             fewest, kAgeReleases);
    }
  });

  // Write the program to a trace file of its own and remove it after the check
  const std::filesystem::path folder =
      std::filesystem::temp_directory_path() / ("sbp_value_wide_age_" + std::to_string(getpid()));
  std::filesystem::create_directories(folder);
  const std::string path = (folder / "value_wide_age.trace").string();
  if (!program->save(path)) printf("ERROR cannot write %s\n", path.c_str());
  spec.programs = {path};
  spec.checks.push_back([folder](const Trace &, const std::vector<PhaseResult> &, const Fail &) {
    std::error_code ignored;
    std::filesystem::remove_all(folder, ignored);
  });
  watch->loads[0] = load_id(kAgeResident);
  watch->loads[1] = load_id(kAgeEarlier);
  watch->loads[2] = load_id(kAgeLater);

  // Commit one load a cycle at most. Three loads a block at full fetch fill
  // the training queue, and a dropped training of the new resident lets the
  // other load take the way before it is ever released.
  spec.core.load_commit_gap = 1;
}

}  // namespace

bool find_value_test(const std::string &name, TestSpec &spec) {
  if (name == "top_value_wide_swap") {
    add_wide_swap(spec);
    return true;
  }
  if (name == "top_value_wide_pair") {
    add_wide_pair(spec);
    return true;
  }
  if (name == "top_value_mark_burst") {
    add_mark_burst(spec);
    return true;
  }
  if (name == "top_value_pause") {
    add_vp_pause(spec);
    return true;
  }
  if (name == "top_value_pick") {
    add_value_pick(spec);
    return true;
  }
  if (name == "top_value_index") {
    add_value_index(spec);
    return true;
  }
  if (name == "top_value_wide_age") {
    add_wide_age(spec);
    return true;
  }
  return false;
}

std::vector<std::string> value_test_names() {
  return {"top_value_wide_swap", "top_value_wide_pair", "top_value_mark_burst", "top_value_pause", "top_value_pick",
          "top_value_index", "top_value_wide_age"};
}

}  // namespace sbp
