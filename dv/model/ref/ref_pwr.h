// Registers, enables and counters

#pragma once

#include <array>
#include <cstdint>

#include "ref_pkg.h"
#include "sbp_regs.h"

namespace sbp::ref {

// Work of each clock-gated unit group in the cycle
struct ClockWork {
  bool pipe = false;
  bool table = false;
  bool upd = false;
  bool vp = false;
  bool vpv = false;
};

struct PwrIn {
  ApbReq apb;
  ClockWork work;
  PerfEvt perf;
  SweepBusy sweep_busy;
  bool stall = false;
};

struct PwrOut {
  ApbRsp apb;
  uint8_t clock_en = 0;
  Cfg cfg;
  bool sweep_req = false;
};

class RefPwr {
 public:
  static constexpr unsigned NumCounters = SBP_NUM_COUNTERS;
  static constexpr unsigned ClockGroups = 5;

  RefPwr() { reset(); }

  void reset();
  PwrOut evaluate(const PwrIn &in) const;
  void clock(const PwrIn &in);

  Cfg cfg() const;
  uint32_t ctrl() const { return ctrl_; }
  uint64_t counter(unsigned index) const { return counters_[index]; }

 private:
  struct Decode {
    bool mapped = false;
    bool read_only = false;
    uint32_t data = 0;
  };

  Decode decode(const PwrIn &in) const;
  static uint8_t work_bits(const ClockWork &work);
  uint8_t clock_enables(const PwrIn &in) const;
  std::array<uint64_t, NumCounters> increments(const PwrIn &in) const;

  // Configuration
  uint32_t ctrl_ = 0;
  bool sweep_req_ = false;

  // Work of each clock group in the cycle before
  uint8_t work_q_ = 0;

  // Transfer captured in the setup cycle
  bool captured_ = false;
  uint32_t captured_data_ = 0;
  bool captured_error_ = false;

  // Counters and the high-word latch
  std::array<uint64_t, NumCounters> counters_{};
  bool latch_valid_ = false;
  unsigned latch_counter_ = 0;
  uint32_t latch_high_ = 0;
};

}  // namespace sbp::ref
