// Top-level test list

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <iterator>
#include <memory>
#include <random>

#include "ref_top.h"
#include "sbp_apb.h"
#include "sbp_bench.h"
#include "sbp_regs.h"

namespace sbp {

namespace {

// A wrong value is forgiven this many instances after a change of the load's
// pattern: 48 blocks in the FTQ and 16 operations in the training queue can
// still carry instances predicted before the change was trained
constexpr uint32_t kSettle = 64;

// Instances before a check starts: enough for the confidence rule to reach 7
// (43 correct trainings on average) with every in-flight instance counted
constexpr uint32_t kValueWarmup = 500;

}  // namespace

BranchFigures branch_figures(const Trace &trace, const CoreStats &core, const std::string &role, uint32_t warmup) {
  BranchFigures figures;
  auto found = trace.marks.find(role);
  if (found == trace.marks.end()) return figures;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> outcomes;  // taken and total per PC
  for (const Inst &inst : trace.insts) {
    auto &entry = outcomes[inst.pc];
    entry.first += inst.taken ? 1 : 0;
    entry.second++;
  }
  for (size_t pos = 0; pos < trace.insts.size() && pos < core.misses_at.size(); pos++) {
    const Inst &inst = trace.insts[pos];
    if (std::find(found->second.begin(), found->second.end(), inst.pc) == found->second.end()) continue;
    if (trace.instance[pos] < warmup) continue;
    figures.instances++;
    figures.misses += core.misses_at[pos] > 0 ? 1 : 0;
    figures.redirects += core.misses_at[pos];
    figures.wrong_targets += core.cond_target_misses_at[pos] > 0 ? 1 : 0;
    bool mostly_taken = 2 * outcomes[inst.pc].first > outcomes[inst.pc].second;
    figures.minority += inst.taken != mostly_taken ? 1 : 0;
  }
  return figures;
}

LoadFigures load_figures(const Trace &trace, const CoreStats &core, uint64_t pc, uint32_t from, uint32_t to) {
  LoadFigures figures;
  std::vector<uint64_t> breaks;
  auto found = trace.value_breaks.find(pc);
  if (found != trace.value_breaks.end()) breaks = found->second;
  for (size_t pos = 0; pos < trace.insts.size() && pos < core.value_use.size(); pos++) {
    if (trace.insts[pos].pc != pc) continue;
    uint32_t instance = trace.instance[pos];
    if (instance < from || instance >= to) continue;
    figures.committed++;
    if (core.value_use[pos] == kValueUnused) continue;
    figures.used++;
    if (core.value_use[pos] != kValueWrong) continue;
    figures.wrong++;
    bool settling = false;
    for (uint64_t at : breaks) settling = settling || (instance >= at && instance < at + kSettle);
    if (!settling) figures.wrong_late++;
  }
  return figures;
}

namespace {

// Returns of the committed path against the return stack of the specification
struct ReturnFigures {
  uint64_t predictable = 0;
  uint64_t predictable_misses = 0;
  uint64_t other = 0;
  uint64_t other_misses = 0;
  uint64_t empty_pops = 0;
  uint64_t full_pushes = 0;
};

ReturnFigures return_figures(const Trace &trace, const CoreStats &core) {
  ReturnFigures figures;
  uint64_t stack[32] = {};
  int top = 0;
  int depth = 0;
  size_t next_reset = 0;
  for (size_t pos = 0; pos < trace.insts.size() && pos < core.misses_at.size(); pos++) {
    if (next_reset < core.reset_points.size() && core.reset_points[next_reset] == pos) {
      next_reset++;
      top = 0;
      depth = 0;
    }
    const Inst &inst = trace.insts[pos];
    if (inst.kind == Kind::Ret) {
      bool known = depth > 0 && stack[top] == inst.target;
      (known ? figures.predictable : figures.other)++;
      (known ? figures.predictable_misses : figures.other_misses) += core.misses_at[pos];
      if (depth > 0) {
        top = (top + 31) % 32;
        depth--;
      } else {
        figures.empty_pops++;
      }
    } else if (inst.kind == Kind::Call || inst.kind == Kind::ICall) {
      if (depth == 32) figures.full_pushes++;
      top = (top + 1) % 32;
      stack[top] = inst.pc + static_cast<uint64_t>(inst.size);
      depth = std::min(depth + 1, 32);
    }
  }
  return figures;
}

std::string percent(double part, double whole) {
  char text[32];
  snprintf(text, sizeof(text), "%.2f%%", whole > 0 ? 100.0 * part / whole : 0.0);
  return text;
}

// Coverage and late wrong values of every marked load over instance ranges
Check value_check(std::vector<std::pair<uint32_t, uint32_t>> ranges, double least_coverage) {
  return [ranges, least_coverage](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
    auto found = trace.marks.find("load");
    if (found == trace.marks.end()) {
      fail("no marked load");
      return;
    }
    printf("  TRAIN_DROP %.0f, UPDATE_DROP %.0f\n", counter_of(runs[0], "train_drop"), counter_of(runs[0], "update_drop"));
    for (uint64_t pc : found->second) {
      LoadFigures whole = load_figures(trace, runs[0].core, pc, 0, ~0u);
      printf("  load %s: %" PRIu64 " committed, %" PRIu64 " used, %" PRIu64 " wrong, %" PRIu64
             " wrong outside a change\n",
             hex(pc).c_str(), whole.committed, whole.used, whole.wrong, whole.wrong_late);
      if (whole.wrong_late > 0) fail("load " + hex(pc) + " used a wrong value away from any change of its pattern");
      for (const auto &[from, to] : ranges) {
        LoadFigures part = load_figures(trace, runs[0].core, pc, from, to);
        printf("  load %s instances %u to %u: coverage %s of %" PRIu64 " (at least %.0f%%)\n", hex(pc).c_str(), from,
               to, percent(static_cast<double>(part.used), static_cast<double>(part.committed)).c_str(),
               part.committed, 100 * least_coverage);
        if (part.committed == 0 || part.coverage() < least_coverage) {
          fail("load " + hex(pc) + " coverage below the floor in instances " + std::to_string(from) + " to " +
               std::to_string(to));
        }
      }
    }
  };
}

// Conditional mispredictions gated against ungated, by the 1% limit
Check gating_check() {
  return [](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
    if (runs.size() != 2) {
      fail("the gating comparison needs a gated and an ungated run");
      return;
    }
    double on = runs[0].stats.at("mispredict_cond");
    double off = runs[1].stats.at("mispredict_cond");
    double inst_on = runs[0].stats.at("committed");
    double inst_off = runs[1].stats.at("committed");
    double rate_on = inst_on > 0 ? on / inst_on : 0;
    double rate_off = inst_off > 0 ? off / inst_off : 0;
    printf("  conditional mispredictions: %.0f gated, %.0f ungated, per 1000 instructions %.3f and %.3f "
           "(limit 1%% higher)\n",
           on, off, 1000 * rate_on, 1000 * rate_off);
    BranchFigures marked_on = branch_figures(trace, runs[0].core, "branch", 0);
    BranchFigures marked_off = branch_figures(trace, runs[1].core, "branch", 0);
    printf("  of which at the marked branches: %" PRIu64 " gated and %" PRIu64 " ungated instances with a wrong "
           "direction, %" PRIu64 " and %" PRIu64 " with a wrong target\n",
           marked_on.misses, marked_off.misses, marked_on.wrong_targets, marked_off.wrong_targets);
    if (rate_on > rate_off * 1.01) fail("gating raises conditional mispredictions by more than 1%");
    printf("  SRAM reads: %.0f gated, %.0f ungated (reported only)\n", counter_of(runs[0], "sram_rd_total"),
           counter_of(runs[1], "sram_rd_total"));
  };
}

// The victim of program tage_useful at the ports and in the reference model
Check tage_useful_check() {
  return [](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
    auto victim = trace.marks.find("victim");
    auto holders = trace.marks.find("holder");
    if (victim == trace.marks.end() || holders == trace.marks.end()) {
      fail("the program marks no victim or holder");
      return;
    }
    const CoreStats &core = runs[0].core;

    // The holders stop where the victim starts to run alone
    size_t release = 0;
    for (size_t pos = 0; pos < trace.insts.size(); pos++) {
      const std::vector<uint64_t> &pcs = holders->second;
      if (std::find(pcs.begin(), pcs.end(), trace.insts[pos].pc) != pcs.end()) release = pos + 1;
    }
    std::vector<size_t> contended;
    std::vector<size_t> alone;
    for (size_t pos = 0; pos < trace.insts.size() && pos < core.misses_at.size(); pos++) {
      if (trace.insts[pos].pc != victim->second.front()) continue;
      (pos < release ? contended : alone).push_back(pos);
    }
    auto missed = [&core](const std::vector<size_t> &positions, size_t from) {
      uint64_t count = 0;
      for (size_t k = from; k < positions.size(); k++) count += core.misses_at[positions[k]] > 0 ? 1 : 0;
      return count;
    };
    uint64_t contended_misses = missed(contended, 0);
    size_t tail_from = alone.size() > 100 ? alone.size() - 100 : 0;
    uint64_t tail_misses = missed(alone, tail_from);
    printf("  victim at the ports: %" PRIu64 " of %zu instances mispredicted while the holders run (at least 3 in 4), "
           "%" PRIu64 " of %zu alone, %" PRIu64 " of the last %zu (limit 0)\n",
           contended_misses, contended.size(), missed(alone, 0), alone.size(), tail_misses, alone.size() - tail_from);
    if (contended.empty() || alone.size() < 100) fail("the victim ran too few times");
    if (contended_misses * 4 < contended.size() * 3) fail("the victim was predicted while every candidate should be held");
    if (tail_misses > 0) fail("the victim is still mispredicted after its allocation should have succeeded");

    const TageWatch &tage = runs[0].tage;
    if (!tage.model) {
      fail("the reference model did not run (+no_ref), so the allocations were not followed");
      return;
    }
    printf("  victim in the model: %" PRIu64 " allocation requests, %" PRIu64 " with every candidate row full of "
           "useful entries of other tags (at least 100), %" PRIu64 " single-step decays in those rows (at least 50)\n",
           tage.victim_requests, tage.victim_full, tage.decays);
    printf("  update engine: %" PRIu64 " failed allocations, %" PRIu64 " ageing passes, the first at cycle %" PRIu64
           "; victim entry at cycle %" PRIu64 ", %" PRIu64 " later victim hits in a candidate table\n",
           tage.failed_allocs, tage.ageing_starts, tage.ageing_cycle, tage.victim_entry_cycle, tage.victim_hits_after);
    if (tage.victim_full < 100) fail("too few victim allocations met candidate rows full of useful entries");
    if (tage.decays < 50) fail("too few useful counters of the candidates decayed");
    if (tage.ageing_starts == 0) fail("the failed allocations did not start an ageing pass");
    if (tage.victim_entry_cycle == 0 || tage.victim_hits_after == 0) {
      fail("no victim allocation succeeded after the ageing pass started");
    }
  };
}

// Release cycles of the reference model by FTQ index and offset
struct ReleaseWatch {
  bool model = false;
  std::map<std::pair<int, int>, std::vector<uint64_t>> cycles;
};

// Loads renamed before their release and again after it. A request in the
// release cycle counts as before, because the prediction is held only from
// the next cycle.
Check early_rename_check(std::shared_ptr<const ReleaseWatch> watch) {
  return [watch](const Trace &, const std::vector<PhaseResult> &runs, const Fail &fail) {
    if (!watch->model) {
      fail("the reference model did not run (+no_ref), so the releases were not followed");
      return;
    }
    uint64_t around = 0;
    uint64_t differed = 0;
    uint64_t unexplained = 0;
    const std::vector<EarlyRename> &loads = runs[0].core.early_renames;
    for (const EarlyRename &load : loads) {
      bool released = false;
      auto found = watch->cycles.find({load.idx, load.offset});
      if (found != watch->cycles.end()) {
        auto next = std::lower_bound(found->second.begin(), found->second.end(), load.early_cycle);
        released = next != found->second.end() && *next < load.late_cycle;
      }
      bool changed = load.early.hit != load.late.hit ||
                     (load.late.hit && (load.early.value != load.late.value || load.early.tag != load.late.tag));
      if (released) {
        around++;
        differed += changed ? 1 : 0;
      } else if (changed) {
        unexplained++;
      }
    }
    printf("  %zu loads renamed early and again later: %" PRIu64 " renamed before and after their release, %" PRIu64
           " of them answered differently, %" PRIu64 " answered differently with no release between\n",
           loads.size(), around, differed, unexplained);
    if (around == 0) fail("no load was renamed both before and after its release");
    if (differed == 0) fail("no load renamed before and after its release was answered differently");
    if (unexplained > 0) fail("a rename answer changed with no release of the load between the two requests");
  };
}

// Blocks of the reference model predicted taken to the address of their own CFI
struct SelfTargetWatch {
  bool model = false;
  uint64_t s1_blocks = 0;
  uint64_t s3_blocks = 0;
  uint64_t s3_returns = 0;
  uint64_t s3_returns_taken = 0;
};

void watch_self_targets(SelfTargetWatch &watch, const ref::RefTop &top, uint64_t cycle) {
  const ref::TopWires &wires = top.wires();
  if (wires.in_reset) return;
  watch.model = true;
  auto aims_at_itself = [&](const char *stage, ref::Va start_pc, const ref::BlockPred &pred) {
    ref::Va branch = (start_pc & ~ref::Va{31}) + 2 * ref::Va{pred.cfi_off};
    if (!pred.taken || pred.target != branch) return false;
    if (watch.s1_blocks + watch.s3_blocks < 3) {
      printf("  cycle %" PRIu64 ": %s predicts the block at %s taken to its own CFI at %s\n", cycle, stage,
             hex(start_pc).c_str(), hex(branch).c_str());
    }
    return true;
  };

  // Count S1 blocks that enter the FTQ
  const ref::PipeOut &pipe = wires.pipe;
  if (pipe.ftq_alloc_valid && !wires.redirect.redirect_valid && !pipe.ftq_s3_override) {
    if (aims_at_itself("S1", pipe.ftq_alloc.start_pc, pipe.ftq_alloc.pred)) watch.s1_blocks++;
  }

  // Count S3 final predictions and the returns among their slots
  if (pipe.ftq_s3_valid) {
    const ref::FtqS3Write &write = pipe.ftq_s3_write;
    if (aims_at_itself("S3", top.ftq().entry_start(write.ftq_idx), write.pred)) watch.s3_blocks++;
    for (const ref::SlotPred &slot : write.slot) {
      if (!slot.valid || slot.kind != Kind::Ret) continue;
      watch.s3_returns++;
      if (slot.taken) watch.s3_returns_taken++;
    }
  }
}

Check self_target_check(std::shared_ptr<const SelfTargetWatch> watch) {
  return [watch](const Trace &, const std::vector<PhaseResult> &, const Fail &fail) {
    if (!watch->model) {
      fail("the reference model did not run (+no_ref), so the predictions were not followed");
      return;
    }
    printf("  returns in S3 final predictions: %" PRIu64 " (at least 1000), %" PRIu64 " of them predicted taken\n",
           watch->s3_returns, watch->s3_returns_taken);
    printf("  blocks predicted taken to their own CFI: %" PRIu64 " in S1, %" PRIu64 " in S3 (limit 0)\n",
           watch->s1_blocks, watch->s3_blocks);
    if (watch->s3_returns < 1000) fail("too few returns reached S3");
    if (watch->s1_blocks + watch->s3_blocks > 0) fail("a block was predicted taken to its own CFI's address");
  };
}

// Window W holds X at its start and Y at offset 8. X ends with an
// always-taken conditional branch to F, which lies outside the 1 MiB region
// of W, so the micro-BTB drops X as soon as S3 predicts it taken. F is 2 KiB
// further on, so that its window hint entry is not the one of W.
constexpr uint64_t kHintWindow = 0x80010400;
constexpr uint64_t kHintFar = kHintWindow + 0x200800;

// Near jumps lead from Y back to X, one window each. The last one sits in
// the window after W, where a lookup of X that is predicted not taken goes.
// With 45 of them a queue of 47 blocks fills on the chain, both when fetch is
// held from F and when it is held from the first chain block.
constexpr unsigned kHintChain = 45;
constexpr uint32_t kHintIterations = 600;

// Sweeps planned of each ending, the least that must be measured, and the
// attempts allowed in one run
constexpr int kHintPlanned = 3;
constexpr int kHintLeast = 2;
constexpr int kHintAttempts = 16;

// A sweep is busy for 256 cycles from the second cycle after its CMD write
// completes, and fetch stays held for 40 cycles after it ends
constexpr uint64_t kSweepCycles = 256;
constexpr uint64_t kHintRelease = 40;

// Clean loop iterations and cycles after a release before the next sweep
constexpr int kHintClean = 5;
constexpr uint64_t kHintSettle = 300;

// The first lookup of X after a release must come within this many cycles
constexpr uint64_t kHintMeasureLimit = 600;

// Kind hints of W in the BTB, has_cond and has_far in the order of pack_hints
constexpr uint8_t kHintsOfW = 0xA;

// Counters read before the release and from the cycle after the first lookup
// of X. Only the first two are judged. They are captured one and three cycles
// after that lookup, and a second lookup of X two cycles after the first still
// reads the hints that the first one read.
const char *const kHintCounters[] = {"sram_rd_bim", "sram_rd_ittage", "sram_rd_vp",
                                     "sram_rd_btb", "sram_rd_tage",   "lookup"};
const int64_t kHintRule[] = {1, 0};

uint32_t counter_address(const char *name) {
  static const RegMap regs = register_map();
  return regs.counter_addr(name);
}

struct HintProgram {
  Trace trace;
  uint64_t x = kHintWindow;
  uint64_t y = kHintWindow + 16;
  uint64_t f = kHintFar;
  std::vector<uint64_t> chain;
};

HintProgram make_hint_program() {
  HintProgram program;
  Trace &trace = program.trace;
  trace.name = "btb_sweep_hints";
  for (unsigned n = 1; n < kHintChain; n++) program.chain.push_back(kHintWindow + 32 * (n + 1));
  program.chain.push_back(kHintWindow + 32);

  auto put = [&trace](uint64_t pc, Kind kind, uint64_t target) {
    Inst inst;
    inst.pc = pc;
    inst.size = 4;
    inst.kind = kind;
    inst.taken = target != 0;
    inst.target = target;
    trace.insts.push_back(inst);
  };
  for (uint32_t i = 0; i < kHintIterations; i++) {
    put(program.x, Kind::None, 0);
    put(program.x + 4, Kind::Cond, program.f);
    put(program.f, Kind::Jump, program.y);
    put(program.y, Kind::None, 0);
    put(program.y + 4, Kind::Jump, program.chain.front());
    for (size_t n = 0; n < program.chain.size(); n++) {
      put(program.chain[n], Kind::Jump, n + 1 < program.chain.size() ? program.chain[n + 1] : program.x);
    }
  }
  trace.build_static();
  return program;
}

enum class HintStep { Boot, Warm, Armed, Sweep, Measure, Done };
enum class HintEnd { None, MicroHit, MicroMiss };

const char *hint_end_name(HintEnd end) {
  switch (end) {
    case HintEnd::MicroHit: return "a micro-BTB hit";
    case HintEnd::MicroMiss: return "a micro-BTB miss";
    default: return "no block of W";
  }
}

// One sweep, from its CMD write to the first lookup of X after the release
struct HintSweep {
  bool planned_hit = false;
  uint64_t written = 0;
  uint64_t release = 0;
  uint64_t busy_first = 0;
  uint64_t busy_last = 0;
  uint64_t answers_read = 0;  // S3 BTB answers with hit or read set while the sweep runs
  int blocks = 0;             // blocks of W that went from S3 while the sweep ran
  HintEnd end = HintEnd::None;
  const char *last = "none";
  uint64_t last_cycle = 0;
  uint64_t late_blocks = 0;   // blocks of W in S3 after the sweep, before the lookup of X
  uint64_t writes = 0;        // window hint writes of W from the sweep start to the lookup of X
  uint8_t kept = 0;           // hints of W that X read before the sweep
  bool x_seen = false;
  uint64_t x_cycle = 0;
  bool x_hit = false;
  uint8_t x_hints = 0;
  uint64_t sent = 0;          // redirects the core had sent at the release
  bool quiet = true;          // none sent before the judged counters were captured
  std::vector<std::pair<uint64_t, uint32_t>> status;  // capture cycle and value
  std::map<std::string, uint64_t> before;
  std::map<std::string, uint64_t> after;
  uint64_t deadline = 0;
};

struct HintWatch {
  bool model = false;
  HintStep step = HintStep::Boot;
  uint64_t now = 0;
  uint64_t sent = 0;
  bool hold = true;
  uint64_t poll = 0;

  // The loop, from the model
  uint64_t x_lookups = 0;
  uint64_t x_micro_hits = 0;
  uint64_t x_s3 = 0;
  uint64_t x_btb_hits = 0;
  bool x_hit = false;
  uint8_t x_hints = 0;
  int clean = 0;
  uint64_t settle = 0;

  // Sweeps
  bool plan_hit = true;
  unsigned miss_after = 0;  // chain blocks after Y before fetch is held for a sweep that X ends
  bool write = false;
  bool read_after = false;
  int attempts = 0;
  HintSweep sweep;
  std::map<HintEnd, int> measured;
  int voided = 0;
  std::vector<std::string> errors;
};

// Follow the loop, the sweep and the first lookup of X after it in the model
void hint_watch(HintWatch &watch, const HintProgram &program, const ref::RefTop &top) {
  const ref::TopWires &wires = top.wires();
  if (wires.in_reset) return;
  watch.model = true;
  const ref::PipeOut &pipe = wires.pipe;
  const ref::PipeIn &in = wires.pipe_in;
  const uint64_t now = watch.now;
  const ref::Window window = ref::window_of(program.x);
  HintSweep &sweep = watch.sweep;
  bool following = watch.step == HintStep::Sweep || watch.step == HintStep::Measure;
  if (wires.redirect.redirect_valid) watch.clean = 0;

  // Check every S3 answer while the sweep runs
  bool busy = wires.pwr_in.sweep_busy.btb;
  if (following && busy) {
    if (!sweep.busy_first) sweep.busy_first = now;
    sweep.busy_last = now;
    if (pipe.ctrl.s3_valid && (in.btb_rsp.hit || in.btb_rsp.read)) sweep.answers_read++;
  }

  // Blocks of W that go from S3, and the window hint writes of W
  bool w_goes = pipe.ftq_s3_valid && ref::window_of(pipe.vp_s3_block.start_pc) == window;
  uint64_t start = pipe.vp_s3_block.start_pc;
  if (following && sweep.busy_first && !sweep.x_seen) {
    if (w_goes && busy) {
      sweep.blocks++;
      sweep.end = pipe.ubtb_train.hit ? HintEnd::MicroHit : HintEnd::MicroMiss;
      sweep.last = start == program.x ? "X" : start == program.y ? "Y" : "another block";
      sweep.last_cycle = now;
    } else if (w_goes) {
      sweep.late_blocks++;
    }
    if (pipe.ubtb_train.hint_valid && ref::window_of(pipe.ubtb_train.start_pc) == window) sweep.writes++;
  }
  bool x_good = false;
  if (w_goes && start == program.x) {
    const ref::BlockPred &pred = pipe.ftq_s3_write.pred;
    watch.x_s3++;
    watch.x_btb_hits += in.btb_rsp.hit ? 1 : 0;
    x_good = !watch.x_hit && watch.x_hints == kHintsOfW && in.btb_rsp.hit && pred.taken && pred.target == program.f;
    watch.clean = x_good ? watch.clean + 1 : 0;
  }
  if (w_goes && start == program.y && !in.btb_rsp.hit) watch.clean = 0;

  // Lookups of X and Y in S1
  bool x_lookup = pipe.lookup.valid && pipe.lookup.pc == program.x;
  if (x_lookup) {
    watch.x_lookups++;
    watch.x_micro_hits += wires.ubtb_rsp.hit ? 1 : 0;
    watch.x_hit = wires.ubtb_rsp.hit;
    watch.x_hints = ref::pack_hints(wires.ubtb_rsp.hints);
    if (watch.step == HintStep::Measure && !sweep.x_seen) {
      sweep.x_seen = true;
      sweep.x_cycle = now;
      sweep.x_hit = watch.x_hit;
      sweep.x_hints = watch.x_hints;
      watch.read_after = true;
    }
  }
  if (pipe.lookup.valid && pipe.lookup.pc == program.y && !wires.ubtb_rsp.hit) watch.clean = 0;

  // Arm once the loop runs clean. Y ends the sweep when the write starts as F
  // enters S1, so that F still overrides and Y reaches S3 with the sweep
  // running. Fetch is held from F on, and the queue fills on the chain before
  // X comes round. X ends the sweep when fetch is held from the first chain
  // block on, so that the queue fills just after X.
  if (watch.step == HintStep::Warm && watch.clean >= kHintClean && now >= watch.settle) watch.step = HintStep::Armed;
  if (watch.step != HintStep::Armed) return;
  uint64_t before_hold = watch.miss_after == 0 ? program.y : program.chain[watch.miss_after - 1];
  bool fire = watch.plan_hit ? x_good && pipe.ftq_s3_override
                             : pipe.lookup.valid && pipe.lookup.pc == before_hold && wires.ubtb_rsp.hit;
  if (!fire) return;
  sweep = HintSweep{};
  sweep.planned_hit = watch.plan_hit;
  sweep.kept = watch.x_hints;
  watch.hold = true;
  watch.write = true;
  watch.step = HintStep::Sweep;
}

// Judge a counter read after the first lookup of X, in the cycle it arrives,
// so that a run the lockstep comparison stops in that cycle still reports it
void hint_judge(HintWatch &watch, size_t index) {
  HintSweep &sweep = watch.sweep;
  const char *name = kHintCounters[index];
  if (watch.sent != sweep.sent) sweep.quiet = false;
  if (sweep.x_hit || !sweep.quiet || sweep.late_blocks > 0 || !sweep.before.count(name)) return;
  int64_t rise = static_cast<uint32_t>(sweep.after[name] - sweep.before[name]);
  if (rise == kHintRule[index]) return;
  watch.errors.push_back("sweep " + std::to_string(watch.attempts + 1) + " ended by " + sweep.last + ", " +
                         hint_end_name(sweep.end) + ": " + name + " rose by " + std::to_string(rise) +
                         " over the first lookup of X, at cycle " + std::to_string(sweep.x_cycle) +
                         ", and the kept hints of W give " + std::to_string(kHintRule[index]));
  printf("  %s\n", watch.errors.back().c_str());
}

// Report one sweep and plan the next
void hint_finish(HintWatch &watch) {
  HintSweep &sweep = watch.sweep;
  auto rise = [&sweep](const char *name) -> int64_t {
    if (!sweep.before.count(name) || !sweep.after.count(name)) return -1;
    return static_cast<uint32_t>(sweep.after[name] - sweep.before[name]);
  };
  watch.attempts++;
  std::string label = "sweep " + std::to_string(watch.attempts);
  printf("  %s: written at cycle %" PRIu64 ", BTB busy in cycles %" PRIu64 " to %" PRIu64
         ", blocks of W in S3 during it %d, the last %s (%s) at cycle %" PRIu64 ", fetch released at cycle %" PRIu64
         "\n",
         label.c_str(), sweep.written, sweep.busy_first, sweep.busy_last, sweep.blocks, sweep.last,
         hint_end_name(sweep.end), sweep.last_cycle, sweep.release);
  std::string reasons;
  auto reason = [&reasons](bool bad, const std::string &text) {
    if (bad) reasons += (reasons.empty() ? "" : ", ") + text;
  };
  reason(!sweep.x_seen, "X was not looked up within " + std::to_string(kHintMeasureLimit) + " cycles of the release");
  reason(sweep.x_hit, "X hit the micro-BTB");
  reason(!sweep.quiet, "a redirect was sent before the judged counters were captured");
  reason(sweep.late_blocks > 0, "a block of W went from S3 after the sweep, before the lookup of X");
  reason(sweep.before.size() + sweep.after.size() < 2 * std::size(kHintCounters), "a counter was not read");
  if (!reasons.empty()) {
    watch.voided++;
    printf("  %s: not measured (%s)\n", label.c_str(), reasons.c_str());
  } else {
    watch.measured[sweep.end]++;
    printf("  %s: X looked up at cycle %" PRIu64 " with hints %x (%x before the sweep), SRAM_RD_BIM +%" PRId64
           " (rule 1), SRAM_RD_ITTAGE +%" PRId64 " (rule 0); reported only: SRAM_RD_VP +%" PRId64
           ", SRAM_RD_BTB +%" PRId64 ", SRAM_RD_TAGE +%" PRId64 ", LOOKUP +%" PRId64 "\n",
           label.c_str(), sweep.x_cycle, sweep.x_hints, sweep.kept, rise("sram_rd_bim"), rise("sram_rd_ittage"),
           rise("sram_rd_vp"), rise("sram_rd_btb"), rise("sram_rd_tage"), rise("lookup"));
  }

  // Check the sweep in the model
  auto model_error = [&watch, &label](bool bad, const std::string &text) {
    if (bad) watch.errors.push_back(label + ": " + text);
  };
  model_error(sweep.busy_first != sweep.written + 2 || sweep.busy_last + 1 != sweep.busy_first + kSweepCycles,
              "the model's BTB sweep did not run for 256 cycles from the second cycle after the write");
  model_error(sweep.answers_read > 0,
              std::to_string(sweep.answers_read) + " S3 BTB answers of the model hit or had read set during the sweep");
  model_error(sweep.writes > 0, "the model wrote the window hints of W between the sweep start and the lookup of X");
  model_error(sweep.x_seen && sweep.x_hints != sweep.kept,
              "X read hints " + hex(sweep.x_hints) + " after the sweep instead of the kept " + hex(sweep.kept));
  fflush(stdout);

  // Aim the next sweep at the ending that has fewer. Fetch is held one block
  // later after a sweep meant for X that no block of W ended.
  int hits = watch.measured[HintEnd::MicroHit];
  int misses = watch.measured[HintEnd::MicroMiss];
  if (!sweep.planned_hit && sweep.end == HintEnd::None && watch.miss_after + 1 < kHintChain) watch.miss_after++;
  watch.plan_hit = hits < misses || (hits == misses && !sweep.planned_hit);
  watch.clean = 0;
  watch.settle = watch.now + kHintSettle;
  bool enough = hits >= kHintPlanned && misses >= kHintPlanned;
  watch.step = enough || watch.attempts >= kHintAttempts ? HintStep::Done : HintStep::Warm;
}

// Register accesses and the fetch hold, before the inputs of each cycle
void hint_step(HintWatch &watch, uint64_t now, ApbMaster &apb, const CoreStats &core) {
  watch.now = now;
  watch.sent = core.be_sent + core.pd_sent;
  HintSweep &sweep = watch.sweep;
  HintWatch *shared = &watch;

  // Hold fetch until the sweep after reset has ended
  if (watch.step == HintStep::Boot) {
    if (!apb.idle() || now < watch.poll) return;
    watch.poll = ~0ull;
    apb.read(SBP_STATUS, [shared](uint32_t data, bool error) {
      if (error) shared->errors.push_back("STATUS read answered with PSLVERR");
      if (data & SBP_STATUS_SWEEP_MASK) {
        shared->poll = shared->now + 8;
        return;
      }
      printf("  STATUS shows the sweep after reset over at cycle %" PRIu64 ", fetch released\n", shared->now - 1);
      shared->hold = false;
      shared->step = HintStep::Warm;
      shared->settle = shared->now + kHintSettle;
    });
    return;
  }

  // Write the sweep, read STATUS around its start and end, and read the
  // counters once it is over
  if (watch.step == HintStep::Sweep) {
    if (watch.write && apb.idle()) {
      watch.write = false;
      apb.write(SBP_CMD, SBP_CMD_SWEEP, [shared](uint32_t, bool error) {
        if (error) shared->errors.push_back("CMD write answered with PSLVERR");
        shared->sweep.written = shared->now;
        shared->sweep.release = shared->now + 2 + kSweepCycles + kHintRelease;
      });
    }
    if (!sweep.written || !apb.idle()) return;
    uint64_t since = now - sweep.written;
    if (since == 1 || since == 3 || since == kSweepCycles + 1 || since == kSweepCycles + 3) {
      apb.read(SBP_STATUS, [shared](uint32_t data, bool error) {
        if (error) shared->errors.push_back("STATUS read answered with PSLVERR");
        shared->sweep.status.push_back({shared->now - 1, data});
      });
    }
    if (since == kSweepCycles + 6) {
      for (const char *name : kHintCounters) {
        apb.read(counter_address(name), [shared, name](uint32_t data, bool error) {
          if (error) shared->errors.push_back(std::string(name) + " read answered with PSLVERR");
          shared->sweep.before[name] = data;
        });
      }
    }
    if (now < sweep.release) return;

    // BTB_SWEEP is set from the second cycle after the write, for 256 cycles
    for (const auto &[captured, data] : sweep.status) {
      bool want = captured >= sweep.written + 2 && captured < sweep.written + 2 + kSweepCycles;
      if (((data & SBP_STATUS_BTB_SWEEP) != 0) != want) {
        watch.errors.push_back("STATUS " + hex(data) + " captured " + std::to_string(captured - sweep.written) +
                               " cycles after the CMD.SWEEP write, BTB_SWEEP should be " + (want ? "set" : "clear"));
      }
    }
    if (sweep.status.size() != 4) watch.errors.push_back("STATUS was not read four times around a sweep");
    watch.hold = false;
    sweep.sent = watch.sent;
    sweep.deadline = now + kHintMeasureLimit;
    watch.step = HintStep::Measure;
    return;
  }

  // Read the counters from the cycle after the first lookup of X
  if (watch.step == HintStep::Measure) {
    if (watch.read_after && apb.idle()) {
      watch.read_after = false;
      for (size_t index = 0; index < std::size(kHintCounters); index++) {
        const char *name = kHintCounters[index];
        apb.read(counter_address(name), [shared, name, index](uint32_t data, bool error) {
          if (error) shared->errors.push_back(std::string(name) + " read answered with PSLVERR");
          shared->sweep.after[name] = data;
          if (index < std::size(kHintRule)) hint_judge(*shared, index);
          if (index + 1 == std::size(kHintCounters)) hint_finish(*shared);
        });
      }
    } else if (!sweep.x_seen && now > sweep.deadline) {
      hint_finish(watch);
    }
  }
}

Check hint_check(std::shared_ptr<const HintWatch> watch) {
  return [watch](const Trace &, const std::vector<PhaseResult> &, const Fail &fail) {
    if (!watch->model) {
      fail("the reference model did not run (+no_ref), so no sweep was placed");
      return;
    }
    auto measured = [&watch](HintEnd end) {
      auto found = watch->measured.find(end);
      return found == watch->measured.end() ? 0 : found->second;
    };
    printf("  X: %" PRIu64 " lookups, %" PRIu64 " of them micro-BTB hits, %" PRIu64 " BTB hits in %" PRIu64
           " blocks in S3\n",
           watch->x_lookups, watch->x_micro_hits, watch->x_btb_hits, watch->x_s3);
    printf("  sweeps measured: %d ended by a block of W with a micro-BTB hit, %d by one with a miss, %d with no block "
           "of W; %d not measured, %d written (at least %d of each of the first two)\n",
           measured(HintEnd::MicroHit), measured(HintEnd::MicroMiss), measured(HintEnd::None), watch->voided,
           watch->attempts, kHintLeast);
    for (const std::string &error : watch->errors) fail(error);
    if (watch->step != HintStep::Done) fail("the trace ended before the planned sweeps were measured");
    if (measured(HintEnd::MicroHit) < kHintLeast) {
      fail("fewer than " + std::to_string(kHintLeast) + " measured sweeps ended with a micro-BTB hit");
    }
    if (measured(HintEnd::MicroMiss) < kHintLeast) {
      fail("fewer than " + std::to_string(kHintLeast) + " measured sweeps ended with a micro-BTB miss");
    }
  };
}


// A random but fixed core for one seed
void random_core(uint64_t seed, TestSpec &spec) {
  std::mt19937_64 rng(seed * 0x2545f4914f6cdd1dull);
  auto pick = [&rng](double low, double high) {
    return low + (high - low) * static_cast<double>(rng() % 10001) / 10000.0;
  };
  CoreConfig &core = spec.core;
  core.fetch_ready = pick(0.5, 1.0);
  core.commit_stall = pick(0.0, 0.3);
  core.extra_redirect = pick(0.005, 0.05);
  core.pd_min = 3;
  core.pd_max = 3 + static_cast<int>(rng() % 4);
  core.resolve_max = 6 + static_cast<int>(rng() % 20);
  core.rename_max = 2 + static_cast<int>(rng() % 8);
  core.wb_max = 1 + static_cast<int>(rng() % 24);
  core.replay_max = 1 + static_cast<int>(rng() % 30);
  core.force_pd_be = rng() & 1;
  core.wb_squash_collide = pick(0.0, 0.2);
  core.rename_repeat = pick(0.0, 0.1);
  spec.resets = {15000 + rng() % 20000, 45000 + rng() % 20000};
}

}  // namespace

std::vector<std::string> test_names() {
  return {"top_zero_bubble",      "top_override",          "top_redirects",        "top_latency_full",
          "top_ras_calls",        "top_ras_recursion",     "top_history",          "top_straddle",
          "top_reset",            "top_value_stride",      "top_value_dr7",        "top_value_tracker_full",
          "top_value_squash",     "top_apb",               "top_ignored",          "top_predictors_off",
          "top_value_accuracy",   "top_power_reads",       "top_power_mispredict", "top_redirect_latency",
          "top_bimodal_bias",     "top_ittage_dispatch",   "top_new_branch",       "top_ras_edges",
          "top_rvc_edge",         "top_value_cross",       "top_value_inflight",   "top_value_cycle3",
          "top_value_ring",       "top_value_stride_cycle", "top_value_cycle_cross", "top_value_two_per_cycle",
          "top_gating_loop_exit", "top_gating_ubtb_overflow", "top_idle",          "top_idle_forced",      "top_sweep",
          "top_tage_useful",
          "top_random_1",         "top_random_2",          "top_random_3",         "top_random_4",
          "top_redirect_race",    "top_value_rename_early", "top_redirect_waiting", "top_ret_no_stack",
          "top_btb_sweep_hints"};
}

bool find_test(const std::string &name, TestSpec &spec) {
  spec = TestSpec{};
  spec.name = name;
  if (find_value_test(name, spec)) return true;
  CoreConfig &core = spec.core;

  // Backend redirects of the block that waits on the fetch port: one held there by a
  // stalled port, and one that an S3 override sends again in the cycle of the redirect
  if (name == "top_redirect_waiting") {
    spec.programs = {"mixed", "stride"};
    spec.seed = 56;
    spec.max_insts = 25000;
    core.fetch_ready = 0.7;
    core.override_redirect = 0.5;
    core.waiting_redirect = 0.3;
    spec.check_latency = true;
    spec.covers = {{"be_resent", 200}, {"be_waiting", 200}, {"short_not_taken", 200}, {"flush_kept", 200}};
    spec.checks.push_back([](const Trace &, const std::vector<PhaseResult> &runs, const Fail &fail) {
      // Check that every redirect sent to such a block was applied to it
      for (const PhaseResult &run : runs) {
        const Stats &s = run.stats;
        double sent = s.at("override_redirects") + s.at("waiting_redirects");
        double applied = s.at("be_resent") + s.at("be_waiting");
        printf("  redirects sent in the override cycle of their block %.0f, to a waiting block %.0f (%.0f at its "
               "first instruction, %.0f not taken); applied to the block on the port %.0f\n",
               s.at("override_redirects"), s.at("waiting_redirects"), s.at("waiting_first"),
               s.at("waiting_not_taken"), applied);
        if (applied != sent) fail("a redirect sent to the block on the fetch port was not applied to it");
      }
    });
    return true;
  }
  // Window hints of the micro-BTB kept over BTB sweeps that a block of W ends,
  // one that hit the micro-BTB in S1 and one that missed it
  if (name == "top_btb_sweep_hints") {
    auto program = std::make_shared<HintProgram>(make_hint_program());
    auto watch = std::make_shared<HintWatch>();
    use_program(spec, program->trace, program->trace.name);
    spec.seed = 58;
    core.fetch_ready = 1.0;
    core.commit_stall = 0;
    core.extra_redirect = 0;
    core.resolve_min = 4;
    core.resolve_max = 8;
    spec.watch = [watch, program](const Trace &, const ref::RefTop &top, uint64_t) {
      hint_watch(*watch, *program, top);
    };
    spec.apb_step = [watch](uint64_t now, ApbMaster &apb, const CoreStats &stats) {
      hint_step(*watch, now, apb, stats);
    };
    spec.hold_fetch = [watch](uint64_t) { return watch->hold; };
    spec.checks.insert(spec.checks.begin(), hint_check(watch));
    return true;
  }
  if (name == "top_zero_bubble") {
    spec.programs = {"loop", "trace:ubtb_loop"};
    spec.seed = 11;
    core.fetch_ready = 1.0;
    core.commit_stall = 0;
    core.extra_redirect = 0;
    core.resolve_min = 3;
    core.resolve_max = 3;
    core.pd_min = core.pd_max = 3;
    core.rename_min = core.rename_max = 3;
    core.wb_min = core.wb_max = 1;
    core.measure_from = 4000;
    spec.min_throughput = 0.95;
  } else if (name == "top_override") {
    spec.programs = {"mixed", "jumptable"};
    spec.seed = 12;
    spec.max_insts = 60000;
    core.pd_min = 2;
    core.pd_max = 4;
    spec.covers = {{"override_flushes", 20}, {"pd_override_meetings", 3}};
  } else if (name == "top_redirects") {
    spec.programs = {"mixed", "stride"};
    spec.seed = 13;
    spec.max_insts = 50000;
    core.force_pd_be = true;
    core.extra_redirect = 0.05;
    spec.covers = {{"pd_sent", 20}, {"be_sent", 20}, {"pd_be_collisions", 3}, {"override_flushes", 1}, {"replays", 1}};
  } else if (name == "top_latency_full") {
    spec.programs = {"loop"};
    spec.seed = 14;
    spec.max_insts = 60000;
    spec.full_ftq = true;
    core.fetch_ready = 1.0;
    spec.covers = {{"youngest_redirects", 3}, {"full_first", 2}, {"full_second", 1}, {"youngest_second", 1},
                   {"full_second_checked", 1}};
  } else if (name == "top_ras_calls") {
    spec.programs = {"calls"};
    spec.seed = 15;
    core.extra_redirect = 0.02;
    spec.bounds = {{"max_return_misses_one_pc", 2}};
  } else if (name == "top_ret_no_stack") {
    // Without the return stack a return has no target, because the BTB
    // stores none for it, so it must fall through
    spec.programs = {"calls"};
    spec.seed = 55;
    spec.max_insts = 20000;
    spec.ctrl_clear = SBP_CTRL_RAS_EN;
    core.extra_redirect = 0.02;
    auto watch = std::make_shared<SelfTargetWatch>();
    spec.watch = [watch](const Trace &, const ref::RefTop &top, uint64_t cycle) {
      watch_self_targets(*watch, top, cycle);
    };
    spec.checks.push_back(self_target_check(watch));
  } else if (name == "top_ras_recursion") {
    spec.programs = {"recursion"};
    spec.seed = 27;
    core.extra_redirect = 0.02;
    spec.covers = {{"wrong_path_blocks", 100}};
  } else if (name == "top_history") {
    spec.programs = {"mixed"};
    spec.seed = 16;
    spec.max_insts = 60000;
    core.extra_redirect = 0.2;
    core.fetch_ready = 0.7;
    spec.covers = {{"extra_redirects", 200}};
  } else if (name == "top_straddle") {
    spec.programs = {"straddle"};
    spec.seed = 17;
    spec.covers = {{"straddle_blocks", 20}, {"offset15_plain", 20}, {"offset15_continued", 20}};
  } else if (name == "top_reset") {
    spec.programs = {"mixed"};
    spec.seed = 18;
    spec.max_insts = 40000;
    spec.resets = {3000, 11000, 19000};
    spec.first_cycle = true;
    spec.junk_in_reset = true;
    spec.covers = {{"resets", 3}, {"first_cycle_ok", 4}};
  } else if (name == "top_value_stride") {
    spec.programs = {"stride"};
    spec.seed = 19;
    core.extra_redirect = 0.05;
    spec.covers = {{"used_committed", 1000}, {"vflush_seen", 1}};
  } else if (name == "top_value_dr7") {
    spec.programs = {"breaks"};
    spec.seed = 20;
    core.replay_min = 3;
    core.replay_max = 150;
    core.resolve_min = 3;
    core.resolve_max = 5;
    core.wb_min = 2;
    core.wb_max = 6;
    core.wb_redirect_meet = 0.3;
    core.past_hold = 0.5;
    core.load_commit_gap = 2;
    spec.covers = {{"replays", 5},          {"replay_mid_block", 1},  {"replay_after_last", 1},
                   {"wb_redirect_meetings", 3}, {"redirects_past_hold", 3}};
  } else if (name == "top_value_tracker_full") {
    spec.programs = {"pairs"};
    spec.seed = 21;
    core.rename_min = 8;
    core.rename_max = 12;
    core.load_commit_gap = 3;
    core.wb_stall_period = 4000;
    core.wb_stall_length = 300;
    core.fetch_ready = 1.0;
    spec.covers = {{"max_outstanding", 64}};
    spec.bounds = {{"max_outstanding", 64}};
  } else if (name == "top_value_squash") {
    spec.programs = {"stride"};
    spec.seed = 22;
    spec.max_insts = 60000;
    core.extra_redirect = 0.1;
    core.wb_min = 4;
    core.wb_max = 20;
    core.wb_squash_collide = 0.5;
    spec.covers = {{"wb_squash_collisions", 5}, {"wb_squash_matching", 5}};
  } else if (name == "top_value_rename_early") {
    spec.programs = {"stride"};
    spec.seed = 54;
    spec.max_insts = 30000;
    core.fetch_ready = 1.0;
    core.early_rename = 0.5;
    core.early_rename_min = 1;
    core.early_rename_max = 6;
    core.rename_min = 8;
    core.rename_max = 12;
    auto watch = std::make_shared<ReleaseWatch>();
    spec.watch = [watch](const Trace &, const ref::RefTop &top, uint64_t cycle) {
      watch->model = true;
      for (const ref::VpRelease &release : top.wires().vp.release) {
        if (release.valid) watch->cycles[{release.ftq_idx, release.offset}].push_back(cycle);
      }
    };
    spec.checks.push_back(early_rename_check(watch));
  } else if (name == "top_apb") {
    spec.programs = {"loop"};
    spec.seed = 23;
    spec.max_insts = 5000;
    spec.apb = true;
    spec.covers = {{"apb_checks", 9}};
  } else if (name == "top_ignored") {
    spec.programs = {"mixed"};
    spec.seed = 24;
    spec.max_insts = 40000;
    spec.ignored = true;
    core.fetch_ready = 1.0;
    spec.covers = {{"ignored_sent", 20}, {"ignored_expected", 20}};
  } else if (name == "top_redirect_race") {
    spec.programs = {"mixed"};
    spec.seed = 53;
    spec.max_insts = 30000;
    spec.redirect_race = true;
    spec.ctrl_clear = SBP_CTRL_VP_EN;
    core.extra_redirect = 0.05;
    spec.covers = {{"race_retire_now", 100}, {"race_retire_next", 100}, {"race_retire_commit", 100},
                   {"race_squash_be", 100}, {"race_squash_pd", 20}};
    spec.checks.push_back([](const Trace &, const std::vector<PhaseResult> &runs, const Fail &fail) {
      // Every request that raced its entry is counted as ignored
      for (const PhaseResult &run : runs) {
        double ignored = counter_of(run, "redirect_ignored");
        double sent = run.stats.at("race_sent");
        printf("  %.0f racing requests, REDIRECT_IGNORED %.0f\n", sent, ignored);
        if (ignored < sent) fail("REDIRECT_IGNORED " + std::to_string(static_cast<int64_t>(ignored)) +
                                 " is below the " + std::to_string(static_cast<int64_t>(sent)) + " racing requests");
      }
    });
  } else if (name == "top_predictors_off") {
    spec.programs = {"mixed", "straddle"};
    spec.seed = 25;
    spec.max_insts = 30000;
    spec.predictors_off = true;
    spec.stray_writebacks = true;
    spec.covers = {{"stray_writebacks", 100}, {"offset15_plain", 20}, {"offset15_continued", 20}};
  } else if (name == "top_value_accuracy") {
    spec.programs = {"workloads"};
    spec.seed = 26;
    spec.target = Target::ValueAccuracy;
    spec.max_cycles = 2000000;
  } else if (name == "top_power_reads" || name == "top_power_mispredict") {
    spec.programs = {"workloads"};
    spec.seed = 26;
    spec.gate_compare = true;
    spec.target = name == "top_power_reads" ? Target::PowerReads : Target::PowerMispredict;
    spec.max_cycles = 2000000;
  } else if (name == "top_redirect_latency") {
    spec.programs = {"mixed", "jumptable"};
    spec.seed = 28;
    spec.max_insts = 60000;
    core.fetch_ready = 1.0;
    core.extra_redirect = 0.05;
    spec.check_latency = true;
    spec.covers = {{"latency_samples", 1000}};
  } else if (name == "top_bimodal_bias") {
    // With the tagged tables off, a 2-bit counter mispredicts exactly the
    // minority outcome of a 15-of-16 branch once it has saturated
    spec.programs = {"bias"};
    spec.seed = 31;
    spec.ctrl_clear = SBP_CTRL_TAGE_EN | SBP_CTRL_GATE_EN;
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      BranchFigures figures = branch_figures(trace, runs[0].core, "branch", 64);
      double drops = counter_of(runs[0], "update_drop");
      printf("  biased branches after 64 instances each: %" PRIu64 " instances, %" PRIu64
             " with a wrong direction, %" PRIu64 " minority outcomes, %.0f dropped updates; %" PRIu64
             " taken instances sent to a wrong target (reported only)\n",
             figures.instances, figures.misses, figures.minority, drops, figures.wrong_targets);
      if (figures.instances == 0) fail("no biased branch ran");
      if (static_cast<double>(figures.misses) > static_cast<double>(figures.minority) + drops) {
        fail("biased branches mispredicted more often than their minority outcomes");
      }
    });
  } else if (name == "top_ittage_dispatch") {
    // Every target follows from the last two dispatches, so after the warm-up
    // only an alias in index and tag can mispredict. A last-target predictor
    // would miss every dispatch.
    spec.programs = {"dispatch"};
    spec.seed = 32;
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      BranchFigures figures = branch_figures(trace, runs[0].core, "dispatch", 300);
      printf("  dispatches after 300: %" PRIu64 ", mispredicted %" PRIu64 " (%s, limit 2%%)\n", figures.instances,
             figures.misses, percent(static_cast<double>(figures.misses), static_cast<double>(figures.instances)).c_str());
      if (figures.instances == 0) fail("no dispatch ran");
      if (figures.misses * 50 > figures.instances) fail("indirect dispatch mispredicted in more than 2% after the warm-up");
    });
  } else if (name == "top_new_branch") {
    spec.programs = {"hot_loop"};
    spec.seed = 33;
    core.fetch_ready = 1.0;
    core.commit_stall = 0;
    core.extra_redirect = 0;
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      BranchFigures early = branch_figures(trace, runs[0].core, "branch", 3000);
      BranchFigures late = branch_figures(trace, runs[0].core, "branch", 3000 + kSettle);
      printf("  new branch: %" PRIu64 " mispredicted instances from its first taken one, %" PRIu64
             " after %u more (limit 0), %.0f dropped updates\n",
             early.misses + early.wrong_targets, late.misses + late.wrong_targets, kSettle,
             counter_of(runs[0], "update_drop"));
      if (late.instances == 0) fail("the new branch did not run");
      if (late.misses + late.wrong_targets > 0) fail("the new branch is still mispredicted while the hot loop runs");
    });
  } else if (name == "top_ras_edges") {
    spec.programs = {"ras_edges"};
    spec.seed = 34;
    core.extra_redirect = 0.02;
    spec.covers = {{"wrong_path_blocks", 100}};
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      ReturnFigures figures = return_figures(trace, runs[0].core);
      printf("  returns the stack holds: %" PRIu64 ", mispredicted %" PRIu64 " (limit 0); others %" PRIu64
             ", mispredicted %" PRIu64 "; pops of an empty stack %" PRIu64 ", pushes onto a full one %" PRIu64 "\n",
             figures.predictable, figures.predictable_misses, figures.other, figures.other_misses, figures.empty_pops,
             figures.full_pushes);
      if (figures.predictable_misses > 0) fail("a return that the stack holds was mispredicted");
      if (figures.empty_pops < 100 || figures.full_pushes < 100) fail("too few pops of an empty or pushes onto a full stack");
      BranchFigures edges = branch_figures(trace, runs[0].core, "return", 0);
      if (edges.instances == 0) fail("no marked return ran");
    });
  } else if (name == "top_rvc_edge") {
    spec.programs = {"rvc_edge"};
    spec.seed = 35;
    spec.covers = {{"straddle_blocks", 20}};
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      BranchFigures figures = branch_figures(trace, runs[0].core, "branch", 64);
      printf("  branches at the window end after 64 instances: %" PRIu64 " instances, %" PRIu64
             " with a wrong direction, %" PRIu64 " with a wrong target (limit 0 each)\n", figures.instances,
             figures.misses, figures.wrong_targets);
      if (figures.instances == 0) fail("no marked branch ran");
      if (figures.misses + figures.wrong_targets > 0) fail("a branch with a fixed direction at the window end was mispredicted");
    });
  } else if (name == "top_value_cross") {
    spec.programs = {"stride_cross"};
    spec.seed = 40;
    core.extra_redirect = 0.02;
    spec.checks.push_back(value_check({{400, 2000}}, 0.5));
  } else if (name == "top_value_inflight") {
    spec.programs = {"stride_one"};
    spec.seed = 43;
    core.fetch_ready = 1.0;
    core.extra_redirect = 0.05;
    core.wb_min = 4;
    core.wb_max = 20;
    core.early_resolve = 0.2;
    spec.covers = {{"max_inflight_at_flush", 3}, {"young_redirects", 20}};
    spec.checks.push_back(value_check({{kValueWarmup, 12000}}, 0.5));
  } else if (name == "top_value_cycle3") {
    spec.programs = {"cycle3"};
    spec.seed = 41;
    core.extra_redirect = 0.02;
    spec.checks.push_back(value_check({{kValueWarmup, 8000}}, 0.5));
  } else if (name == "top_value_ring") {
    spec.programs = {"ring"};
    spec.seed = 42;
    core.extra_redirect = 0.02;
    spec.checks.push_back(value_check({{kValueWarmup, 8000}}, 0.5));
  } else if (name == "top_value_stride_cycle") {
    spec.programs = {"stride_cycle"};
    spec.seed = 44;
    core.extra_redirect = 0.02;
    spec.checks.push_back(value_check({{kValueWarmup, 3000}, {3000 + kValueWarmup, 9000}}, 0.5));
  } else if (name == "top_value_cycle_cross") {
    spec.programs = {"cycle_cross"};
    spec.seed = 45;
    core.extra_redirect = 0.02;
    spec.checks.push_back(
        value_check({{kValueWarmup, 3000}, {3000 + kValueWarmup, 6000}, {6000 + kValueWarmup, 9000}}, 0.5));
  } else if (name == "top_value_two_per_cycle") {
    spec.programs = {"pairs_long"};
    spec.seed = 46;
    core.fetch_ready = 1.0;
    core.commit_stall = 0;
    core.extra_redirect = 0;
    core.resolve_min = core.resolve_max = 3;
    core.pd_min = core.pd_max = 3;
    core.rename_min = core.rename_max = 2;
    core.wb_min = core.wb_max = 1;
    core.measure_from = 2000;

    // Fetch nothing before the sweep after reset has ended, because a training
    // offered during a sweep is counted as dropped
    core.fetch_from = 300;
    spec.covers = {{"window_commit_cycles", 10000}};
    spec.checks.push_back([](const Trace &trace, const std::vector<PhaseResult> &runs, const Fail &fail) {
      double rate = runs[0].stats.at("window_load_rate");
      double drops = counter_of(runs[0], "train_drop");
      printf("  %.3f committed loads per cycle over %.0f cycles (at least 1.9), TRAIN_DROP %.0f (limit 0)\n", rate,
             runs[0].stats.at("window_commit_cycles"), drops);
      if (rate < 1.9) fail("fewer than 1.9 committed loads per cycle, so two loads a cycle were not sustained");
      if (drops != 0) fail("value trainings were dropped");

      // Both loads are wide from instance 2,049 on, and one of them holds the wide way
      const uint32_t both_wide = 2049 + kValueWarmup;
      double best = 0;
      for (uint64_t pc : trace.marks.at("load")) {
        LoadFigures whole = load_figures(trace, runs[0].core, pc, 0, ~0u);
        LoadFigures wide = load_figures(trace, runs[0].core, pc, both_wide, ~0u);
        printf("  load %s: coverage %s of %" PRIu64 " committed, %s of %" PRIu64 " from instance %u, %" PRIu64
               " wrong\n",
               hex(pc).c_str(), percent(static_cast<double>(whole.used), static_cast<double>(whole.committed)).c_str(),
               whole.committed, percent(static_cast<double>(wide.used), static_cast<double>(wide.committed)).c_str(),
               wide.committed, both_wide, whole.wrong);
        if (whole.wrong_late > 0) fail("load " + hex(pc) + " used a wrong value");
        best = std::max(best, wide.coverage());
      }
      if (best < 0.5) fail("neither wide load was used for half of its instances while both were wide");
    });
  } else if (name == "top_gating_loop_exit") {
    spec.programs = {"loop_exit"};
    spec.seed = 47;
    spec.gate_compare = true;
    spec.checks.push_back(gating_check());
  } else if (name == "top_gating_ubtb_overflow") {
    spec.programs = {"block_ring"};
    spec.seed = 48;
    spec.gate_compare = true;
    spec.checks.push_back(gating_check());
  } else if (name == "top_idle" || name == "top_idle_forced") {
    spec.programs = {"mixed"};
    spec.seed = 49;
    spec.max_insts = 60000;
    spec.stall_at = 15000;
    spec.stall_length = 1000;
    if (name == "top_idle_forced") spec.ctrl_set = SBP_CTRL_CLK_FORCE;
  } else if (name == "top_sweep") {
    spec.programs = {"stride", "mixed"};
    spec.seed = 50;
    spec.max_insts = 50000;
    spec.watch_first_sweep = true;
    spec.sweeps = {9000, 21000};
  } else if (name == "top_tage_useful") {
    spec.programs = {"tage_useful"};
    spec.seed = 52;
    core.fetch_ready = 1.0;
    core.commit_stall = 0.05;
    core.extra_redirect = 0;
    core.resolve_max = 5;
    spec.watch_tage = true;
    spec.checks.push_back(tage_useful_check());
  } else if (name.rfind("top_random_", 0) == 0 && name.size() == 12 && name[11] >= '1' && name[11] <= '4') {
    spec.programs = {"random"};
    spec.seed = 60 + static_cast<uint64_t>(name[11] - '0');
    random_core(spec.seed, spec);
    spec.first_cycle = true;
    spec.junk_in_reset = true;
    spec.apb_traffic = 0.05;
    spec.covers = {{"cycles", 50000},          {"resets", 2},
                   {"first_cycle_ok", 3},       {"apb_random", 200},
                   {"wrong_path_blocks", 100},  {"be_sent", 500},
                   {"extra_redirects", 100},    {"pd_sent", 100},
                   {"replays", 1},              {"validated", 500},
                   {"fetch_stall_cycles", 500}, {"commit_stall_cycles", 1000}};
  } else {
    return false;
  }
  return true;
}

}  // namespace sbp
