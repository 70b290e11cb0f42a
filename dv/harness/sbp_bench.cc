// Top-level tests

#include "sbp_bench.h"

#include <dirent.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "ref_compare.h"
#include "ref_top.h"
#include "sbp_apb.h"
#include "sbp_race.h"
#include "sbp_regs.h"

namespace sbp {

uint32_t RegMap::counter_addr(const std::string &name) const {
  auto found = counters.find(name);
  return found == counters.end() ? unmapped : found->second;
}

RegMap register_map() {
  RegMap map;
  map.id = SBP_ID;
  map.id_value = SBP_ID_VALUE;
  map.ctrl = SBP_CTRL;
  map.ctrl_reset = SBP_CTRL_RESET;
  map.ctrl_predictors = SBP_CTRL_UBTB_EN | SBP_CTRL_BTB_EN | SBP_CTRL_TAGE_EN | SBP_CTRL_ITTAGE_EN |
                        SBP_CTRL_RAS_EN | SBP_CTRL_VP_EN;
  map.ctrl_vp = SBP_CTRL_VP_EN;
  map.ctrl_gate = SBP_CTRL_GATE_EN;
  map.counters = {
      {"lookup", SBP_COUNTER_LO(SBP_CNT_LOOKUP)},
      {"override", SBP_COUNTER_LO(SBP_CNT_OVERRIDE)},
      {"redirect_backend", SBP_COUNTER_LO(SBP_CNT_REDIRECT_BACKEND)},
      {"redirect_predecode", SBP_COUNTER_LO(SBP_CNT_REDIRECT_PREDECODE)},
      {"redirect_ignored", SBP_COUNTER_LO(SBP_CNT_REDIRECT_IGNORED)},
      {"mispredict_cond", SBP_COUNTER_LO(SBP_CNT_MISPREDICT_COND)},
      {"mispredict_ind", SBP_COUNTER_LO(SBP_CNT_MISPREDICT_IND)},
      {"mispredict_ret", SBP_COUNTER_LO(SBP_CNT_MISPREDICT_RET)},
      {"sram_rd_btb", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_BTB)},
      {"sram_rd_bim", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_BIM)},
      {"sram_rd_tage", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_TAGE)},
      {"sram_rd_ittage", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_ITTAGE)},
      {"sram_rd_vp", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_VP)},
      {"sram_rd_total", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_TOTAL)},
      {"sram_rd_update", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_UPDATE)},
      {"sram_rd_ftq", SBP_COUNTER_LO(SBP_CNT_SRAM_RD_FTQ)},
      {"update_drop", SBP_COUNTER_LO(SBP_CNT_UPDATE_DROP)},
      {"update_discard", SBP_COUNTER_LO(SBP_CNT_UPDATE_DISCARD)},
      {"train_drop", SBP_COUNTER_LO(SBP_CNT_TRAIN_DROP)},
      {"vp_used", SBP_COUNTER_LO(SBP_CNT_VP_USED)},
      {"vp_correct", SBP_COUNTER_LO(SBP_CNT_VP_CORRECT)},
      {"vp_flush", SBP_COUNTER_LO(SBP_CNT_VP_FLUSH)},
      {"committed", SBP_COUNTER_LO(SBP_CNT_COMMITTED)},
      {"idle", SBP_COUNTER_LO(SBP_CNT_IDLE)},
      {"cycle", SBP_COUNTER_LO(SBP_CNT_CYCLE)},
      {"gated_pipe", SBP_COUNTER_LO(SBP_CNT_GATED_PIPE)},
      {"gated_table", SBP_COUNTER_LO(SBP_CNT_GATED_TABLE)},
      {"gated_upd", SBP_COUNTER_LO(SBP_CNT_GATED_UPD)},
      {"gated_vp", SBP_COUNTER_LO(SBP_CNT_GATED_VP)},
      {"gated_vpv", SBP_COUNTER_LO(SBP_CNT_GATED_VPV)},
  };
  return map;
}

double counter_of(const PhaseResult &result, const std::string &name) {
  auto found = result.counters.find(name);
  return found == result.counters.end() ? -1 : static_cast<double>(found->second);
}

namespace {

// Counters sampled twice while fetch stalls
const char *const kIdleCounters[] = {"sram_rd_total", "lookup",   "idle",     "gated_pipe",
                                     "gated_table",   "gated_upd", "gated_vp", "gated_vpv"};

// The reference model behind a device, when the run has one
const ref::RefTop *reference_of(Dut &dut) {
  if (auto *compare = dynamic_cast<ref::RefCompare *>(&dut)) return &compare->model();
  return dynamic_cast<ref::RefTop *>(&dut);
}

// Index i is younger than the redirected index r, by the age rule of the pipeline
bool younger_than(int i, int r, int tail) {
  int span = (tail - r + kFtqDepth) % kFtqDepth;
  return i != r && (span == 0 || (i - r + kFtqDepth) % kFtqDepth < span);
}

class Phase {
 public:
  Phase(Dut &dut, const Trace &trace, const TestSpec &spec, Log &log, const RegMap &regs,
        bool gate_on, uint64_t seed)
      : dut_(dut),
        trace_(trace),
        spec_(spec),
        log_(log),
        regs_(regs),
        gate_on_(gate_on),
        model_(log),
        core_(trace, spec.core, seed, log, model_),
        apb_(log),
        rng_(seed ^ 0x9e3779b97f4a7c15ull),
        race_(log, seed),
        reference_(reference_of(dut)) {
    model_.next_line_only = spec.predictors_off;
    model_.exact_retire = spec.redirect_race;
    auto victim = trace.marks.find("victim");
    if (victim != trace.marks.end() && !victim->second.empty()) victim_pc_ = victim->second.front();
  }

  PhaseResult run();

 private:
  void reset_cycles(int low_cycles);
  void tick();
  void idle_tick();
  void configure();
  void read_counters();
  void apb_checks();
  void inject_ignored(PortsIn &in);
  void full_ftq_step(PortsIn &in);
  void idle_step(uint64_t now);
  void sweep_step(uint64_t now);
  void random_access();
  void watch_reference();
  void watch_tage(const ref::TopWires &wires);
  uint64_t tage_line(const ref::TopWires &wires, unsigned table, uint16_t idx) const;

  // A register value and the cycle that captured it
  struct Sample {
    uint64_t value = 0;
    uint64_t captured = 0;
  };
  void sample(const std::string &name, uint32_t addr, std::map<std::string, Sample> &into);

  Dut &dut_;
  const Trace &trace_;
  const TestSpec &spec_;
  Log &log_;
  const RegMap &regs_;
  bool gate_on_;
  PortModel model_;
  Core core_;
  ApbMaster apb_;
  std::mt19937_64 rng_;
  RedirectRace race_;
  uint64_t cycle_ = 0;
  bool first_cycle_ = false;
  int resets_done_ = 0;
  int first_cycle_ok_ = 0;
  size_t next_reset_ = 0;
  uint64_t ignored_sent_ = 0;
  int full_state_ = 0;
  uint64_t full_wait_ = 0;
  uint64_t youngest_second_ = 0;
  uint64_t out_of_reset_ = 0;
  double cycle_expected_ = -1;
  std::map<std::string, uint64_t> counters_;
  int apb_checks_done_ = 0;
  uint32_t ctrl_now_ = 0;
  Stats figures_;
  int idle_state_ = 0;
  uint64_t idle_start_ = 0;
  uint64_t idle_wait_ = 0;
  uint64_t release_cycle_ = ~0ull;
  std::map<std::string, Sample> idle_first_;
  std::map<std::string, Sample> idle_last_;
  int sweep_state_ = 0;
  size_t next_sweep_ = 0;
  uint64_t sweep_written_ = 0;
  uint64_t sweep_poll_ = 0;
  uint64_t sweep_blocks_ = 0;
  bool sweep_first_poll_ = false;
  std::map<std::string, Sample> sweep_samples_;
  bool verbose_ = getenv("SBP_VERBOSE") != nullptr;
  void print_cycle(const PortsIn &in, const PortsOut &out);

  // Reference model state followed by the run
  const ref::RefTop *reference_;
  uint64_t young_redirects_ = 0;
  uint64_t victim_pc_ = 0;
  TageWatch tage_;
  std::map<std::pair<unsigned, uint16_t>, uint64_t> candidate_rows_;  // last contents of each candidate row
  std::map<std::pair<unsigned, uint16_t>, uint16_t> victim_tags_;
  bool ageing_before_ = false;
};

void Phase::print_cycle(const PortsIn &in, const PortsOut &out) {
  printf("[%" PRIu64 "]", cycle_);
  if (out.fetch_valid) {
    printf(" fetch%s %d %s end %d%s%s", in.fetch_ready ? "" : "(stall)", out.fetch.ftq_idx,
           hex(out.fetch.start_pc).c_str(), out.fetch.end_off, out.fetch.straddle ? " straddle" : "",
           out.fetch.taken ? (" taken@" + std::to_string(out.fetch.cfi_off) + kind_letter(out.fetch.cfi_kind)).c_str() : "");
  }
  if (out.flush_valid) printf(" FLUSH %d", out.flush_idx);
  if (in.be_valid) printf(" BE %d@%d ->%s%s", in.be.ftq_idx, in.be.offset, hex(in.be.target).c_str(), in.be.replay ? " replay" : "");
  if (in.pd_valid) printf(" PD %d %s@%d ->%s", in.pd.ftq_idx, in.pd.cfi_valid ? "cfi" : "none", in.pd.offset, hex(in.pd.target).c_str());
  for (const CommitLane &lane : in.commit) {
    if (lane.valid) printf(" C%d@%d%s", lane.ftq_idx, lane.offset, lane.last ? "L" : "");
  }
  if (in.commit_count) printf(" n%d", in.commit_count);
  for (const RenameReq &req : in.rename) {
    if (req.valid) printf(" R%d@%d", req.ftq_idx, req.offset);
  }
  for (const RenameRsp &rsp : out.rename) {
    if (rsp.hit) printf(" H%s/%d", hex(rsp.value).c_str(), rsp.tag);
  }
  for (const LoadWb &wb : in.wb) {
    if (wb.valid) printf(" W%d=%s", wb.tag, hex(wb.value).c_str());
  }
  if (out.vflush_valid) printf(" VFLUSH %d@%d=%s", out.vflush.ftq_idx, out.vflush.offset, hex(out.vflush.value).c_str());
  printf("\n");
}

void Phase::reset_cycles(int low_cycles) {
  model_.reset();
  core_.reset();
  apb_.reset();
  race_.reset();

  // Hold reset, then two cycles for the synchronizer
  for (int i = 0; i < low_cycles + 2; i++) {
    PortsIn in;
    in.rst_n = i >= low_cycles;
    in.boot_addr = core_.boot_addr();
    if (spec_.junk_in_reset) {
      in.fetch_ready = rng_() & 1;
      in.be_valid = rng_() & 1;
      in.be.ftq_idx = static_cast<int>(rng_() % kFtqDepth);
      in.be.target = rng_() & kVaMask & ~1ull;
      in.pd_valid = rng_() & 1;
      in.pd.ftq_idx = static_cast<int>(rng_() % kFtqDepth);
      in.commit[0].valid = rng_() & 1;
      in.commit[0].ftq_idx = static_cast<int>(rng_() % kFtqDepth);
      in.commit[0].last = true;
      in.commit_count = in.commit[0].valid ? 1 : 0;
      in.rename[0] = RenameReq{true, static_cast<int>(rng_() % kFtqDepth), 0};
      in.wb[0] = LoadWb{true, static_cast<int>(rng_() % 64), rng_()};
      in.apb.psel = true;
      in.apb.penable = i & 1;
    }
    PortsOut out;
    dut_.drive(in, out);
    // Verilator applies an asynchronous reset on its edge, and a synchronized reset that starts
    // low from random state has none before the first clock, so the power-on cycle is not checked
    bool power_on = cycle_ == 0;
    if (!power_on && (out.fetch_valid || out.flush_valid || out.vflush_valid || out.apb.pready)) {
      log_.error(cycle_, std::string("an output is active while the block is in reset:") +
                             (out.fetch_valid ? " fetch_valid_o" : "") + (out.flush_valid ? " fetch_flush_valid_o" : "") +
                             (out.vflush_valid ? " vflush_valid_o" : "") + (out.apb.pready ? " pready" : ""));
    }
    dut_.clock();
    cycle_++;
  }
  model_.boot_known = true;
  model_.boot_addr = core_.boot_addr();
  first_cycle_ = true;
  out_of_reset_ = cycle_;
}

void Phase::configure() {
  uint32_t ctrl = (regs_.ctrl_reset & ~spec_.ctrl_clear) | spec_.ctrl_set;
  if (spec_.predictors_off) ctrl &= ~regs_.ctrl_predictors;
  if (!gate_on_) ctrl &= ~regs_.ctrl_gate;
  ctrl_now_ = ctrl;

  // Write CTRL even when it keeps its reset value, so that runs compared with
  // each other (gating on and off) see the same stimulus cycle for cycle
  core_.hold_commits = true;
  apb_.write(regs_.ctrl, ctrl, [this](uint32_t, bool error) {
    if (error) log_.error(cycle_, "CTRL write answered with PSLVERR");
    core_.hold_commits = false;
  });
}

void Phase::inject_ignored(PortsIn &in) {
  if (in.be_valid || in.pd_valid || cycle_ % 17 != 0) return;
  if (!model_.awaiting_redirect()) {
    int idx = -1;
    for (int tries = 0; tries < 8 && idx < 0; tries++) {
      int candidate = static_cast<int>(rng_() % kFtqDepth);
      if (model_.not_in_flight(candidate)) idx = candidate;
    }
    if (idx < 0) return;
    if (rng_() & 1) {
      in.be_valid = true;
      in.be = BeRedirect{};
      in.be.ftq_idx = idx;
      in.be.target = 0x40;
    } else {
      in.pd_valid = true;
      in.pd = PdRedirect{};
      in.pd.ftq_idx = idx;
    }
    ignored_sent_++;
  }
}

void Phase::full_ftq_step(PortsIn &in) {
  // Fill the queue by holding commits, redirect to the youngest of 47 blocks,
  // then to the youngest of 48, which must wait for the first retire
  switch (full_state_) {
    case 0:
      if (cycle_ % 2000 == 1000) {
        core_.hold_commits = true;
        full_state_ = 1;
        full_wait_ = cycle_;
      }
      break;
    case 1:
      if (model_.in_flight() == kFtqAllocLimit && !model_.awaiting_redirect() &&
          core_.redirect_youngest(cycle_, in)) {
        full_state_ = 2;
        full_wait_ = cycle_;
      } else if (cycle_ > full_wait_ + 3000) {
        full_state_ = 4;
        full_wait_ = cycle_;
      }
      break;
    case 2:
      if (model_.in_flight() == kFtqDepth && !model_.awaiting_redirect() &&
          core_.redirect_youngest(cycle_, in)) {
        youngest_second_++;
        full_state_ = 3;
        full_wait_ = cycle_;
      } else if (cycle_ > full_wait_ + 50) {
        full_state_ = 4;
        full_wait_ = cycle_;
      }
      break;
    case 3:
      // Hold commits a while so that the corrected block has to wait
      if (cycle_ > full_wait_ + 12) {
        core_.hold_commits = false;
        full_state_ = 4;
        full_wait_ = cycle_;
      }
      break;
    default:
      core_.hold_commits = false;
      if (cycle_ > full_wait_ + 20) full_state_ = 0;
      break;
  }
}

void Phase::tick() {
  PortsIn in;
  in.rst_n = true;
  in.boot_addr = core_.boot_addr();
  bool full_active = spec_.full_ftq && full_state_ >= 2 && full_state_ <= 4;
  core_.no_redirects = full_active || first_cycle_;

  // Show the core this cycle's outputs before it chooses its inputs. No output
  // depends on an input of the same cycle, so a first drive gives them.
  if (core_.reads_outputs() && !first_cycle_) {
    PortsOut early;
    dut_.drive(in, early);
    core_.peek(early);
  }
  core_.decide(cycle_, in);
  if (cycle_ == release_cycle_) in.fetch_ready = true;
  if (spec_.full_ftq) full_ftq_step(in);
  if (spec_.ignored && !core_.finished()) inject_ignored(in);
  if (spec_.redirect_race && !core_.finished() && !first_cycle_) race_.inject(cycle_, in, model_);
  if (spec_.stray_writebacks && !core_.finished() && cycle_ % 13 == 0) core_.stray_writeback(in);
  apb_.drive(in.apb);

  PortsOut out;
  if (first_cycle_) {
    dut_.drive(in, out);
    if (!out.fetch_valid) {
      log_.error(cycle_, "no block on the fetch port in the first cycle after reset");
    } else if (spec_.first_cycle) {
      core_.first_cycle_accesses(cycle_, out, in);
      first_cycle_ok_++;
    }
  }
  dut_.drive(in, out);
  if (cycle_ == release_cycle_) {
    if (out.fetch_valid) {
      figures_["release_transfer"] = 1;
    } else {
      log_.error(cycle_, "no block on the fetch port in the first cycle after the stall");
    }
  }
  if (verbose_) print_cycle(in, out);
  if (reference_) watch_reference();
  if (spec_.redirect_race) race_.before_step(cycle_, in, out, model_);
  model_.step(cycle_, in, out);
  if (spec_.redirect_race) race_.after_step(model_);
  core_.observe(cycle_, in, out);
  apb_.sample(cycle_, out.apb);
  dut_.clock();
  cycle_++;
  first_cycle_ = false;
}

void Phase::sample(const std::string &name, uint32_t addr, std::map<std::string, Sample> &into) {
  apb_.read(addr, [this, name, &into](uint32_t data, bool error) {
    if (error) log_.error(cycle_, name + " read answered with PSLVERR");
    into[name] = Sample{data, cycle_ - 1};
  });
}

// Stall fetch in mid-traffic, let the core drain and the FTQ fill, then
// sample the counters twice and release the stall
void Phase::idle_step(uint64_t now) {
  auto read_all = [this](std::map<std::string, Sample> &into) {
    for (const char *name : kIdleCounters) sample(name, regs_.counter_addr(name), into);
    sample("status", SBP_STATUS, into);
  };
  uint64_t end = idle_start_ + spec_.stall_length;
  switch (idle_state_) {
    case 0:
      if (now == spec_.stall_at) {
        core_.stall_fetch = true;
        idle_start_ = cycle_;
        idle_state_ = 1;
        printf("  fetch stalled at cycle %" PRIu64 " for %" PRIu64 " cycles\n", cycle_, spec_.stall_length);
      }
      break;
    case 1:
      if (core_.drained() && apb_.idle()) {
        figures_["idle_drained_after"] = static_cast<double>(cycle_ - idle_start_);
        idle_wait_ = cycle_;
        idle_state_ = 2;
      } else if (cycle_ > idle_start_ + spec_.stall_length / 2) {
        log_.error(cycle_, std::string("the core still had work half way through the fetch stall") +
                               (model_.awaiting_redirect() ? " (a redirect awaits its flush)" : ""));
        core_.describe(6);
        idle_state_ = 4;
      }
      break;
    case 2:
      // Wait for STATUS.IDLE (the FTQ is full and S1 holds)
      if (!apb_.idle() || cycle_ < idle_wait_) break;
      if (cycle_ > idle_start_ + spec_.stall_length / 2) {
        log_.error(cycle_, "STATUS.IDLE was not set half way through the fetch stall");
        idle_state_ = 4;
        break;
      }
      apb_.read(SBP_STATUS, [this](uint32_t data, bool error) {
        if (error) log_.error(cycle_, "STATUS read answered with PSLVERR");
        if (data & SBP_STATUS_IDLE) {
          figures_["idle_full_after"] = static_cast<double>(cycle_ - idle_start_);
          idle_state_ = 6;
          idle_wait_ = cycle_ + 40;
        } else {
          idle_wait_ = cycle_ + 4;
        }
      });
      idle_wait_ = ~0ull;
      break;
    case 6:
      // Let S2 to S5 drain and the one-cycle holds of the clock groups run out
      if (cycle_ >= idle_wait_) {
        read_all(idle_first_);
        idle_state_ = 3;
      }
      break;
    case 3:
      if (cycle_ + 24 >= end && apb_.idle()) {
        read_all(idle_last_);
        idle_state_ = 4;
      }
      break;
    case 4:
      if (cycle_ >= end) {
        core_.stall_fetch = false;
        release_cycle_ = cycle_;
        apb_.read(SBP_STATUS, [this](uint32_t, bool error) {
          if (error) log_.error(cycle_, "STATUS read in the first cycle after the stall answered with PSLVERR");
          figures_["release_apb"] = 1;
        });
        idle_state_ = 5;
      }
      break;
    default:
      break;
  }
}

// Write CMD.SWEEP at the planned cycles, and follow STATUS through every sweep
void Phase::sweep_step(uint64_t now) {
  switch (sweep_state_) {
    case 0:
      if (next_sweep_ < spec_.sweeps.size() && now >= spec_.sweeps[next_sweep_] && apb_.idle()) {
        next_sweep_++;
        sample("discard_before", regs_.counter_addr("update_discard"), sweep_samples_);
        apb_.write(SBP_CMD, SBP_CMD_SWEEP, [this](uint32_t, bool error) {
          if (error) log_.error(cycle_, "CMD write answered with PSLVERR");
          sweep_written_ = cycle_;
          sweep_poll_ = cycle_ + 3;
          sweep_blocks_ = core_.stats().committed_blocks;
          sweep_first_poll_ = true;
          printf("  CMD.SWEEP written at cycle %" PRIu64 "\n", cycle_);
        });
        sweep_state_ = 1;
      } else if (spec_.watch_first_sweep && now == 0) {
        // The sweep after reset started in the first cycle out of reset
        sweep_written_ = out_of_reset_ - 1;
        sweep_poll_ = cycle_;
        sweep_blocks_ = 0;
        sweep_first_poll_ = true;
        sample("discard_before", regs_.counter_addr("update_discard"), sweep_samples_);
        sweep_state_ = 1;
      }
      break;
    case 1:
      if (cycle_ < sweep_poll_ || !apb_.idle() || sweep_poll_ == 0) break;
      sweep_poll_ = 0;
      apb_.read(SBP_STATUS, [this](uint32_t data, bool error) {
        uint64_t captured = cycle_ - 1;
        if (error) log_.error(cycle_, "STATUS read answered with PSLVERR");
        bool busy = (data & SBP_STATUS_SWEEP_MASK) != 0;
        if (sweep_first_poll_) {
          sweep_first_poll_ = false;
          figures_["sweep_polls"]++;
          if ((data & SBP_STATUS_SWEEP_MASK) == SBP_STATUS_SWEEP_MASK) {
            figures_["sweep_seen_busy"]++;
          } else {
            log_.error(cycle_, "STATUS " + hex(data) + " early in a sweep, expected every sweep bit set");
          }
        }
        if (busy) {
          sweep_poll_ = cycle_ + 4;
          return;
        }
        uint64_t length = captured - sweep_written_;
        figures_["sweep_longest"] = std::max(figures_["sweep_longest"], static_cast<double>(length));
        uint64_t blocks = core_.stats().committed_blocks - sweep_blocks_;
        sample("discard_after", regs_.counter_addr("update_discard"), sweep_samples_);
        apb_.read(SBP_STATUS, [this, blocks](uint32_t, bool) {
          uint64_t rise = sweep_samples_["discard_after"].value - sweep_samples_["discard_before"].value;
          printf("  sweep ended: %" PRIu64 " blocks committed during it, UPDATE_DISCARD rose by %" PRIu64 "\n", blocks,
                 rise);
          if (blocks >= 10) {
            figures_["sweeps_with_traffic"]++;
            if (rise == 0) log_.error(cycle_, "no update was discarded during a sweep with blocks retiring");
          }
          figures_["sweeps_done"]++;
          sweep_state_ = 0;
        });
        sweep_state_ = 2;
      });
      break;
    default:
      break;
  }
}

// Count the redirects that reach the pipeline while an older block is in S4 or
// S5, and follow the victim of a TAGE allocation test
void Phase::watch_reference() {
  const ref::TopWires &wires = reference_->wires();
  if (wires.redirect.redirect_valid) {
    const ref::PipeCtrl &ctrl = wires.pipe.ctrl;
    int redirected = wires.redirect.redirect.ftq_idx;
    int tail = wires.pipe_in.ftq_tail;
    auto older = [redirected, tail](bool valid, int idx) {
      return valid && idx != redirected && !younger_than(idx, redirected, tail);
    };
    if (older(ctrl.s4_valid, ctrl.s4_idx) || older(ctrl.s5_valid, ctrl.s5_idx)) young_redirects_++;
  }
  if (spec_.watch_tage && victim_pc_) watch_tage(wires);
  if (spec_.watch) spec_.watch(trace_, *reference_, cycle_);
}

// A tagged row as the next lookup would see it: the update engine's buffered copy, else the macro
uint64_t Phase::tage_line(const ref::TopWires &wires, unsigned table, uint16_t idx) const {
  for (const ref::TageFwd &row : wires.upd.fwd.tage[table]) {
    if (row.valid && row.idx == idx) return row.line;
  }
  return reference_->tage().tage_row(table, idx % ref::TageBanks, idx / ref::TageBanks);
}

void Phase::watch_tage(const ref::TopWires &wires) {
  const ref::RefUpd &engine = reference_->upd();
  tage_.model = true;
  bool ageing = false;
  for (unsigned table = 0; table < ref::TageTables; table++) ageing = ageing || engine.ageing(table);
  if (engine.stats().ageing_starts > 0 && tage_.ageing_cycle == 0) {
    tage_.ageing_cycle = cycle_;
    printf("  usefulness ageing started at cycle %" PRIu64 " after %" PRIu64 " failed allocations\n", cycle_,
           engine.stats().failed_allocs);
  }
  tage_.failed_allocs = engine.stats().failed_allocs;
  tage_.ageing_starts = engine.stats().ageing_starts;

  // Victim records: the known conditional at the victim's offset
  const ref::UpdRecord &record = wires.upd_in.record;
  bool victim_block = window_base(record.start_pc) == window_base(victim_pc_) && record.start_pc <= victim_pc_;
  if (wires.upd_in.record_valid && record.meta_valid && victim_block) {
    unsigned offset = static_cast<unsigned>((victim_pc_ - window_base(victim_pc_)) >> 1);
    int pred_slot = -1;
    for (unsigned j = 0; j < ref::NumSlots && pred_slot < 0; j++) {
      const ref::SlotPred &slot = record.pred_slot[j];
      if (slot.valid && slot.kind == Kind::Cond && slot.offset == offset) pred_slot = static_cast<int>(j);
    }
    int taken = -1;
    for (const ref::SlotPred &slot : record.slot) {
      if (slot.valid && slot.kind == Kind::Cond && slot.offset == offset) taken = slot.taken ? 1 : 0;
    }
    const ref::TageMeta &meta = record.meta.tage;
    if (pred_slot >= 0 && taken >= 0) {
      unsigned j = static_cast<unsigned>(pred_slot);
      bool predicted = (meta.bim_ctr[j] >> 1) & 1;
      if (meta.provider[j] == 0 && predicted != (taken == 1)) {
        // Candidates: the first two tables without a hit
        tage_.victim_requests++;
        int candidates = 0;
        bool full = true;
        for (unsigned table = 0; table < ref::TageTables && candidates < 2; table++) {
          if ((meta.hit >> table) & 1) continue;
          candidates++;
          std::pair<unsigned, uint16_t> key{table, meta.idx[table]};
          victim_tags_[key] = meta.tag[table];
          uint64_t line = tage_line(wires, table, meta.idx[table]);
          if (!candidate_rows_.count(key)) candidate_rows_[key] = line;
          for (unsigned way = 0; way < ref::TageWays; way++) {
            ref::TageEntry entry = ref::unpack_tage_entry(line >> (ref::TageEntryBits * way));
            full = full && entry.valid && entry.useful > 0 && entry.tag != meta.tag[table];
          }
        }
        if (full && candidates > 0) tage_.victim_full++;
      }
      if (tage_.ageing_cycle) {
        for (unsigned table = 0; table < ref::TageTables; table++) {
          if (((meta.hit >> table) & 1) && candidate_rows_.count({table, meta.idx[table]})) {
            tage_.victim_hits_after++;
            break;
          }
        }
      }
    }
  }

  // Follow the candidate rows: another branch's useful falling by one outside
  // an ageing pass is the decay of a failed allocation
  for (auto &[key, last] : candidate_rows_) {
    uint64_t line = tage_line(wires, key.first, key.second);
    uint16_t victim_tag = victim_tags_[key];
    for (unsigned way = 0; way < ref::TageWays; way++) {
      ref::TageEntry before = ref::unpack_tage_entry(last >> (ref::TageEntryBits * way));
      ref::TageEntry now = ref::unpack_tage_entry(line >> (ref::TageEntryBits * way));
      bool same = before.valid && now.valid && before.tag == now.tag && now.tag != victim_tag;
      if (same && now.useful + 1 == before.useful && !ageing && !ageing_before_) tage_.decays++;
      if (now.valid && now.tag == victim_tag && tage_.ageing_cycle && !tage_.victim_entry_cycle) {
        tage_.victim_entry_cycle = cycle_;
        printf("  victim entry allocated in table %u set %u at cycle %" PRIu64 "\n", key.first, key.second, cycle_);
      }
    }
    last = line;
  }
  ageing_before_ = ageing;
}

// One random register access whose answer the register map fixes
void Phase::random_access() {
  auto expect = [this](uint32_t addr, bool check_data, uint32_t want, bool want_error) {
    apb_.read(addr, [this, addr, check_data, want, want_error](uint32_t data, bool error) {
      figures_["apb_random"]++;
      if (error != want_error) log_.error(cycle_, "read of " + hex(addr) + ": PSLVERR " + std::to_string(error));
      if (check_data && !error && data != want) {
        log_.error(cycle_, "read of " + hex(addr) + " returned " + hex(data) + ", expected " + hex(want));
      }
    });
  };
  auto write = [this](uint32_t addr, uint32_t data, uint32_t strb, bool want_error) {
    apb_.write(addr, data, [this, addr, want_error](uint32_t, bool error) {
      figures_["apb_random"]++;
      if (error != want_error) log_.error(cycle_, "write of " + hex(addr) + ": PSLVERR " + std::to_string(error));
    }, strb);
  };
  static const uint32_t unmapped[] = {0x008, 0x00c, 0x01c, 0x080, SBP_COUNTER_LO(SBP_NUM_COUNTERS), 0xffc};
  switch (rng_() % 10) {
    case 0: expect(regs_.id, true, regs_.id_value, false); break;
    case 1: expect(SBP_VERSION, true, SBP_VERSION_VALUE, false); break;
    case 2: expect(regs_.ctrl, true, ctrl_now_, false); break;
    case 3: expect(SBP_CMD, true, 0, false); break;
    case 4: expect(SBP_STATUS, false, 0, false); break;
    case 5: expect(SBP_COUNTER_LO(rng_() % SBP_NUM_COUNTERS) + 4 * (rng_() & 1), false, 0, false); break;
    case 6: expect(unmapped[rng_() % 6], false, 0, true); break;
    case 7: write(regs_.id, 0, 0xf, true); break;
    case 8: write(regs_.ctrl, ctrl_now_, 0xf, false); break;
    default: write(SBP_CMD, SBP_CMD_SWEEP | SBP_CMD_CLEAR, 0, false); break;
  }
}

void Phase::read_counters() {
  apb_.read(SBP_STATUS, [this](uint32_t data, bool error) {
    if (error) log_.error(cycle_, "STATUS read answered with PSLVERR");
    counters_["status"] = data;
  });
  for (const auto &[name, addr] : regs_.counters) {
    std::string key = name;
    apb_.read(addr, [this, key](uint32_t low, bool error) {
      if (error) log_.error(cycle_, "counter " + key + " read answered with PSLVERR");
      counters_[key] = low;

      // The setup phase, one cycle before this access phase, captured the count
      if (key == "cycle") cycle_expected_ = static_cast<double>(cycle_ - 1 - out_of_reset_);
    });
    apb_.read(addr + 4, [this, key](uint32_t high, bool error) {
      if (error) log_.error(cycle_, "counter " + key + " high word answered with PSLVERR");
      counters_[key] |= static_cast<uint64_t>(high) << 32;
    });
  }
}

void Phase::apb_checks() {
  auto expect = [this](uint32_t addr, uint32_t want, bool want_error, const std::string &what) {
    apb_.read(addr, [this, want, want_error, what](uint32_t data, bool error) {
      apb_checks_done_++;
      if (error != want_error) log_.error(cycle_, what + ": PSLVERR " + std::to_string(error));
      if (!want_error && data != want) {
        log_.error(cycle_, what + ": read " + hex(data) + ", expected " + hex(want));
      }
    });
  };
  auto write = [this](uint32_t addr, uint32_t data, uint32_t strb, bool want_error, const std::string &what) {
    apb_.write(addr, data, [this, want_error, what](uint32_t, bool error) {
      apb_checks_done_++;
      if (error != want_error) log_.error(cycle_, what + ": PSLVERR " + std::to_string(error));
    }, strb);
  };
  expect(regs_.id, regs_.id_value, false, "ID");
  expect(regs_.ctrl, regs_.ctrl_reset, false, "CTRL reset value");
  write(regs_.ctrl, regs_.ctrl_reset & ~regs_.ctrl_vp, 0xf, false, "CTRL write");
  expect(regs_.ctrl, regs_.ctrl_reset & ~regs_.ctrl_vp, false, "CTRL read back");
  write(regs_.ctrl, 0, 0x2, false, "CTRL byte write");
  expect(regs_.ctrl, regs_.ctrl_reset & ~regs_.ctrl_vp & 0xff, false, "CTRL after byte write");
  write(regs_.ctrl, regs_.ctrl_reset, 0xf, false, "CTRL restore");
  expect(regs_.unmapped, 0, true, "unmapped read");
  write(regs_.id, 0, 0xf, true, "ID write");
}

PhaseResult Phase::run() {
  PhaseResult result;
  reset_cycles(4);
  if (spec_.first_cycle) apb_.read(regs_.id, [this](uint32_t data, bool error) {
    if (error || data != regs_.id_value) log_.error(cycle_, "ID read in the first cycle after reset failed");
  });
  if (spec_.apb) apb_checks();
  configure();

  uint64_t start = cycle_;
  uint64_t limit = spec_.max_cycles;
  while (!core_.finished()) {
    if (next_reset_ < spec_.resets.size() && cycle_ - start == spec_.resets[next_reset_]) {
      next_reset_++;
      resets_done_++;
      printf("  reset asserted at cycle %" PRIu64 " after %zu instructions\n", cycle_, core_.commit_pos());
      reset_cycles(3);
      if (spec_.first_cycle) apb_.read(regs_.id, [this](uint32_t data, bool error) {
        if (error || data != regs_.id_value) log_.error(cycle_, "ID read in the first cycle after reset failed");
      });
      configure();
    }
    uint64_t now = cycle_ - start;
    if (spec_.stall_length > 0) idle_step(now);
    if (!spec_.sweeps.empty() || spec_.watch_first_sweep) sweep_step(now);
    if (spec_.apb_step) spec_.apb_step(now, apb_, core_.stats());
    if (spec_.hold_fetch) core_.stall_fetch = spec_.hold_fetch(now);
    bool stalling = idle_state_ >= 1 && idle_state_ != 5;
    if (spec_.apb_traffic > 0 && !stalling && sweep_state_ == 0 && apb_.idle() &&
        static_cast<double>(rng_() % 1000000) < spec_.apb_traffic * 1000000.0) {
      random_access();
    }
    tick();
    if (core_.hung(cycle_)) {
      log_.error(cycle_, "watchdog: no instruction committed for " + std::to_string(spec_.core.watchdog) +
                             " cycles (committed " + std::to_string(core_.commit_pos()) + " of " +
                             std::to_string(trace_.insts.size()) + ")");
      core_.describe(4);
      break;
    }
    if (cycle_ - start > limit) {
      log_.error(cycle_, "cycle limit reached");
      break;
    }
    if (dut_.failed()) {
      log_.error(cycle_, "the run stopped on a design assertion or a reference model mismatch");
      break;
    }
    if ((cycle_ - start) % 50000 == 0) {
      printf("  cycle %" PRIu64 ": %zu of %zu instructions committed\n", cycle_ - start,
             core_.commit_pos(), trace_.insts.size());
      fflush(stdout);
    }
  }
  result.finished = core_.finished();
  if (spec_.stall_length > 0 && idle_state_ != 5) log_.error(cycle_, "the run ended before the fetch stall was released");
  if (spec_.sweeps.size() > next_sweep_ || sweep_state_ != 0) log_.error(cycle_, "the run ended before every sweep was followed");

  // Drain until the queue is full of blocks past the trace end, so that
  // lookups and SRAM reads stop before the counters are read
  for (int i = 0; i < 200; i++) tick();
  core_.quiet = true;
  for (int i = 0; i < 20; i++) tick();
  read_counters();
  uint64_t guard = cycle_ + 4000;
  while (!apb_.idle() && cycle_ < guard) tick();
  if (!apb_.idle()) log_.error(cycle_, "APB reads did not finish");

  // Read the event counters again, since a change means the first reads were not at a quiet point
  std::map<std::string, uint64_t> again;
  for (const auto &[name, addr] : regs_.counters) {
    if (name == "cycle" || name == "idle" || name.rfind("gated_", 0) == 0) continue;
    std::string key = name;
    apb_.read(addr, [&again, key](uint32_t low, bool) { again[key] = low; });
  }
  guard = cycle_ + 4000;
  while (!apb_.idle() && cycle_ < guard) tick();
  if (!apb_.idle()) log_.error(cycle_, "APB reads did not finish");
  for (const auto &[name, low] : again) {
    uint64_t first = counters_[name] & 0xffffffffull;
    if (low != first) {
      log_.error(cycle_, "counter " + name + " moved from " + std::to_string(first) + " to " + std::to_string(low) +
                             " with all port traffic stopped");
    }
  }
  core_.quiet = false;

  const CoreStats &c = core_.stats();
  const PortStats &p = model_.stats();
  Stats &s = result.stats;
  s["cycles"] = static_cast<double>(cycle_ - start);
  s["committed"] = static_cast<double>(c.committed);
  s["committed_blocks"] = static_cast<double>(c.committed_blocks);
  s["committed_loads"] = static_cast<double>(c.committed_loads);
  s["used_committed"] = static_cast<double>(c.used_committed);
  s["validated"] = static_cast<double>(c.validated);
  s["validated_correct"] = static_cast<double>(c.validated_correct);
  s["replays"] = static_cast<double>(c.replays);
  s["replay_after_commit"] = static_cast<double>(c.replay_after_commit);
  s["replay_after_last"] = static_cast<double>(c.replay_after_last);
  s["replay_mid_block"] = static_cast<double>(c.replay_mid_block);
  s["mispredict_cond"] = static_cast<double>(c.mispredict_cond);
  s["mispredict_other"] = static_cast<double>(c.mispredict_other);
  s["extra_redirects"] = static_cast<double>(c.extra_redirects);
  s["pd_sent"] = static_cast<double>(c.pd_sent);
  s["be_sent"] = static_cast<double>(c.be_sent);
  s["wrong_path_blocks"] = static_cast<double>(c.wrong_path_blocks);
  s["straddle_blocks"] = static_cast<double>(c.straddle_blocks);
  s["wb_squash_collisions"] = static_cast<double>(c.wb_squash_collisions);
  s["wb_squash_matching"] = static_cast<double>(c.wb_squash_matching);
  s["max_outstanding"] = static_cast<double>(c.max_outstanding);
  s["youngest_redirects"] = static_cast<double>(c.youngest_redirects);
  s["youngest_second"] = static_cast<double>(youngest_second_);
  s["override_flushes"] = static_cast<double>(p.override_flushes);
  s["redirects_checked"] = static_cast<double>(p.redirects_checked);
  s["redirects_uncertain"] = static_cast<double>(p.redirects_uncertain);
  s["ignored_expected"] = static_cast<double>(p.redirects_expected_ignored + p.uncertain_ignored);
  s["ignored_sent"] = static_cast<double>(ignored_sent_);
  s["pd_be_collisions"] = static_cast<double>(p.pd_be_collisions);
  s["latency_samples"] = static_cast<double>(p.latency_samples);
  s["latency_max"] = static_cast<double>(p.latency_max);
  s["latency_mean"] = p.latency_samples ? static_cast<double>(p.latency_sum) / static_cast<double>(p.latency_samples) : 0;
  s["latency_exempt"] = static_cast<double>(p.latency_exempt);
  s["full_ftq_redirects"] = static_cast<double>(p.full_ftq_redirects);
  s["full_first"] = static_cast<double>(p.full_first);
  s["full_second"] = static_cast<double>(p.full_second);
  s["full_second_checked"] = static_cast<double>(p.full_second_checked);
  s["pd_override_meetings"] = static_cast<double>(p.pd_override_meetings);
  s["meet_latency_max"] = static_cast<double>(p.meet_latency_max);
  s["meet_full"] = static_cast<double>(p.meet_full);
  s["wb_redirect_meetings"] = static_cast<double>(c.wb_redirect_meetings);
  s["redirects_past_hold"] = static_cast<double>(c.redirects_past_hold);
  s["stray_writebacks"] = static_cast<double>(c.stray_writebacks);
  s["offset15_plain"] = static_cast<double>(c.offset15_plain);
  s["offset15_continued"] = static_cast<double>(c.offset15_continued);
  s["rename_hits"] = static_cast<double>(p.rename_hits);
  s["wb_matched"] = static_cast<double>(p.wb_matched);
  s["wb_stray"] = static_cast<double>(p.wb_stray);
  s["vflush_cycles"] = static_cast<double>(p.vflush_cycles);
  s["be_accepted"] = static_cast<double>(p.be_accepted);
  s["pd_accepted"] = static_cast<double>(p.pd_accepted);
  s["model_mispredict_cond"] = static_cast<double>(p.mispredict_cond);
  s["model_mispredict_ind"] = static_cast<double>(p.mispredict_ind);
  s["model_mispredict_ret"] = static_cast<double>(p.mispredict_ret);
  s["model_mispredict_unsure"] = static_cast<double>(p.mispredict_unsure);
  s["first_transfers"] = static_cast<double>(p.first_transfers);
  s["cycle_expected"] = cycle_expected_;
  s["vflush_seen"] = static_cast<double>(p.vflush_seen);
  s["vflush_multi"] = static_cast<double>(p.vflush_multi);
  s["rename_repeats"] = static_cast<double>(p.rename_repeats);
  s["resets"] = resets_done_;
  s["first_cycle_ok"] = first_cycle_ok_;
  s["apb_checks"] = apb_checks_done_;
  s["window_unstalled"] = static_cast<double>(c.window_unstalled);
  s["window_blocks"] = static_cast<double>(c.window_blocks);
  s["window_transfers"] = static_cast<double>(c.window_transfers);
  s["throughput"] = c.window_unstalled ? static_cast<double>(c.window_blocks) / static_cast<double>(c.window_unstalled) : 0;
  s["transfer_rate"] = c.window_unstalled ? static_cast<double>(c.window_transfers) / static_cast<double>(c.window_unstalled) : 0;
  uint64_t max_ret_miss = 0;
  for (const auto &[pc, count] : c.target_miss_by_pc) {
    const StaticInst *code = trace_.lookup(pc);
    if (code && code->kind == Kind::Ret) max_ret_miss = std::max(max_ret_miss, count);
  }
  s["max_return_misses_one_pc"] = static_cast<double>(max_ret_miss);
  s["max_inflight_at_flush"] = static_cast<double>(c.max_inflight_at_flush);
  uint64_t span = c.last_commit_cycle >= spec_.core.measure_from ? c.last_commit_cycle - spec_.core.measure_from + 1 : 0;
  s["window_load_rate"] = span ? static_cast<double>(c.window_loads) / static_cast<double>(span) : 0;
  s["window_commit_cycles"] = static_cast<double>(span);
  for (const auto &[name, value] : figures_) s[name] = value;
  if (spec_.redirect_race) race_.report(s);
  if (spec_.stall_length > 0 && idle_first_.size() == 9 && idle_last_.size() == 9) {
    for (const char *name : kIdleCounters) {
      s[std::string("idle_delta_") + name] = static_cast<double>(idle_last_[name].value - idle_first_[name].value);
      s[std::string("idle_span_") + name] = static_cast<double>(idle_last_[name].captured - idle_first_[name].captured);
    }
    s["idle_status_first"] = static_cast<double>(idle_first_["status"].value);
    s["idle_status_last"] = static_cast<double>(idle_last_["status"].value);
  }
  s["young_redirects"] = static_cast<double>(young_redirects_);
  s["early_resolved"] = static_cast<double>(c.early_resolved);
  s["override_redirects"] = static_cast<double>(c.override_redirects);
  s["waiting_redirects"] = static_cast<double>(c.waiting_redirects);
  s["waiting_first"] = static_cast<double>(c.waiting_first);
  s["waiting_not_taken"] = static_cast<double>(c.waiting_not_taken);
  s["be_resent"] = static_cast<double>(p.be_resent);
  s["be_waiting"] = static_cast<double>(p.be_waiting);
  s["short_not_taken"] = static_cast<double>(p.short_not_taken);
  s["flush_kept"] = static_cast<double>(p.flush_kept);
  s["fetch_stall_cycles"] = static_cast<double>(c.fetch_stall_cycles);
  s["commit_stall_cycles"] = static_cast<double>(c.commit_stall_cycles);
  result.tage = tage_;
  result.counters = counters_;
  result.core = c;
  return result;
}

bool load_program(const std::string &named, const std::string &trace_dir, uint64_t seed, uint64_t max_insts,
                  Trace &trace) {
  std::string error;
  std::string program = named;
  if (program.rfind("trace:", 0) == 0) program = trace_dir + "/" + program.substr(6) + ".trace";
  if (program.find('/') != std::string::npos || program.find(".trace") != std::string::npos) {
    trace.name = program.substr(program.find_last_of('/') + 1);
    if (!trace.load(program, error)) {
      printf("ERROR %s\n", error.c_str());
      return false;
    }
  } else if (!make_synthetic(program, seed, trace)) {
    printf("ERROR unknown program %s\n", program.c_str());
    return false;
  }
  if (max_insts && trace.insts.size() > max_insts) trace.insts.resize(max_insts);
  return true;
}

std::vector<std::string> workload_traces(const std::string &dir) {
  std::vector<std::string> found;
  DIR *handle = opendir(dir.c_str());
  if (!handle) return found;
  while (dirent *entry = readdir(handle)) {
    std::string name = entry->d_name;
    if (name.size() > 6 && name.substr(name.size() - 6) == ".trace") found.push_back(dir + "/" + name);
  }
  closedir(handle);
  std::sort(found.begin(), found.end());
  return found;
}

double per_thousand(double count, double base) { return base > 0 ? 1000.0 * count / base : 0; }

// Each counter against the definition in the register map, from the harness and the model
std::vector<std::string> check_counters(const PhaseResult &result, const std::vector<std::string> &only) {
  std::vector<std::string> problems;
  const Stats &s = result.stats;
  auto skipped = [&only](const std::string &name) {
    return !only.empty() && std::find(only.begin(), only.end(), name) == only.end();
  };
  auto exact = [&](const std::string &name, double want, const std::string &meaning) {
    if (skipped(name)) return;
    double seen = counter_of(result, name);
    if (seen != want) {
      problems.push_back(name + " counter " + std::to_string(static_cast<int64_t>(seen)) + ", expected " +
                         std::to_string(static_cast<int64_t>(want)) + " (" + meaning + ")");
    }
  };
  auto range = [&](const std::string &name, double low, double high, const std::string &meaning) {
    if (skipped(name)) return;
    double seen = counter_of(result, name);
    if (seen < low || seen > high) {
      problems.push_back(name + " counter " + std::to_string(static_cast<int64_t>(seen)) + ", expected " +
                         std::to_string(static_cast<int64_t>(low)) + " to " +
                         std::to_string(static_cast<int64_t>(high)) + " (" + meaning + ")");
    }
  };
  double unsure = s.at("model_mispredict_unsure");
  exact("committed", s.at("committed"), "instructions the harness committed");
  exact("redirect_ignored", s.at("ignored_expected"), "redirects and corrections for indexes not in flight");
  exact("redirect_backend", s.at("be_accepted"), "accepted backend redirects");
  exact("redirect_predecode", s.at("pd_accepted"), "accepted predecode corrections");
  range("mispredict_cond", s.at("model_mispredict_cond"), s.at("model_mispredict_cond") + unsure,
        "accepted backend redirects of a conditional branch that differ from the fetched prediction");
  range("mispredict_ind", s.at("model_mispredict_ind"), s.at("model_mispredict_ind") + unsure,
        "the same for indirect jumps and calls");
  range("mispredict_ret", s.at("model_mispredict_ret"), s.at("model_mispredict_ret") + unsure,
        "the same for returns");
  exact("vp_used", s.at("rename_hits"), "rename answers with hit, every lane and every repeat");
  exact("vp_correct", s.at("wb_matched"), "writebacks whose value matched the value handed out with their tag");
  exact("vp_flush", s.at("vflush_cycles"), "cycles with a value flush request");
  exact("cycle", s.at("cycle_expected"), "cycles out of reset before the capture cycle");
  range("lookup", s.at("first_transfers"), 1e18, "at least one lookup for every block transferred");
  range("override", s.at("override_flushes"), 1e18, "at least one override for every override flush");
  range("idle", 0, counter_of(result, "cycle"), "at most the cycle count");
  for (const char *name : {"gated_pipe", "gated_table", "gated_upd", "gated_vp", "gated_vpv"}) {
    range(name, 0, counter_of(result, "cycle"), "at most the cycle count");
  }
  double parts = 0;
  for (const char *name : {"sram_rd_btb", "sram_rd_bim", "sram_rd_tage", "sram_rd_ittage", "sram_rd_vp",
                           "sram_rd_update", "sram_rd_ftq"}) {
    parts += counter_of(result, name);
  }
  exact("sram_rd_total", parts, "sum of the seven SRAM read counters");
  return problems;
}

struct ProgramRow {
  std::string name;
  double inst_on = 0, inst_off = 0;
  double sram_on = 0, sram_off = 0;
  double miss_on = 0, miss_off = 0;
  double loads = 0, used = 0, validated = 0, correct = 0;
  double drops_on = 0, drops_off = 0, blocks_on = 0, blocks_off = 0;
  double throughput = 0;
  double latency_max = 0;
  double sram_ratio() const {
    return sram_off > 0 && inst_on > 0 ? (sram_on / inst_on) / (sram_off / inst_off) : -1;
  }
  double miss_rise() const {
    double on = per_thousand(miss_on, inst_on);
    double off = per_thousand(miss_off, inst_off);
    return off > 0 ? (on - off) / off : (on > 0 ? 1.0 : 0.0);
  }
};

ProgramRow program_row(const std::string &name, const PhaseResult &on, const PhaseResult &off) {
  ProgramRow row;
  row.name = name;
  row.inst_on = on.stats.at("committed");
  row.inst_off = off.stats.at("committed");
  row.sram_on = counter_of(on, "sram_rd_total");
  row.sram_off = counter_of(off, "sram_rd_total");
  row.miss_on = on.stats.at("mispredict_cond");
  row.miss_off = off.stats.at("mispredict_cond");
  std::vector<const PhaseResult *> runs = {&on};
  if (&off != &on) runs.push_back(&off);
  for (const PhaseResult *run : runs) {
    row.loads += run->stats.at("committed_loads");
    row.used += run->stats.at("used_committed");
    row.validated += run->stats.at("validated");
    row.correct += run->stats.at("validated_correct");
    row.latency_max = std::max(row.latency_max, run->stats.at("latency_max"));
  }
  row.drops_on = counter_of(on, "update_drop");
  row.drops_off = counter_of(off, "update_drop");
  row.blocks_on = on.stats.at("committed_blocks");
  row.blocks_off = off.stats.at("committed_blocks");
  row.throughput = on.stats.at("throughput");
  return row;
}

// One table for the whole program set; the set totals carry the limits
std::vector<std::string> print_results(const std::string &test, Target target, const std::vector<ProgramRow> &rows) {
  std::vector<std::string> problems;
  ProgramRow all;
  all.name = "whole set";
  for (const ProgramRow &row : rows) {
    all.inst_on += row.inst_on;
    all.inst_off += row.inst_off;
    all.sram_on += row.sram_on;
    all.sram_off += row.sram_off;
    all.miss_on += row.miss_on;
    all.miss_off += row.miss_off;
    all.loads += row.loads;
    all.used += row.used;
    all.validated += row.validated;
    all.correct += row.correct;
    all.drops_on += row.drops_on;
    all.drops_off += row.drops_off;
    all.blocks_on += row.blocks_on;
    all.blocks_off += row.blocks_off;
    all.latency_max = std::max(all.latency_max, row.latency_max);
  }
  printf("\nResults (make test-%s)\n", test.c_str());
  if (target == Target::ValueAccuracy) {
    printf("%-22s %9s %9s %9s %9s %9s %8s\n", "program", "insts", "loads", "used", "validated", "cover%", "acc%");
    auto line = [](const ProgramRow &row) {
      printf("%-22s %9.0f %9.0f %9.0f %9.0f %9.2f %8.3f\n", row.name.c_str(), row.inst_on, row.loads, row.used,
             row.validated,
             row.loads > 0 ? 100.0 * row.used / row.loads : 0,
             row.validated > 0 ? 100.0 * row.correct / row.validated : 0);
    };
    for (const ProgramRow &row : rows) line(row);
    line(all);
    printf("Limit on the whole set: at least 99.5%% of validated predictions correct. Coverage is reported only.\n\n");
    double accuracy = all.validated > 0 ? all.correct / all.validated : 0;
    if (all.validated <= 0) problems.push_back("no value prediction was used over the set");
    else if (accuracy < 0.995) problems.push_back("value accuracy below 99.5% over the set");
    return problems;
  }
  printf("%-22s %9s %8s %8s %6s %8s %8s %7s %8s %7s %7s %4s\n", "program", "insts", "rd/ki on", "rd/ki off", "ratio",
         "cond on", "cond off", "mpki on", "mpki off", "rise%", "drop/kb", "lat");
  auto line = [](const ProgramRow &row) {
    printf("%-22s %9.0f %8.1f %8.1f %6.3f %8.0f %8.0f %7.3f %8.3f %7.2f %7.2f %4.0f\n", row.name.c_str(), row.inst_on,
           per_thousand(row.sram_on, row.inst_on), per_thousand(row.sram_off, row.inst_off), row.sram_ratio(),
           row.miss_on, row.miss_off, per_thousand(row.miss_on, row.inst_on), per_thousand(row.miss_off, row.inst_off),
           100.0 * row.miss_rise(), per_thousand(row.drops_on + row.drops_off, row.blocks_on + row.blocks_off),
           row.latency_max);
  };
  for (const ProgramRow &row : rows) line(row);
  line(all);
  if (target == Target::PowerReads) {
    printf("Limit on the whole set: gated SRAM reads per 1,000 instructions at most 50%% of ungated. "
           "Per-program ratios and misprediction figures are reported only.\n\n");
    if (all.sram_ratio() < 0) problems.push_back("whole set: SRAM read counters missing or zero");
    else if (all.sram_ratio() > 0.5) problems.push_back("whole set: gated SRAM reads above 50% of ungated");
  } else if (target == Target::PowerMispredict) {
    printf("Limit on the whole set: conditional mispredictions per 1,000 instructions at most 1%% higher with gating. "
           "Per-program rises and read figures are reported only.\n\n");
    if (all.miss_off <= 0) problems.push_back("whole set: no conditional misprediction in the ungated runs");
    else if (all.miss_rise() > 0.01) problems.push_back("whole set: conditional mispredictions rise by more than 1% with gating");
  }
  return problems;
}

}  // namespace

int run_test(const TestSpec &spec, Dut &dut, const std::string &trace_dir) {
  Log log;
  RegMap regs = register_map();
  int failures = 0;
  auto fail = [&failures](const std::string &text) {
    printf("FAIL %s\n", text.c_str());
    failures++;
  };

  std::vector<std::string> programs = spec.programs;
  if (programs.size() == 1 && programs[0] == "workloads") {
    programs = workload_traces(trace_dir);
    if (programs.empty()) {
      fail("no traces in " + trace_dir + " (run make traces)");
      return failures;
    }
  }

  Stats totals;
  std::vector<ProgramRow> rows;
  uint64_t program_seed = spec.seed;
  for (const std::string &program : programs) {
    Trace trace;
    if (!load_program(program, trace_dir, program_seed++, spec.max_insts, trace)) {
      fail("cannot load " + program);
      continue;
    }
    printf("%s: program %s, %zu instructions\n", spec.name.c_str(), trace.name.c_str(), trace.insts.size());
    fflush(stdout);

    std::vector<bool> gates = spec.gate_compare ? std::vector<bool>{true, false} : std::vector<bool>{true};
    std::vector<PhaseResult> results;
    for (bool gate : gates) {
      int errors_before = log.errors();
      Phase phase(dut, trace, spec, log, regs, gate, spec.seed * 7919 + program_seed);
      PhaseResult result = phase.run();
      const Stats &s = result.stats;
      printf("  %s gating %s: %.0f cycles, %.0f instructions, %.0f blocks, errors %d\n", trace.name.c_str(),
             gate ? "on" : "off", s.at("cycles"), s.at("committed"), s.at("committed_blocks"),
             log.errors() - errors_before);
      printf("    redirects: backend %.0f (cond %.0f, other %.0f, extra %.0f, replay %.0f), predecode %.0f, "
             "override flushes %.0f, collisions %.0f\n",
             s.at("be_sent"), s.at("mispredict_cond"), s.at("mispredict_other"), s.at("extra_redirects"),
             s.at("replays"), s.at("pd_sent"), s.at("override_flushes"), s.at("pd_be_collisions"));
      printf("    mispredictions seen by the model: cond %.0f, indirect %.0f, return %.0f, unsure %.0f\n",
             s.at("model_mispredict_cond"), s.at("model_mispredict_ind"), s.at("model_mispredict_ret"),
             s.at("model_mispredict_unsure"));
      printf("    redirect latency: %.0f samples, mean %.2f, max %.0f, exempt %.0f; corrections meeting an override "
             "with 48 in flight %.0f\n",
             s.at("latency_samples"), s.at("latency_mean"), s.at("latency_max"), s.at("latency_exempt"),
             s.at("meet_full"));
      printf("    values: %.0f loads committed, %.0f used (coverage %.2f%%), %.0f validated, %.0f correct "
             "(accuracy %.3f%%), flush requests %.0f\n",
             s.at("committed_loads"), s.at("used_committed"),
             s.at("committed_loads") > 0 ? 100.0 * s.at("used_committed") / s.at("committed_loads") : 0,
             s.at("validated"), s.at("validated_correct"),
             s.at("validated") > 0 ? 100.0 * s.at("validated_correct") / s.at("validated") : 0,
             s.at("vflush_seen"));
      printf("    fetch: %.3f committed blocks and %.3f transfers per unstalled cycle\n", s.at("throughput"),
             s.at("transfer_rate"));
      if (!result.counters.empty()) {
        printf("    counters:");
        for (const auto &[name, value] : result.counters) printf(" %s=%" PRIu64, name.c_str(), value);
        printf("\n");
      }
      if (!result.finished) fail(trace.name + ": did not commit the whole trace");
      if (spec.min_throughput > 0) {
        printf("  %s: %.3f fetch blocks per unstalled cycle from cycle %" PRIu64 " (limit %.2f)\n", trace.name.c_str(),
               s.at("throughput"), spec.core.measure_from, spec.min_throughput);
        if (s.at("throughput") < spec.min_throughput) fail(trace.name + ": fetch blocks per unstalled cycle below the limit");
      }
      results.push_back(result);
      for (const auto &[name, value] : s) {
        bool peak = name.find("max") != std::string::npos;
        totals[name] = peak ? std::max(totals[name], value) : totals[name] + value;
      }
      fflush(stdout);
    }

    // Compare every counter with its definition in the register map
    if (!spec.resets.empty()) {
      printf("  counters not compared: the run contains resets\n");
    } else {
      if (!spec.counters_only.empty()) printf("  counters compared: only those the device models\n");
      for (size_t run = 0; run < results.size(); run++) {
        std::string where = trace.name + (run ? " (gating off)" : "") + ": ";
        for (const std::string &problem : check_counters(results[run], spec.counters_only)) fail(where + problem);

        // Expect no SRAM read, because the CTRL write lands inside the reset sweep
        if (spec.predictors_off && spec.counters_only.empty()) {
          for (const char *name : {"sram_rd_btb", "sram_rd_bim", "sram_rd_tage", "sram_rd_ittage", "sram_rd_vp"}) {
            double seen = counter_of(results[run], name);
            if (seen != 0) {
              fail(where + name + " counter " + std::to_string(static_cast<int64_t>(seen)) +
                   ", expected 0 (every table disabled in CTRL)");
            }
          }
        }
      }
    }

    // Fetch stall and sweep figures
    for (size_t run = 0; run < results.size(); run++) {
      const Stats &s = results[run].stats;
      std::string where = trace.name + (run ? " (gating off)" : "") + ": ";
      auto figure = [&s](const char *name) {
        auto found = s.find(name);
        return found == s.end() ? -1.0 : found->second;
      };
      if (spec.stall_length > 0) {
        // Each group's gated count must follow CTRL.CLK_FORCE over the quiet window
        bool forced = (spec.ctrl_set & SBP_CTRL_CLK_FORCE) != 0;
        uint32_t want_clocks = forced ? SBP_STATUS_CLK_MASK : 0;
        printf("  %sdrained %.0f and STATUS.IDLE seen %.0f cycles into the stall; over %.0f quiet cycles: %.0f SRAM reads, %.0f lookups, "
               "IDLE rose by %.0f; STATUS %s then %s\n",
               where.c_str(), figure("idle_drained_after"), figure("idle_full_after"), figure("idle_span_idle"), figure("idle_delta_sram_rd_total"),
               figure("idle_delta_lookup"), figure("idle_delta_idle"), hex(static_cast<uint64_t>(figure("idle_status_first"))).c_str(),
               hex(static_cast<uint64_t>(figure("idle_status_last"))).c_str());
        if (figure("idle_span_idle") < 0) {
          fail(where + "the counters were not sampled during the stall");
        } else {
          if (figure("idle_delta_sram_rd_total") != 0) fail(where + "SRAM reads during the fetch stall");
          if (figure("idle_delta_lookup") != 0) fail(where + "lookups during the fetch stall");
          if (figure("idle_delta_idle") != figure("idle_span_idle")) fail(where + "IDLE did not count every cycle of the stall");
          for (double status : {figure("idle_status_first"), figure("idle_status_last")}) {
            uint32_t bits = static_cast<uint32_t>(status);
            if (!(bits & SBP_STATUS_IDLE)) fail(where + "STATUS.IDLE clear during the stall");
            if ((bits & SBP_STATUS_CLK_MASK) != want_clocks) {
              fail(where + "STATUS clock enables " + hex(bits & SBP_STATUS_CLK_MASK) + " during the stall, expected " +
                   hex(want_clocks));
            }
          }
          for (const char *group : {"gated_pipe", "gated_table", "gated_upd", "gated_vp", "gated_vpv"}) {
            double delta = figure((std::string("idle_delta_") + group).c_str());
            double span = figure((std::string("idle_span_") + group).c_str());
            printf("  %s%s rose by %.0f in %.0f cycles (expected %.0f)\n", where.c_str(), group, delta, span, forced ? 0 : span);
            if (delta != (forced ? 0 : span)) fail(where + group + " did not follow the idle clock rule");
          }
        }
        if (figure("release_transfer") != 1) fail(where + "no transfer in the first cycle after the stall");
        if (figure("release_apb") != 1) fail(where + "the APB read started in the first cycle after the stall did not finish");
      }
      if (!spec.sweeps.empty() || spec.watch_first_sweep) {
        printf("  %ssweeps followed %.0f, seen busy at once %.0f, with retiring blocks %.0f, longest %.0f cycles "
               "from the write (limit 272)\n",
               where.c_str(), figure("sweeps_done"), figure("sweep_seen_busy"), figure("sweeps_with_traffic"),
               figure("sweep_longest"));
        double expected = static_cast<double>(spec.sweeps.size()) + (spec.watch_first_sweep ? 1 : 0);
        if (figure("sweeps_done") != expected) fail(where + "not every sweep was seen to end");
        if (figure("sweep_seen_busy") != expected) fail(where + "STATUS did not show every sweep bit early in a sweep");
        if (figure("sweeps_with_traffic") != expected) fail(where + "a sweep had fewer than 10 blocks retiring during it");
        if (figure("sweep_longest") > 272) fail(where + "a sweep lasted longer than 256 rows allow");
      }
    }

    // The test's own checks
    for (const Check &check : spec.checks) {
      check(trace, results, [&fail, &trace](const std::string &text) { fail(trace.name + ": " + text); });
    }

    // Gating measurements
    if (spec.gate_compare && results.size() == 2) {
      ProgramRow row = program_row(trace.name, results[0], results[1]);
      rows.push_back(row);
      printf("  %s: SRAM reads per 1000 instructions %.1f gated, %.1f ungated, ratio %.3f\n", trace.name.c_str(),
             per_thousand(row.sram_on, row.inst_on), per_thousand(row.sram_off, row.inst_off), row.sram_ratio());
      printf("  %s: conditional mispredictions %.0f gated (%.3f per 1000), %.0f ungated (%.3f per 1000), rise %.2f%%\n",
             trace.name.c_str(), row.miss_on, per_thousand(row.miss_on, row.inst_on), row.miss_off,
             per_thousand(row.miss_off, row.inst_off), 100.0 * row.miss_rise());
    } else if (spec.target == Target::ValueAccuracy && !results.empty()) {
      rows.push_back(program_row(trace.name, results[0], results[0]));
    }
  }

  if (spec.target != Target::None) {
    for (const std::string &problem : print_results(spec.name, spec.target, rows)) fail(problem);
  }

  // Required figures and cover points
  auto value = [&totals](const std::string &name) {
    auto found = totals.find(name);
    return found == totals.end() ? -1.0 : found->second;
  };
  if (spec.check_latency && value("latency_max") > 2) fail("redirect latency above two cycles");
  if (spec.check_latency && value("latency_samples") <= 0) fail("no redirect latency was measured");
  for (const auto &[name, least] : spec.covers) {
    double seen = value(name);
    printf("%s: cover %s = %.0f (at least %" PRIu64 ")\n", spec.name.c_str(), name.c_str(), seen, least);
    if (seen < static_cast<double>(least)) fail("cover point " + name + " not reached");
  }
  for (const auto &[name, most] : spec.bounds) {
    double seen = value(name);
    printf("%s: %s = %.2f (at most %.2f)\n", spec.name.c_str(), name.c_str(), seen, most);
    if (seen < 0 || seen > most) fail("bound " + name + " exceeded");
  }
  if (log.errors() > 0) fail(std::to_string(log.errors()) + " checker errors");
  printf("%s: %s\n", spec.name.c_str(), failures ? "FAILED" : "PASSED");
  return failures;
}

}  // namespace sbp
