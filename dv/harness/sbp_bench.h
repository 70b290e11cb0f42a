// Top-level tests

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "sbp_core.h"
#include "sbp_ports.h"

namespace sbp::ref {
class RefTop;
}

namespace sbp {

class ApbMaster;

// Register map from the software header
struct RegMap {
  uint32_t id = 0;
  uint32_t id_value = 0;
  uint32_t ctrl = 0;
  uint32_t ctrl_reset = 0;
  uint32_t ctrl_predictors = 0;
  uint32_t ctrl_vp = 0;
  uint32_t ctrl_gate = 0;
  uint32_t unmapped = 0xffc;
  std::map<std::string, uint32_t> counters;  // low-word address
  uint32_t counter_addr(const std::string &name) const;
};

RegMap register_map();

using Stats = std::map<std::string, double>;

// The victim branch of a TAGE allocation test, followed in the reference model
struct TageWatch {
  bool model = false;                // the run had the reference model to look at
  uint64_t victim_requests = 0;      // victim records with no tagged provider and a wrong direction
  uint64_t victim_full = 0;          // of those, every candidate row held two useful entries of other tags
  uint64_t decays = 0;               // useful of another branch's entry in a candidate row fell by one, no ageing running
  uint64_t failed_allocs = 0;
  uint64_t ageing_starts = 0;
  uint64_t ageing_cycle = 0;         // first ageing start
  uint64_t victim_entry_cycle = 0;   // first victim entry in a candidate row after the ageing start
  uint64_t victim_hits_after = 0;    // victim records after the ageing start that hit in a candidate table
};

// One run of one program
struct PhaseResult {
  TageWatch tage;
  Stats stats;
  std::map<std::string, uint64_t> counters;
  CoreStats core;
  bool finished = false;
};

// A test's own check of one program, given the gated run and, when compared, the ungated one
using Fail = std::function<void(const std::string &)>;
using Check = std::function<void(const Trace &, const std::vector<PhaseResult> &, const Fail &)>;

// A requirement measured over a whole program set
enum class Target { None, ValueAccuracy, PowerReads, PowerMispredict };

struct TestSpec {
  std::string name;
  std::vector<std::string> programs;  // synthetic program names or trace files
  uint64_t seed = 1;
  CoreConfig core;
  uint64_t max_insts = 0;
  uint64_t max_cycles = 400000;
  bool predictors_off = false;
  bool gate_compare = false;
  std::vector<uint64_t> resets;  // cycles at which reset is asserted in mid-traffic
  bool first_cycle = false;
  bool junk_in_reset = false;
  bool ignored = false;
  bool redirect_race = false;  // requests for entries that retire or are squashed before the apply
  bool apb = false;
  bool full_ftq = false;
  bool stray_writebacks = false;
  std::vector<std::string> counters_only;  // when set, compare only these counters
  uint32_t ctrl_clear = 0;                 // CTRL bits cleared for the whole run
  uint32_t ctrl_set = 0;                   // CTRL bits set for the whole run
  uint64_t stall_at = 0;                   // cycle of the run at which fetch stalls
  uint64_t stall_length = 0;
  std::vector<uint64_t> sweeps;            // cycles of the run at which CMD.SWEEP is written
  bool watch_first_sweep = false;          // poll STATUS through the sweep after reset
  double apb_traffic = 0;                  // chance per free APB cycle of a random register access
  bool watch_tage = false;                 // follow the allocations of the marked victim branch in the model
  Target target = Target::None;
  std::vector<Check> checks;
  // The reference model in every cycle, before the clock edge
  std::function<void(const Trace &, const ref::RefTop &, uint64_t)> watch;
  // Register accesses of the test's own, started in every cycle of the run before its inputs are driven
  std::function<void(uint64_t, ApbMaster &, const CoreStats &)> apb_step;
  // Fetch held in every cycle of the run for which this returns true, asked after apb_step
  std::function<bool(uint64_t)> hold_fetch;

  double min_throughput = 0;
  bool check_latency = false;
  bool check_value_accuracy = false;
  std::map<std::string, uint64_t> covers;  // statistic name and the least count required
  std::map<std::string, double> bounds;    // statistic name and the largest value allowed
};

bool find_test(const std::string &name, TestSpec &spec);
std::vector<std::string> test_names();

// Write a generated program to a trace file of its own and remove it after the check
void use_program(TestSpec &spec, const Trace &trace, const std::string &name);

// Tests of the value predictor's wide way and set holds
bool find_value_test(const std::string &name, TestSpec &spec);
std::vector<std::string> value_test_names();

// Figures of marked instructions after a warm-up, taken from the trace and the run
struct BranchFigures {
  uint64_t instances = 0;
  uint64_t misses = 0;     // instances mispredicted at least once
  uint64_t redirects = 0;  // mispredicted redirects, more than one when an instance is fetched again
  uint64_t wrong_targets = 0;  // taken conditional instances sent to a wrong target
  uint64_t minority = 0;  // outcomes against the branch's majority direction
};
BranchFigures branch_figures(const Trace &trace, const CoreStats &core, const std::string &role, uint32_t warmup);

struct LoadFigures {
  uint64_t committed = 0;
  uint64_t used = 0;
  uint64_t wrong = 0;
  uint64_t wrong_late = 0;  // wrong more than the settle distance after a value break
  double coverage() const { return committed ? static_cast<double>(used) / static_cast<double>(committed) : 0; }
};
LoadFigures load_figures(const Trace &trace, const CoreStats &core, uint64_t pc, uint32_t from, uint32_t to);

double counter_of(const PhaseResult &result, const std::string &name);

// Runs one test on a device; returns the number of failures
int run_test(const TestSpec &spec, Dut &dut, const std::string &trace_dir);

}  // namespace sbp
