// Behavioural stand-in for sbp_top

#pragma once

#include <cstdint>
#include <random>
#include <unordered_map>

#include "sbp_ports.h"

namespace sbp {

// Follows the port rules with a learned block predictor and a stride value
// predictor. It runs the harness without RTL and is not the design.
class BpuModel : public Dut {
 public:
  explicit BpuModel(uint64_t seed) : rng_(seed) {}

  void drive(const PortsIn &in, PortsOut &out) override;
  void clock() override;

  uint64_t ignored_redirects() const { return ignored_; }
  bool predictors = true;

 private:
  struct Entry {
    bool valid = false;
    bool transferred = false;
    bool offered = false;
    FetchBlock fb;
    bool complete = false;
    int high_committed = -1;
    bool hold = false;
  };
  struct BtbEntry {
    int cfi_off = 0;
    Kind kind = Kind::None;
    bool rvc = false;
    uint64_t target = 0;
  };
  struct ValueEntry {
    uint64_t last = 0;
    int64_t stride = 0;
    int conf = 0;
    int inflight = 0;
  };
  struct Tracked {
    bool valid = false;
    int idx = 0;
    int offset = 0;
    uint64_t pc = 0;
    uint64_t value = 0;
  };
  struct Pending {
    bool valid = false;
    bool backend = false;
    int idx = 0;
    int offset = 0;
    uint64_t target = 0;
    bool in_flight = false;
    bool keeps_hold = false;  // sent in the cycle of the writeback that raised the hold
  };

  FetchBlock predict(uint64_t pc, int idx, uint64_t &next) const;
  int age(int idx) const;
  bool younger_load(int idx, int offset, int red_idx, int red_offset) const;
  void squash_tracker(int idx, int offset);
  void reset_state();

  std::mt19937_64 rng_;
  PortsIn in_;
  PortsOut out_;
  bool in_reset_ = true;
  Entry ftq_[kFtqDepth];
  int head_ = 0;
  int tail_ = 0;
  int count_ = 0;
  uint64_t s1_pc_ = 0;
  bool show_s1_ = false;
  FetchBlock s1_block_;
  uint64_t s1_next_ = 0;
  Pending pending_;
  bool extra_slot_ = false;
  std::unordered_map<uint64_t, BtbEntry> btb_;
  std::unordered_map<uint64_t, ValueEntry> values_;
  Tracked tracker_[64];
  bool vflush_valid_ = false;
  ValueFlush vflush_;
  RenameRsp rename_[kRenameLanes];
  uint64_t ignored_ = 0;
  int reset_cycles_ = 0;
  uint32_t ctrl_ = 0x13f;
  uint64_t committed_ = 0;
};

}  // namespace sbp
