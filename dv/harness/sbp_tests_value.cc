// Value predictor tests on the wide way and stale entries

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

// Least blocks with a confident, counted pick in S3 in the cycle after a drop of its set
constexpr uint64_t kStaleMeets = 5;

// Chance of a commit stall per cycle in top_value_mark_burst. Rare stalls vary
// the number of blocks between the committing block and the block in S3, so
// that a block of a set that just dropped a training is in S3 at more than one
// distance from the drop.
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

// A load must be used for at least half of its instances in a range that starts after a warm-up
void check_half_used(const Trace &trace, const CoreStats &core, const std::string &what, uint64_t pc, uint32_t from,
                     uint32_t to, const Fail &fail) {
  if (from >= to) {
    fail(what + ": no instance left after the warm-up");
  } else if (coverage_of(trace, core, what, pc, from, to) < 0.5) {
    fail(what + ": used for less than half of its instances after the warm-up");
  }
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

// Stale entries under a burst of pointer loads

struct BurstWatch {
  bool model = false;
  bool ready = false;
  LoadId quiet;
  bool quiet_confident = false;    // reached full confidence once
  uint64_t quiet_lost = 0;         // cycles in which a confident quiet entry lost its way or its confidence untrained
  uint64_t quiet_checked = 0;
  uint64_t sweeps_seen = 0;
  bool sweep_before = true;        // the sweep after reset is running
  uint64_t dropped = 0;            // dropped trainings
  uint64_t barriers = 0;           // cycles with a drop
  uint64_t marked_late = 0;        // dropped trainings whose set was not stale in every way afterwards
  uint64_t fresh_clears = 0;       // fresh landings that cleared a stale entry
  uint64_t stale_keeps = 0;        // landings from before a barrier that left their entry stale
  uint64_t wrong_clears = 0;       // landings that left a stale bit against the landing rule
  std::vector<ref::VpSetIdx> dropped_sets;  // sets of the drops of the last clock
  uint64_t stale_meets = 0;        // confident, counted picks in S3 of a set dropped a cycle earlier
  uint64_t stale_meets_blocks = 0; // blocks that carried them
  uint64_t eligible_meets = 0;     // of those picks, found eligible
  struct Barred {
    ref::FtqIdx ftq_idx = 0;
    ref::Offset offset = 0;
  };
  std::vector<Barred> barred;      // picks of the meetings that are in S5 now
  uint64_t barred_released = 0;
  uint64_t stale_releases = 0;     // releases of a pick that was stale in S3
};

void burst_watch(BurstWatch &watch, const Trace &trace, const ref::RefTop &top, uint64_t) {
  if (!watch.ready) {
    uint64_t quiet = 0;
    if (!marked(trace, "quiet", quiet)) return;
    watch.quiet = load_id(quiet);
    watch.ready = true;
  }
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  const std::vector<ref::VpStagePick> picks = vp.late_picks();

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

  // Nothing of a pick that was stale in S3 or met a fresh drop leaves on a release lane
  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid) continue;
    for (const ref::VpStagePick &pick : picks) {
      if (pick.stage == 5 && pick.stale && pick.ftq_idx == release.ftq_idx && pick.offset == release.offset) {
        watch.stale_releases++;
      }
    }
    for (const BurstWatch::Barred &pick : watch.barred) {
      if (pick.ftq_idx == release.ftq_idx && pick.offset == release.offset) watch.barred_released++;
    }
  }

  // Picks in S4 were in S3 in the cycle after the drops seen a clock ago
  watch.barred.clear();
  for (const ref::VpStagePick &pick : picks) {
    if (pick.stage != 4 || pick.conf != ref::VpConfMax || !pick.ready) continue;
    if (std::find(watch.dropped_sets.begin(), watch.dropped_sets.end(), pick.set) == watch.dropped_sets.end()) continue;
    watch.stale_meets++;
    if (pick.eligible) watch.eligible_meets++;
    watch.barred.push_back(BurstWatch::Barred{pick.ftq_idx, pick.offset});
  }
  if (!watch.barred.empty()) watch.stale_meets_blocks++;

  // Every way of a dropped training's set is stale after its clock
  watch.dropped_sets.clear();
  for (const ref::VpTrain &train : vp.dropped()) {
    watch.dropped++;
    watch.dropped_sets.push_back(train.set);
    for (unsigned way = 0; way < ref::VpWays; way++) {
      if (!vp.stale(train.set, way)) {
        watch.marked_late++;
        break;
      }
    }
  }
  if (!vp.dropped().empty()) watch.barriers++;

  // A landing leaves its entry stale exactly when it came from before a barrier and found it stale or allocated
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train || note.to_way < 0) continue;
    const bool expected = (note.hit ? note.stale_before : true) && !note.op.fresh;
    if (note.stale_after != expected) watch.wrong_clears++;
    if (note.op.fresh && note.stale_before) watch.fresh_clears++;
    if (!note.op.fresh && note.stale_after) watch.stale_keeps++;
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

    // A stale entry releases nothing, so no wrong value may be used at all
    uint64_t wrong = 0;
    for (uint64_t pc : trace.marks.at("load")) {
      LoadFigures whole = load_figures(trace, core, pc, 0, ~0u);
      wrong += whole.wrong;
    }
    printf("  wrong used values %" PRIu64 ", value mismatches %" PRIu64 " of %" PRIu64 " validated\n", wrong,
           core.validated - core.validated_correct, core.validated);
    if (wrong > 0) fail("a committed load used a wrong value");
    if (core.validated != core.validated_correct) fail("a released value failed validation");

    // The quiet load is predicted at once after the burst, so its entry survived
    const uint32_t before = 149;
    double after = coverage_of(trace, core, "quiet", quiet, before, before + 100);
    if (after < 0.5) fail("the quiet load was used for less than half of its first 100 instances after the burst");
    if (counter_of(run, "train_drop") <= 0) fail("the burst dropped no training");

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the stale entries were not followed");
      return;
    }
    printf("  model: %" PRIu64 " dropped trainings in %" PRIu64 " cycles, %" PRIu64
           " of them left a way of their set clear, %" PRIu64 " fresh landings cleared a stale entry, %" PRIu64
           " landings from before a barrier left theirs stale, %" PRIu64 " landings broke the rule, %" PRIu64
           " sweeps after reset\n",
           watch.dropped, watch.barriers, watch.marked_late, watch.fresh_clears, watch.stale_keeps,
           watch.wrong_clears, watch.sweeps_seen);
    printf("  model: %" PRIu64 " confident, counted picks in S3 of a set dropped a cycle earlier, in %" PRIu64
           " blocks (at least %" PRIu64 "), %" PRIu64 " of them eligible, %" PRIu64 " released; %" PRIu64
           " releases of a stale pick; quiet entry checked in %" PRIu64 " cycles, lost in %" PRIu64 "\n",
           watch.stale_meets, watch.stale_meets_blocks, kStaleMeets, watch.eligible_meets, watch.barred_released,
           watch.stale_releases, watch.quiet_checked, watch.quiet_lost);
    if (watch.dropped == 0) fail("no training was dropped");
    if (watch.marked_late > 0) fail("a dropped training left a way of its set clear");
    if (watch.wrong_clears > 0) fail("a landing set or cleared a stale bit against the landing rule");
    if (watch.fresh_clears == 0) fail("no fresh landing cleared a stale entry");
    if (watch.stale_keeps == 0) fail("no landing from before a barrier left its entry stale");
    if (watch.stale_releases > 0) fail("a pick that was stale in S3 was released");
    if (watch.eligible_meets > 0 || watch.barred_released > 0) {
      fail("a pick in S3 in the cycle after a drop of its set was eligible or released");
    }
    if (watch.sweeps_seen > 0) fail("the value table was swept after reset");
    if (watch.quiet_checked == 0) fail("the quiet entry never reached full confidence");
    if (watch.quiet_lost > 0) fail("the confident quiet entry lost its way or confidence without a training");
    if (watch.stale_meets_blocks < kStaleMeets) {
      fail("fewer than " + std::to_string(kStaleMeets) +
           " blocks had a confident, counted pick in S3 in the cycle after a drop of its set");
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
      check_half_used(trace, core, what, load, from, to, fail);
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

// The value sweep after VP_EN is set again while every clock group is stopped

// Committed loads before each round clears VP_EN
const uint64_t kIdleRounds[] = {1500, 5000, 8500};

// Cycles after the hold starts within which the core must drain and the value predictor's clock stop
constexpr uint64_t kIdleQuietLimit = 2000;

// If the write that sets VP_EN completes in cycle t, VP_SWEEP reads set from cycle t + 3 at the latest
constexpr uint64_t kIdleRiseBy = 3;

// After VP_SWEEP falls, CLK_VP must read clear within this many cycles
constexpr uint64_t kIdleStopLimit = 16;

struct IdleRound {
  size_t start_pos = 0;         // committed instructions when the clearing write was queued
  uint64_t clear_done = 0;      // cycle in which the write that clears VP_EN completed
  uint64_t loads_at_clear = 0;  // committed loads then
  uint64_t loads_at_quiet = 0;  // and when the clock was read stopped
  uint64_t quiet = 0;           // capture cycle of the first STATUS with CLK_VP and every sweep bit clear
  uint32_t quiet_status = 0;
  uint64_t set_done = 0;        // cycle in which the write that sets VP_EN completed
  uint64_t first_late = 0;      // first capture at set_done + kIdleRiseBy or later
  bool first_late_sweep = false;
  uint64_t rise = 0;            // first capture with VP_SWEEP set
  uint64_t fall = 0;            // first capture with it clear again
  uint64_t stopped = 0;         // first capture after the fall with CLK_VP clear
  uint64_t sweep_reads = 0;     // captures with VP_SWEEP set
  uint64_t sweep_gated = 0;     // of those, with CLK_VP clear
  bool model_due = false;       // the model had a resweep due when VP_EN was set
  uint64_t model_sweep = 0;     // cycles of the hold after the quiet read in which the model's sweep ran
  uint64_t model_lookups = 0;   // lookups in the model in those cycles
  size_t resume_pos = 0;        // committed instructions when fetch resumed
};

struct IdleWatch {
  bool model = false;
  uint64_t now = 0;             // the cycle of the last register step
  bool hold = false;
  bool busy = false;            // an APB transfer of the test is in flight
  enum class Step { Wait, Clearing, Draining, Setting, Rising, Falling, Stopping } step = Step::Wait;
  uint64_t next_read = 0;       // first cycle in which the next poll may start
  std::vector<IdleRound> rounds;
  std::vector<std::string> problems;
};

void idle_watch(IdleWatch &watch, const Trace &, const ref::RefTop &top, uint64_t) {
  watch.model = true;
  if (watch.rounds.empty() || !watch.hold) return;
  IdleRound &round = watch.rounds.back();
  const ref::VpIn &in = top.wires().vp_in;
  if (!in.cfg.en_vp) round.model_due = top.vp().resweep_due();
  if (round.quiet == 0) return;
  if (top.vp().sweep_busy()) round.model_sweep++;
  if (in.lookup.valid) round.model_lookups++;
}

// Clear VP_EN, hold fetch until the clock stops, set VP_EN and follow STATUS through the sweep
void idle_step(IdleWatch &watch, uint64_t now, ApbMaster &apb, const CoreStats &core) {
  watch.now = now;
  if (watch.busy || !apb.idle() || now < watch.next_read) return;
  const std::string name = "round " + std::to_string(watch.rounds.size());
  auto status = [&watch](std::function<void(IdleRound &, uint64_t, uint32_t)> seen) {
    watch.busy = true;
    return [&watch, seen](uint32_t data, bool error) {
      watch.busy = false;
      if (error) watch.problems.push_back("STATUS read answered with PSLVERR in cycle " + std::to_string(watch.now));
      seen(watch.rounds.back(), watch.now - 1, data);
    };
  };
  auto give_up = [&watch, &core](const std::string &problem) {
    watch.problems.push_back(problem);
    watch.rounds.back().resume_pos = core.committed;
    watch.hold = false;
    watch.step = IdleWatch::Step::Wait;
  };
  switch (watch.step) {
    case IdleWatch::Step::Wait: {
      size_t index = watch.rounds.size();
      if (index >= std::size(kIdleRounds) || core.committed_loads < kIdleRounds[index]) break;
      watch.rounds.emplace_back();
      watch.rounds.back().start_pos = core.committed;
      apb.write(SBP_CTRL, SBP_CTRL_RESET & ~SBP_CTRL_VP_EN, [&watch, &core](uint32_t, bool error) {
        watch.busy = false;
        if (error) watch.problems.push_back("CTRL write answered with PSLVERR");
        IdleRound &round = watch.rounds.back();
        round.clear_done = watch.now;
        round.loads_at_clear = core.committed_loads;
        watch.hold = true;
        watch.step = IdleWatch::Step::Draining;
      });
      watch.busy = true;
      watch.step = IdleWatch::Step::Clearing;
      printf("  round %zu: clearing VP_EN after %" PRIu64 " loads, then holding fetch\n", index + 1,
             core.committed_loads);
      break;
    }
    case IdleWatch::Step::Draining: {
      IdleRound &round = watch.rounds.back();
      if (now > round.clear_done + kIdleQuietLimit) {
        give_up(name + ": CLK_VP did not read clear within " + std::to_string(kIdleQuietLimit) +
                " cycles of holding fetch");
        break;
      }
      apb.read(SBP_STATUS, status([&watch, &core](IdleRound &round, uint64_t captured, uint32_t data) {
        if ((data & (SBP_STATUS_CLK_VP | SBP_STATUS_SWEEP_MASK)) != 0) return;
        round.quiet = captured;
        round.quiet_status = data;
        round.loads_at_quiet = core.committed_loads;
        watch.step = IdleWatch::Step::Setting;
      }));
      watch.next_read = now + 8;
      break;
    }
    case IdleWatch::Step::Setting:
      apb.write(SBP_CTRL, SBP_CTRL_RESET, [&watch](uint32_t, bool error) {
        watch.busy = false;
        if (error) watch.problems.push_back("CTRL write answered with PSLVERR");
        watch.rounds.back().set_done = watch.now;
        watch.step = IdleWatch::Step::Rising;
      });
      watch.busy = true;
      break;
    case IdleWatch::Step::Rising:
      // Read back to back until a capture at the latest cycle of the rise
      apb.read(SBP_STATUS, status([&watch, &core, name](IdleRound &round, uint64_t captured, uint32_t data) {
        bool sweep = (data & SBP_STATUS_VP_SWEEP) != 0;
        if (sweep) {
          round.sweep_reads++;
          if (!(data & SBP_STATUS_CLK_VP)) round.sweep_gated++;
          if (!round.rise) round.rise = captured;
        }
        if (captured < round.set_done + kIdleRiseBy) return;
        round.first_late = captured;
        round.first_late_sweep = sweep;
        if (sweep) {
          watch.step = IdleWatch::Step::Falling;
        } else {
          watch.problems.push_back(name + ": VP_SWEEP read clear in cycle " + std::to_string(captured) +
                                   ", " + std::to_string(captured - round.set_done) +
                                   " cycles after the write that set VP_EN completed");
          watch.hold = false;
          round.resume_pos = core.committed;
          watch.step = IdleWatch::Step::Wait;
        }
      }));
      break;
    case IdleWatch::Step::Falling: {
      IdleRound &round = watch.rounds.back();
      if (now > round.set_done + kSweepLimit) {
        give_up(name + ": VP_SWEEP still set " + std::to_string(kSweepLimit) +
                " cycles after the write that set VP_EN");
        break;
      }
      apb.read(SBP_STATUS, status([&watch](IdleRound &round, uint64_t captured, uint32_t data) {
        if (data & SBP_STATUS_VP_SWEEP) {
          round.sweep_reads++;
          if (!(data & SBP_STATUS_CLK_VP)) round.sweep_gated++;
          return;
        }
        round.fall = captured;
        watch.step = IdleWatch::Step::Stopping;
      }));
      watch.next_read = now + 8;
      break;
    }
    case IdleWatch::Step::Stopping: {
      IdleRound &round = watch.rounds.back();
      if (now > round.fall + kIdleStopLimit + 2) {
        give_up(name + ": CLK_VP did not read clear within " + std::to_string(kIdleStopLimit) +
                " cycles of the sweep's end");
        break;
      }
      apb.read(SBP_STATUS, status([&watch, &core](IdleRound &round, uint64_t captured, uint32_t data) {
        if (data & SBP_STATUS_CLK_VP) return;
        round.stopped = captured;
        round.resume_pos = core.committed;
        watch.hold = false;
        watch.step = IdleWatch::Step::Wait;
      }));
      break;
    }
    default:
      break;
  }
}

void add_idle_resweep(TestSpec &spec) {
  auto watch = add_watched<IdleWatch>(spec, "stride_one", 80, idle_watch, [](const IdleWatch &watch,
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
    for (const std::string &problem : watch.problems) fail(problem);
    if (watch.rounds.size() != std::size(kIdleRounds)) {
      fail(std::to_string(watch.rounds.size()) + " rounds started, expected " + std::to_string(std::size(kIdleRounds)));
    }
    uint32_t from = kWarmup;
    for (size_t index = 0; index < watch.rounds.size(); index++) {
      const IdleRound &round = watch.rounds[index];
      const std::string name = "round " + std::to_string(index + 1);
      printf("  %s: VP_EN cleared in cycle %" PRIu64 ", %" PRIu64 " loads committed with fetch held, CLK_VP read "
             "clear in cycle %" PRIu64 " (STATUS 0x%08x); VP_EN set in cycle %" PRIu64 ", VP_SWEEP read %s in cycle %"
             PRIu64 ", first set in %" PRIu64 ", clear again in %" PRIu64 ", CLK_VP clear again in %" PRIu64
             "; %" PRIu64 " reads with VP_SWEEP set, %" PRIu64 " of them with CLK_VP clear\n",
             name.c_str(), round.clear_done, round.loads_at_quiet - round.loads_at_clear, round.quiet,
             round.quiet_status, round.set_done, round.first_late_sweep ? "set" : "clear", round.first_late,
             round.rise, round.fall, round.stopped, round.sweep_reads, round.sweep_gated);
      if (round.quiet && round.loads_at_quiet <= round.loads_at_clear) {
        fail(name + ": no load committed after VP_EN was cleared, so no training was discarded");
      }
      if (round.sweep_gated > 0) fail(name + ": STATUS showed VP_SWEEP set with CLK_VP clear");
      if (round.rise && round.fall && round.fall - round.rise < 256 - 8) {
        fail(name + ": VP_SWEEP was set for fewer than the 256 cycles of a sweep");
      }

      // Used before the round and again after its sweep
      const std::string what = index == 0 ? "load before round 1" : "load after round " + std::to_string(index);
      check_half_used(trace, core, what, load, from, instance_at(trace, load, round.start_pos), fail);
      const uint32_t resumed = instance_at(trace, load, round.resume_pos);
      from = resumed == ~0u ? ~0u : resumed + kWarmup;
    }
    if (watch.rounds.size() == std::size(kIdleRounds)) {
      check_half_used(trace, core, "load after round " + std::to_string(watch.rounds.size()), load, from, ~0u, fail);
    }
    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the discards and the sweeps were not followed");
      return;
    }
    for (size_t index = 0; index < watch.rounds.size(); index++) {
      const IdleRound &round = watch.rounds[index];
      const std::string name = "round " + std::to_string(index + 1);
      printf("  model, %s: resweep %s when VP_EN was set, sweep ran in %" PRIu64 " cycles of the hold after the "
             "quiet read, %" PRIu64 " lookups then\n",
             name.c_str(), round.model_due ? "due" : "not due", round.model_sweep, round.model_lookups);
      if (!round.model_due) fail(name + ": the model discarded no training while VP_EN was clear");
      if (round.model_lookups > 0) fail(name + ": a lookup was made while fetch was held after the quiet read");
      if (round.model_sweep < 256) fail(name + ": the model's sweep did not run its 256 cycles while fetch was held");
    }
  });
  spec.apb_step = [watch](uint64_t now, ApbMaster &apb, const CoreStats &core) { idle_step(*watch, now, apb, core); };
  spec.hold_fetch = [watch](uint64_t) { return watch->hold; };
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

// Loads whose trainings are dropped: four that stop running, then a fifth

// A burst is a straight run of windows of two random loads each, which
// fetch predicts at one block a cycle even on its first pass, and which
// falls through into the window of the load that must drop. That window
// starts with two confident stride loads, which take both picks, so that the
// load that must drop is uncounted there and never used. Their used values
// hold commit back until their writebacks, and then a random load and the
// load that must drop commit together, the latter second into a queue that
// has room for one at most. Run k lies at kDropRuns + k * kDropRunSpan, and
// the fifth load's window follows the last run. A run from offset 0x8000
// met predicted jumps of the plain blocks and was fetched at one block in five
// cycles, so the runs start at 0x8400.
constexpr uint64_t kDropBoot = 0x80000000;
constexpr uint64_t kDropRuns = kDropBoot + 0x8400;
constexpr uint64_t kDropRunSpan = 0x800;
constexpr int kDropRunWindows = 32;
constexpr uint64_t kDropPlain = kDropBoot + 0x4000;  // blocks without loads
constexpr int kDropStoppedLoads = 4;

// Bytes of the loads in their windows. The other load of the fifth load's
// window sits at byte 0 and ends its own block with a jump, and the two
// confident loads and a random load come before the fifth.
constexpr uint64_t kDropStride = 12;
constexpr uint64_t kDropLeads = 8;
constexpr uint64_t kDropFifth = 20;

// Plain blocks after each stopped window in the warm-up, which keep the queue from filling
constexpr int kDropWarmGap = 5;

// Passes of each phase, and the plain blocks between the other load and the
// fifth in the tail, which keep the fifth load's next training well behind
// the other's
constexpr int kDropWarm = 250;
constexpr int kDropCalm = 200;
constexpr int kDropTail = 700;
constexpr int kDropBetween = 20;

// Least releases of the fifth load after its next landed training
constexpr uint64_t kDropReleases = 300;

// Print the running figures every this many cycles
constexpr uint64_t kStaleReport = 10000;

// Cycles from a block's transfer to the rename of its loads. A block can be
// transferred in S1, so its release in S5 reaches the tracker ahead of the
// rename only from five cycles on.
constexpr int kStaleRename = 6;

// Append instructions of the generated value programs
struct ProgramWriter {
  Trace trace;
  uint64_t pc = 0;
  std::mt19937_64 rng;

  ProgramWriter(const std::string &name, uint64_t boot, uint64_t seed) : pc(boot), rng(seed) { trace.name = name; }
  void load(uint64_t value) { put_inst(trace, pc, 4, Kind::None, 0, true, value); }
  void plain() { put_inst(trace, pc, 4, Kind::None, 0, false, 0); }

  // Every jump is indirect, because a block leads to other blocks in different phases
  void jump(uint64_t target) {
    put_inst(trace, pc, 4, Kind::Ind, target, false, 0);
    pc = target;
  }
  uint64_t pointer() { return 0x3fc000000000ull | (rng() & 0xfffffff8ull); }

  // A straight run of windows with two random loads each, falling through past its end
  void burst(int windows, std::vector<uint64_t> &loads) {
    for (int window = 0; window < windows; window++) {
      for (int slot = 0; slot < 8; slot++) {
        if (slot % 4 == 0) {
          loads.push_back(pc);
          load(pointer());
        } else {
          plain();
        }
      }
    }
  }
};

struct DropProgram {
  Trace trace;
  std::array<uint64_t, kDropStoppedLoads> stopped{};
  uint64_t other = 0;
  uint64_t fifth = 0;
  std::vector<uint64_t> loads;   // every load of the program
  uint32_t fifth_tail_from = 0;  // first instance of the fifth load after the second burst
};

DropProgram make_drop_program() {
  DropProgram program;
  ProgramWriter w("value_stale_drop", kDropBoot, 78);
  auto run = [](int k) { return kDropRuns + kDropRunSpan * static_cast<uint64_t>(k); };
  auto target = [&](int k) { return run(k) + 0x20 * kDropRunWindows; };
  auto plain = [](int j) { return kDropPlain + 0x20 * static_cast<uint64_t>(j); };
  const uint64_t shared = target(kDropStoppedLoads);
  for (int k = 0; k < kDropStoppedLoads; k++) program.stopped[k] = target(k) + kDropStride;
  program.other = shared;
  program.fifth = shared + kDropFifth;
  program.loads = {program.other, program.fifth};
  for (uint64_t byte = kDropLeads; byte < kDropFifth; byte += 4) program.loads.push_back(shared + byte);
  for (int k = 0; k < kDropStoppedLoads; k++) {
    for (uint64_t byte = 0; byte <= kDropStride; byte += 4) program.loads.push_back(target(k) + byte);
  }
  uint64_t stopped_count[kDropStoppedLoads] = {};
  uint64_t lead_count[kDropStoppedLoads + 1][2] = {};
  uint64_t other_count = 0;
  uint64_t fifth_count = 0;

  // Stride values, all narrow
  auto stopped_value = [&](int k) { return 0x1000 * static_cast<uint64_t>(k + 1) + 8 * stopped_count[k]++; };
  auto lead_value = [&](int k, int lead) {
    return 0x4000 + 0x800 * static_cast<uint64_t>(k) + 0x400 * static_cast<uint64_t>(lead) + 2 * lead_count[k][lead]++;
  };
  auto other_value = [&] { return 0x100 + 4 * other_count++; };
  auto fifth_value = [&] { return static_cast<uint64_t>(-20000 + 6 * static_cast<int64_t>(fifth_count++)); };
  auto plain_block = [&](uint64_t next) {
    w.plain();
    w.jump(next);
  };

  // The shared window: the other load, then the leads, a random load and the fifth load. The
  // second lead is wide, so that the other load, the first lead and the fifth keep the three
  // narrow ways.
  auto shared_pass = [&](uint64_t next) {
    w.load(other_value());
    w.jump(shared + kDropLeads);
    w.load(lead_value(kDropStoppedLoads, 0));
    w.load(0x123400000000ull + lead_value(kDropStoppedLoads, 1));
    w.load(w.pointer());
    w.load(fifth_value());
    w.jump(plain(40));
    for (int j = 40; j < 40 + kDropWarmGap; j++) plain_block(j + 1 < 40 + kDropWarmGap ? plain(j + 1) : next);
  };

  // A stopped window: two leads, a random load and the stride load
  auto stopped_window = [&](int k, uint64_t next) {
    w.load(lead_value(k, 0));
    w.load(lead_value(k, 1));
    w.load(w.pointer());
    w.load(stopped_value(k));
    w.jump(next);
  };

  // Warm every stride load at a slow pace
  w.jump(target(0));
  for (int pass = 0; pass < kDropWarm; pass++) {
    for (int k = 0; k < kDropStoppedLoads; k++) {
      stopped_window(k, plain(10 * k));
      for (int j = 10 * k; j < 10 * k + kDropWarmGap; j++) {
        plain_block(j + 1 < 10 * k + kDropWarmGap ? plain(j + 1) : k + 1 < kDropStoppedLoads ? target(k + 1) : shared);
      }
    }
    shared_pass(pass + 1 < kDropWarm ? target(0) : run(0));
  }

  // First burst: each stopped load drops its last training behind a run
  for (int k = 0; k < kDropStoppedLoads; k++) {
    w.burst(kDropRunWindows, program.loads);
    stopped_window(k, k + 1 < kDropStoppedLoads ? run(k + 1) : shared);
  }

  // Calm: the shared window alone, so that the queue drains
  for (int pass = 0; pass < kDropCalm; pass++) shared_pass(pass + 1 < kDropCalm ? shared : run(kDropStoppedLoads));

  // Second burst, falling into the shared window
  w.burst(kDropRunWindows, program.loads);
  program.fifth_tail_from = static_cast<uint32_t>(fifth_count + 1);
  shared_pass(shared);

  // Tail: the other load, a long run of plain blocks, then the fifth load
  for (int pass = 0; pass < kDropTail; pass++) {
    w.load(other_value());
    w.jump(plain(50));
    for (int j = 50; j < 50 + kDropBetween; j++) plain_block(j + 1 < 50 + kDropBetween ? plain(j + 1) : program.fifth);
    w.load(fifth_value());
    w.jump(plain(40));
    for (int j = 40; j < 40 + kDropWarmGap; j++) {
      plain_block(j + 1 < 40 + kDropWarmGap ? plain(j + 1) : pass + 1 < kDropTail ? shared : plain(50 + kDropBetween));
    }
  }
  w.plain();

  program.trace = std::move(w.trace);
  program.trace.build_static();
  return program;
}

// First cycles of a value flush and of a failed validation, from the core
struct FlushMonitor {
  uint64_t first_flush = 0;
  uint64_t first_mismatch = 0;

  void step(uint64_t cycle, const CoreStats &core) {
    if (!first_flush && core.replays > 0) first_flush = cycle;
    if (!first_mismatch && core.validated != core.validated_correct) first_mismatch = cycle;
  }
};

// No committed load may use a wrong value, and no value flush may be taken
void check_no_wrong(const std::vector<uint64_t> &loads, const Trace &trace, const CoreStats &core,
                    const FlushMonitor &monitor, const Fail &fail) {
  uint64_t wrong = 0;
  for (uint64_t pc : loads) {
    const LoadFigures figures = load_figures(trace, core, pc, 0, ~0u);
    if (figures.wrong > 0) printf("  load %s used %" PRIu64 " wrong values\n", hex(pc).c_str(), figures.wrong);
    wrong += figures.wrong;
  }
  const uint64_t mismatches = core.validated - core.validated_correct;
  printf("  %" PRIu64 " wrong values used by committed loads, %" PRIu64 " value flushes, %" PRIu64
         " failed validations of %" PRIu64 "; first flush at cycle %" PRIu64 ", first failed validation at cycle %" PRIu64
         "\n",
         wrong, core.replays, mismatches, core.validated, monitor.first_flush, monitor.first_mismatch);
  if (wrong > 0) fail(std::to_string(wrong) + " wrong values were used by committed loads");
  if (core.replays > 0) {
    fail(std::to_string(core.replays) + " value flushes were taken, the first at cycle " +
         std::to_string(monitor.first_flush));
  }
  if (mismatches > 0) {
    fail(std::to_string(mismatches) + " released values failed validation, the first at cycle " +
         std::to_string(monitor.first_mismatch));
  }
}


struct DropWatch {
  bool model = false;
  std::array<LoadId, kDropStoppedLoads> stopped;
  LoadId other;
  LoadId fifth;
  std::array<uint64_t, kDropStoppedLoads> stopped_drops{};
  std::array<bool, kDropStoppedLoads> last_dropped{};  // no training of the load accepted since its last drop
  uint64_t fifth_drops = 0;
  uint64_t fifth_drop_cycle = 0;
  int stale_at_fifth = -1;          // stopped loads still stale at the fifth load's first drop
  bool pending = false;             // the fifth load dropped and no fresh training of it landed since
  uint64_t other_between = 0;       // fresh landings of the other load while the fifth was pending
  uint64_t stale_landings = 0;      // landings of the fifth from before the barrier while pending
  uint64_t stale_picks = 0;         // confident, counted picks of the fifth in S3 on its stale entry
  uint64_t stale_eligible = 0;
  uint64_t released_stale = 0;      // releases of a pick of the fifth that was stale in S3
  bool relanded = false;
  uint64_t reland_cycle = 0;
  uint64_t released_before = 0;     // releases before the fifth load's first drop
  uint64_t released_after = 0;      // releases from its fresh landing on
  FlushMonitor monitor;
};

void drop_watch(DropWatch &watch, const Trace &, const ref::RefTop &top, uint64_t cycle) {
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  const std::vector<ref::VpStagePick> picks = vp.late_picks();
  auto is_fifth = [&watch](const ref::VpStagePick &pick) {
    return pick.set == watch.fifth.set && pick.tag == watch.fifth.tag && pick.offset == watch.fifth.offset;
  };

  // Trainings accepted, landed and dropped in the last clock, oldest first
  for (const ref::VpTrain &train : vp.accepted()) {
    for (int k = 0; k < kDropStoppedLoads; k++) {
      if (train.op == ref::VpOp::Train && watch.stopped[k].is(train)) watch.last_dropped[k] = false;
    }
  }
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train || !watch.pending) continue;
    if (watch.other.is(note.op) && note.op.fresh) watch.other_between++;
    if (!watch.fifth.is(note.op)) continue;
    if (!note.op.fresh) {
      watch.stale_landings++;
      continue;
    }
    watch.pending = false;
    watch.relanded = true;
    watch.reland_cycle = cycle;
    printf("  model: the fifth load's first fresh training after its drop landed at cycle %" PRIu64 "\n", cycle - 1);
  }
  for (const ref::VpTrain &train : vp.dropped()) {
    for (int k = 0; k < kDropStoppedLoads; k++) {
      if (!watch.stopped[k].is(train)) continue;
      watch.stopped_drops[k]++;
      watch.last_dropped[k] = true;
      printf("  model: stopped load %d dropped a training in cycle %" PRIu64 "\n", k, cycle - 1);
    }
    if (!watch.fifth.is(train)) continue;
    if (watch.fifth_drops++ == 0) {
      watch.stale_at_fifth = 0;
      for (int k = 0; k < kDropStoppedLoads; k++) {
        const int way = way_of(vp, watch.stopped[k]);
        if (watch.last_dropped[k] && way >= 0 && vp.stale(watch.stopped[k].set, static_cast<unsigned>(way))) {
          watch.stale_at_fifth++;
        }
      }
    }
    watch.fifth_drop_cycle = cycle - 1;
    watch.pending = true;
    watch.relanded = false;
    printf("  model: the fifth load dropped a training in cycle %" PRIu64 "\n", cycle - 1);
  }

  // Picks of the fifth load that met its stale entry in S3
  for (const ref::VpStagePick &pick : picks) {
    if (pick.stage != 4 || !is_fifth(pick) || pick.conf != ref::VpConfMax || !pick.ready || !pick.stale) continue;
    watch.stale_picks++;
    if (pick.eligible) watch.stale_eligible++;
  }

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid || !watch.fifth.is(release)) continue;
    for (const ref::VpStagePick &pick : picks) {
      if (pick.stage == 5 && is_fifth(pick) && pick.ftq_idx == release.ftq_idx && pick.stale) watch.released_stale++;
    }
    if (watch.fifth_drops == 0) watch.released_before++;
    if (watch.relanded) watch.released_after++;
  }
}

void add_stale_drop(TestSpec &spec) {
  auto program = std::make_shared<DropProgram>(make_drop_program());
  auto watch = add_watched<DropWatch>(spec, "", 78, drop_watch, [program](const DropWatch &watch, const Trace &trace,
                                                                         const PhaseResult &run, const Fail &fail) {
    const CoreStats &core = run.core;
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));
    if (counter_of(run, "train_drop") <= 0) fail("no training was dropped");
    check_no_wrong(program->loads, trace, core, watch.monitor, fail);

    // The fifth load is used again after the second burst
    const LoadFigures tail = load_figures(trace, core, program->fifth, program->fifth_tail_from, ~0u);
    printf("  fifth load after the second burst: %" PRIu64 " used of %" PRIu64 " committed (at least %" PRIu64 ")\n",
           tail.used, tail.committed, kDropReleases);
    if (tail.used < kDropReleases) {
      fail("the fifth load was used fewer than " + std::to_string(kDropReleases) + " times after the second burst");
    }

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the drops were not followed");
      return;
    }
    for (int k = 0; k < kDropStoppedLoads; k++) {
      printf("  model: stopped load %d dropped %" PRIu64 " trainings, %s\n", k, watch.stopped_drops[k],
             watch.last_dropped[k] ? "none accepted after its last drop" : "one accepted after its last drop");
    }
    printf("  model: the fifth load dropped %" PRIu64 " trainings, the last in cycle %" PRIu64
           ", with %d stopped loads stale; %" PRIu64 " fresh landings of the other load and %" PRIu64
           " landings of the fifth from before the barrier came before its own fresh landing\n",
           watch.fifth_drops, watch.fifth_drop_cycle, watch.stale_at_fifth, watch.other_between,
           watch.stale_landings);
    printf("  model: %" PRIu64 " confident, counted picks of the fifth load met its stale entry in S3, %" PRIu64
           " eligible; releases of the fifth load: %" PRIu64 " before its drop, %" PRIu64 " of a stale pick, %" PRIu64
           " after its fresh landing (at least %" PRIu64 ")\n",
           watch.stale_picks, watch.stale_eligible, watch.released_before, watch.released_stale,
           watch.released_after, kDropReleases);
    for (int k = 0; k < kDropStoppedLoads; k++) {
      if (watch.stopped_drops[k] == 0 || !watch.last_dropped[k]) {
        fail("stopped load " + std::to_string(k) + " did not end with a dropped training");
      }
    }
    if (watch.fifth_drops == 0) fail("the fifth load dropped no training");
    if (watch.stale_at_fifth != kDropStoppedLoads) fail("not every stopped load was stale at the fifth load's drop");
    if (watch.other_between == 0) fail("no fresh training of the other load landed while the fifth load was stale");
    if (watch.stale_picks == 0) fail("no confident, counted pick of the fifth load met its stale entry in S3");
    if (watch.stale_eligible > 0 || watch.released_stale > 0) fail("the stale fifth load was eligible or released");
    if (!watch.relanded) fail("no fresh training of the fifth load landed after its drop");
    if (watch.released_after < kDropReleases) {
      fail("the fifth load was released fewer than " + std::to_string(kDropReleases) +
           " times after its fresh landing");
    }
  });
  use_program(spec, program->trace, "value_stale_drop");
  for (int k = 0; k < kDropStoppedLoads; k++) watch->stopped[k] = load_id(program->stopped[k]);
  watch->other = load_id(program->other);
  watch->fifth = load_id(program->fifth);

  spec.apb_step = [watch](uint64_t cycle, ApbMaster &, const CoreStats &core) {
    watch->monitor.step(cycle, core);
    if (cycle == 0 || cycle % kStaleReport != 0) return;
    printf("  cycle %" PRIu64 ": %" PRIu64 " loads committed, %" PRIu64 " used, %" PRIu64 " value flushes\n", cycle,
           core.committed_loads, core.used_committed, core.replays);
    fflush(stdout);
  };

  // Hold the core to a steady rhythm, so the bursts fill the queue
  spec.core.commit_stall = 0;
  spec.core.extra_redirect = 0;
  spec.core.resolve_min = spec.core.resolve_max = 3;
  spec.core.pd_min = spec.core.pd_max = 3;
  spec.core.rename_min = spec.core.rename_max = kStaleRename;
  spec.core.wb_max = 1;
}

// A dropped training ahead of a long commit stall

// The burst is a straight run of windows that falls through into the stride
// load's window, laid out as a stopped window of top_value_stale_drop
constexpr uint64_t kStallBoot = 0x80000000;
constexpr uint64_t kStallRun = kStallBoot + 0x8400;
constexpr uint64_t kStallWindow = kStallRun + 0x20 * kDropRunWindows;
constexpr uint64_t kStallStride = kStallWindow + kDropStride;
constexpr uint64_t kStallAnchor = kStallBoot + 0x1800;  // a stride load that holds commit while writebacks stop
constexpr uint64_t kStallPlain = kStallBoot + 0x4000;

// Passes of each phase
constexpr int kStallLeadWarm = 200;
constexpr int kStallWarm = 300;
constexpr int kStallAnchorPasses = 2000;
constexpr int kStallResume = 800;

// Writebacks stop for kStallLength cycles from every multiple of kStallPeriod,
// which holds commit at the anchor load in the middle of its phase (and once
// in the warm-up, from cycle 0)
constexpr uint64_t kStallPeriod = 9000;
constexpr uint64_t kStallLength = 3000;

// Least cycles without a commit, and least releases of the stride load before
// the burst and after its fresh landing
constexpr uint64_t kStallMin = 2000;
constexpr uint64_t kStallBefore = 100;
constexpr uint64_t kStallAfter = 300;

struct StallProgram {
  Trace trace;
  uint64_t stride = 0;
  uint64_t anchor = 0;
  std::vector<uint64_t> loads;
  uint32_t stride_burst_from = 0;   // instance of the stride load in the burst
  uint32_t stride_resume_from = 0;  // first instance after the commit stall phase
};

StallProgram make_stall_program() {
  StallProgram program;
  ProgramWriter w("value_stale_stall", kStallBoot, 79);
  auto plain = [](int j) { return kStallPlain + 0x20 * static_cast<uint64_t>(j); };
  program.stride = kStallStride;
  program.anchor = kStallAnchor;
  program.loads = {program.stride, program.anchor, kStallWindow, kStallWindow + 4, kStallWindow + 8};
  uint64_t stride_count = 0;
  uint64_t anchor_count = 0;
  uint64_t lead_count[2] = {};
  auto stride_value = [&] { return 0x2000 + 12 * stride_count++; };
  auto anchor_value = [&] { return static_cast<uint64_t>(-3000 + 2 * static_cast<int64_t>(anchor_count++)); };
  auto lead_value = [&](int lead) { return 0x6000 + 0x400 * static_cast<uint64_t>(lead) + 2 * lead_count[lead]++; };
  auto plain_block = [&](uint64_t next) {
    w.plain();
    w.jump(next);
  };

  // The whole window, or the stride load alone, then the anchor load at a slow pace
  auto window = [&](uint64_t next) {
    w.load(lead_value(0));
    w.load(lead_value(1));
    w.load(w.pointer());
    w.load(stride_value());
    w.jump(next);
  };
  auto slow_pass = [&](bool whole, uint64_t next) {
    if (whole) {
      window(plain(10));
    } else {
      w.load(stride_value());
      w.jump(plain(10));
    }
    for (int j = 10; j < 10 + kDropWarmGap; j++) plain_block(j + 1 < 10 + kDropWarmGap ? plain(j + 1) : kStallAnchor);
    w.load(anchor_value());
    w.jump(plain(1));
    plain_block(next);
  };

  // Warm the leads with the whole window, then the stride load alone, where it is counted
  w.jump(kStallWindow);
  for (int pass = 0; pass < kStallLeadWarm; pass++) slow_pass(true, pass + 1 < kStallLeadWarm ? kStallWindow : kStallStride);
  for (int pass = 0; pass < kStallWarm; pass++) slow_pass(false, pass + 1 < kStallWarm ? kStallStride : kStallRun);

  // Burst, ending with the whole window
  w.burst(kDropRunWindows, program.loads);
  program.stride_burst_from = static_cast<uint32_t>(stride_count);
  window(plain(0));
  plain_block(kStallAnchor);

  // The anchor load alone, while writebacks stop in the middle of the phase
  for (int pass = 0; pass < kStallAnchorPasses; pass++) {
    w.load(anchor_value());
    w.jump(plain(2));
    for (int j = 2; j < 6; j++) {
      plain_block(j + 1 < 6 ? plain(j + 1) : pass + 1 < kStallAnchorPasses ? kStallAnchor : kStallStride);
    }
  }

  // Both stride loads again
  program.stride_resume_from = static_cast<uint32_t>(stride_count);
  for (int pass = 0; pass < kStallResume; pass++) slow_pass(false, pass + 1 < kStallResume ? kStallStride : plain(6));
  w.plain();

  program.trace = std::move(w.trace);
  program.trace.build_static();
  return program;
}

struct StallWatch {
  bool model = false;
  LoadId stride;
  uint64_t drops = 0;
  bool last_dropped = false;      // no training of the stride load accepted since its last drop
  bool stale = false;             // its entry is stale now
  uint64_t quiet_from = 0;        // first cycle of the current run without a commit lane
  bool quiet_stale = false;       // the entry was stale when that run began
  uint64_t longest = 0;           // longest run without a commit lane, and its end
  uint64_t longest_end = 0;
  bool longest_stale = false;     // the entry was stale from its start to its end
  bool after_stall = false;       // a run of at least kStallMin has ended with the entry stale
  uint64_t timer_picks = 0;       // confident, counted picks of the stale entry in S3 after that run
  uint64_t timer_eligible = 0;
  uint64_t released_stale = 0;
  uint64_t fresh_cycle = 0;       // first fresh landing of the stride load after the stall
  uint64_t released_before = 0;   // before its first drop
  uint64_t released_after = 0;    // after that fresh landing
  FlushMonitor monitor;
  uint64_t last_commit = 0;       // the core's committed count and the cycle it last rose
  uint64_t last_commit_cycle = 0;
  uint64_t core_longest = 0;      // longest run of cycles without a committed instruction
};

void stall_watch(StallWatch &watch, const Trace &, const ref::RefTop &top, uint64_t cycle) {
  watch.model = true;
  const ref::RefVp &vp = top.vp();
  for (const ref::VpTrain &train : vp.accepted()) {
    if (train.op == ref::VpOp::Train && watch.stride.is(train)) watch.last_dropped = false;
  }
  for (const ref::VpLanded &note : vp.landed()) {
    if (note.op.op != ref::VpOp::Train || !watch.stride.is(note.op) || !note.op.fresh) continue;
    if (watch.after_stall && !watch.fresh_cycle) {
      watch.fresh_cycle = cycle;
      printf("  model: the stride load's first fresh training after the stall landed at cycle %" PRIu64 "\n", cycle);
    }
  }
  for (const ref::VpTrain &train : vp.dropped()) {
    if (!watch.stride.is(train)) continue;
    watch.drops++;
    watch.last_dropped = true;
  }
  const int way = way_of(vp, watch.stride);
  watch.stale = way >= 0 && vp.stale(watch.stride.set, static_cast<unsigned>(way));

  // Runs of cycles without a commit lane
  bool commit = false;
  for (const ref::CommitLane &lane : top.wires().vp_in.commit) commit = commit || lane.valid;
  if (!commit && !watch.quiet_from) {
    watch.quiet_from = cycle;
    watch.quiet_stale = watch.stale && watch.last_dropped;
  }
  if (commit && watch.quiet_from) {
    const uint64_t length = cycle - watch.quiet_from;
    if (length > watch.longest) {
      watch.longest = length;
      watch.longest_end = cycle;
      watch.longest_stale = watch.quiet_stale && watch.stale;
    }
    if (length >= kStallMin && watch.quiet_stale && watch.stale && !watch.after_stall) {
      watch.after_stall = true;
      printf("  model: no commit from cycle %" PRIu64 " to %" PRIu64 " with the stride load stale\n",
             watch.quiet_from, cycle - 1);
    }
    watch.quiet_from = 0;
  }

  // Picks that a timer would have freed
  for (const ref::VpStagePick &pick : vp.late_picks()) {
    if (!watch.after_stall || watch.fresh_cycle || pick.stage != 4 || pick.set != watch.stride.set ||
        pick.tag != watch.stride.tag || pick.offset != watch.stride.offset || pick.conf != ref::VpConfMax ||
        !pick.ready || !pick.stale) {
      continue;
    }
    watch.timer_picks++;
    if (pick.eligible) watch.timer_eligible++;
  }

  for (const ref::VpRelease &release : top.wires().vp.release) {
    if (!release.valid || !watch.stride.is(release)) continue;
    if (watch.drops == 0) {
      watch.released_before++;
    } else if (watch.fresh_cycle) {
      watch.released_after++;
    } else if (watch.stale) {
      watch.released_stale++;
    }
  }
}

void add_stale_stall(TestSpec &spec) {
  auto program = std::make_shared<StallProgram>(make_stall_program());
  auto watch = add_watched<StallWatch>(spec, "", 79, stall_watch, [program](const StallWatch &watch,
                                                                           const Trace &trace,
                                                                           const PhaseResult &run,
                                                                           const Fail &fail) {
    const CoreStats &core = run.core;
    printf("  TRAIN_DROP %.0f\n", counter_of(run, "train_drop"));
    if (counter_of(run, "train_drop") <= 0) fail("no training was dropped");
    check_no_wrong(program->loads, trace, core, watch.monitor, fail);
    printf("  longest run without a committed instruction: %" PRIu64 " cycles (at least %" PRIu64 ")\n",
           watch.core_longest, kStallMin);
    if (watch.core_longest < kStallMin) fail("commit never stalled for " + std::to_string(kStallMin) + " cycles");

    // Released before the burst and after the stall
    const LoadFigures before = load_figures(trace, core, program->stride, 0, program->stride_burst_from);
    const LoadFigures after = load_figures(trace, core, program->stride, program->stride_resume_from, ~0u);
    printf("  stride load: %" PRIu64 " used of %" PRIu64 " before the burst (at least %" PRIu64 "), %" PRIu64
           " used of %" PRIu64 " after the stall (at least %" PRIu64 ")\n",
           before.used, before.committed, kStallBefore, after.used, after.committed, kStallAfter);
    if (before.used < kStallBefore) fail("the stride load was used too rarely before the burst");
    if (after.used < kStallAfter) fail("the stride load was used too rarely after the stall");

    if (!watch.model) {
      fail("the reference model did not run (+no_ref), so the stale entry was not followed");
      return;
    }
    printf("  model: %" PRIu64 " dropped trainings of the stride load, %s; longest run without a commit lane %" PRIu64
           " cycles, ending at cycle %" PRIu64 ", %s\n",
           watch.drops, watch.last_dropped ? "none accepted after the last" : "one accepted after the last",
           watch.longest, watch.longest_end, watch.longest_stale ? "stale throughout" : "not stale throughout");
    printf("  model: %" PRIu64 " confident, counted picks of the stale entry in S3 after the stall, %" PRIu64
           " eligible; releases %" PRIu64 " before the first drop, %" PRIu64 " while stale, %" PRIu64
           " after the fresh landing at cycle %" PRIu64 "\n",
           watch.timer_picks, watch.timer_eligible, watch.released_before, watch.released_stale,
           watch.released_after, watch.fresh_cycle);
    if (watch.drops == 0) fail("the stride load dropped no training");
    if (!watch.after_stall) fail("no commit stall of " + std::to_string(kStallMin) + " cycles met the stale entry");
    if (watch.timer_picks == 0) fail("no confident, counted pick met the stale entry after the stall");
    if (watch.timer_eligible > 0 || watch.released_stale > 0) fail("the stale entry was eligible or released");
    if (watch.released_before < kStallBefore) fail("the stride load was released too rarely before its drop");
    if (watch.released_after < kStallAfter) fail("the stride load was released too rarely after its fresh landing");
  });
  use_program(spec, program->trace, "value_stale_stall");
  watch->stride = load_id(program->stride);

  spec.apb_step = [watch](uint64_t cycle, ApbMaster &, const CoreStats &core) {
    watch->monitor.step(cycle, core);
    if (core.committed != watch->last_commit) {
      watch->last_commit = core.committed;
      watch->last_commit_cycle = cycle;
    }
    watch->core_longest = std::max(watch->core_longest, cycle - watch->last_commit_cycle);
    if (cycle == 0 || cycle % kStaleReport != 0) return;
    printf("  cycle %" PRIu64 ": %" PRIu64 " loads committed, %" PRIu64 " used, %" PRIu64 " value flushes\n", cycle,
           core.committed_loads, core.used_committed, core.replays);
    fflush(stdout);
  };

  // Hold the core to a steady rhythm, and stop writebacks for the stall
  spec.core.commit_stall = 0;
  spec.core.extra_redirect = 0;
  spec.core.resolve_min = spec.core.resolve_max = 3;
  spec.core.pd_min = spec.core.pd_max = 3;
  spec.core.rename_min = spec.core.rename_max = kStaleRename;
  spec.core.wb_max = 1;
  spec.core.wb_stall_period = kStallPeriod;
  spec.core.wb_stall_length = kStallLength;
  spec.core.watchdog = 2 * kStallLength + 2000;
  spec.max_cycles = 1000000;
}

}  // namespace

// Write a generated program to a trace file of its own and remove it after the check
void use_program(TestSpec &spec, const Trace &trace, const std::string &name) {
  const std::filesystem::path folder =
      std::filesystem::temp_directory_path() / ("sbp_" + name + "_" + std::to_string(getpid()));
  std::filesystem::create_directories(folder);
  const std::string path = (folder / (name + ".trace")).string();
  if (!trace.save(path)) printf("ERROR cannot write %s\n", path.c_str());
  spec.programs = {path};
  spec.checks.push_back([folder](const Trace &, const std::vector<PhaseResult> &, const Fail &) {
    std::error_code ignored;
    std::filesystem::remove_all(folder, ignored);
  });
}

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
  if (name == "top_value_idle_resweep") {
    add_idle_resweep(spec);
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
  if (name == "top_value_stale_drop") {
    add_stale_drop(spec);
    return true;
  }
  if (name == "top_value_stale_stall") {
    add_stale_stall(spec);
    return true;
  }
  return false;
}

std::vector<std::string> value_test_names() {
  return {"top_value_wide_swap", "top_value_wide_pair", "top_value_mark_burst", "top_value_pause", "top_value_pick",
          "top_value_index", "top_value_wide_age", "top_value_stale_drop", "top_value_stale_stall",
          "top_value_idle_resweep"};
}

}  // namespace sbp
