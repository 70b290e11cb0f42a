// Top-level tests

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "sbp_core.h"
#include "sbp_ports.h"

namespace sbp {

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
  bool apb = false;
  bool full_ftq = false;
  bool stray_writebacks = false;
  std::vector<std::string> counters_only;  // when set, compare only these counters

  double min_throughput = 0;
  bool check_latency = true;
  bool check_value_accuracy = false;
  std::map<std::string, uint64_t> covers;  // statistic name and the least count required
  std::map<std::string, double> bounds;    // statistic name and the largest value allowed
};

bool find_test(const std::string &name, TestSpec &spec);
std::vector<std::string> test_names();

// Runs one test on a device; returns the number of failures
int run_test(const TestSpec &spec, Dut &dut, const std::string &trace_dir);

}  // namespace sbp
