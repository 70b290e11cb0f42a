// Value predictor reference

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "ref_pkg.h"

// Use from RefTop, once per cycle:
//
//   1. Fill VpIn with cfg, the pipeline's lookup_o, ctrl_o and vp_s3_block_o,
//      the commit lanes, the FTQ's applied redirect (redirect_valid_o,
//      redirect_o), its retire (retire_valid_o, retire_idx_o) and head_o, and
//      the sweep request from RefPwr. Leave verdict empty for now.
//   2. vp.evaluate(in, out). It does not read in.verdict. out.release goes to
//      VpvIn::release, out.sweep_busy to the status register, out.perf_sram_rd
//      and out.perf_train_drop to the counters (sram_rd_vp, train_drop).
//   3. RefVpv::evaluate(), then copy its verdict into in.verdict.
//   4. vp.clock(in).
//
// sweep_busy() and busy() can be read at any time in a cycle. busy() is the
// clock request from registered state, with cfg.en_vp of the cycle. Call
// reset() in every cycle with the block reset asserted.

namespace sbp::ref {

struct VpIn {
  Cfg cfg;
  LookupReq lookup;
  PipeCtrl ctrl;
  VpStage s3_block;
  std::array<CommitLane, CommitLanes> commit{};
  bool redirect_valid = false;
  Redirect redirect;
  bool retire_valid = false;
  FtqIdx retire_idx = 0;
  FtqIdx ftq_head = 0;
  std::array<VpVerdict, WritebackPorts> verdict{};
  bool sweep_req = false;
};

struct VpOut {
  std::array<VpRelease, VpLoadsPerBlock> release{};
  bool sweep_busy = false;
  uint8_t perf_sram_rd = 0;
  bool perf_train_drop = false;
};

// One operation that left the queue in the last clock, for test reports
struct VpLanded {
  VpTrain op;
  bool hit = false;
  int from_way = -1;  // way of the entry before the landing, -1 on a miss
  int to_way = -1;    // way that holds the entry afterwards, -1 when none
  bool lost_wide = false;
  bool second = false;  // landed as the second entry beside the head
  bool stale_before = false;  // stale bit of from_way before the landing
  bool stale_after = false;   // stale bit of to_way after it
  VpRow before;         // row of the set as the operation found it
  VpRow after;          // and as it left it
};

// A pick in S4 or S5, for test reports
struct VpStagePick {
  bool valid = false;
  FtqIdx ftq_idx = 0;
  VpSetIdx set = 0;
  VpTag tag = 0;
  Offset offset = 0;
  uint8_t conf = 0;
  unsigned stage = 0;  // 4 or 5
  bool stale = false;  // its way was stale in S3
  bool ready = false;  // eligible but for the stale bit
  bool eligible = false;
};

// Running totals, for test reports
struct VpTotals {
  uint64_t lookups = 0;
  uint64_t fetches = 0;
  uint64_t released = 0;
  uint64_t trainings = 0;
  uint64_t landed = 0;
  uint64_t dropped = 0;
  uint64_t sweep_losses = 0;
  uint64_t sweeps = 0;
  uint64_t dropped_trainings = 0;
  uint64_t barriers = 0;      // cycles in which a training was dropped
  uint64_t stale_clears = 0;  // fresh landings on a stale entry
  uint64_t stale_lands = 0;   // landings that leave their entry stale
  uint64_t wide_losses = 0;
  uint64_t wide_takes = 0;
  uint64_t paired_losses = 0;
};

class RefVp {
 public:
  RefVp();

  void reset();
  bool sweep_busy() const { return sweep_.busy; }
  // A training was discarded with VP_EN clear and no sweep has started since
  bool resweep_due() const { return sweep_.discarded_while_off; }
  bool stale(VpSetIdx set, unsigned way) const { return stale_[set][way]; }
  bool busy(bool en_vp) const;
  void evaluate(const VpIn &in, VpOut &out) const;
  void clock(const VpIn &in);

  const VpTotals &totals() const { return totals_; }
  const std::vector<VpLanded> &landed() const { return landed_; }
  const std::vector<VpTrain> &accepted() const { return accepted_; }
  const std::vector<VpTrain> &dropped() const { return dropped_; }
  std::vector<VpStagePick> late_picks() const;

  // Entry of a set and way as the design would read it now
  VpEntry entry(VpSetIdx set, unsigned way) const;

  // Invariant breach (two entries of one load in a set), empty when none
  const std::string &error() const { return error_; }

 private:
  using PatternEntry = std::array<uint8_t, VpHistValues>;

  struct BufferSlot {
    bool valid = false;
    bool dirty = false;
    bool recent = false;
    VpSetIdx set = 0;
    VpRow row;
  };

  struct Fetch {
    bool valid = false;
    unsigned slot = 0;
    VpSetIdx set = 0;
    VpRow row;
  };

  struct StageLane {
    bool valid = false;
    VpTrain train;
  };

  // Lookup state carried from S1 to S3
  struct Lookup {
    bool valid = false;
    bool looked_up = false;
    FtqIdx ftq_idx = 0;
    VpSetIdx set = 0;
    VpTag tag = 0;
    VpRow macro_row;
    bool in_buffer = false;
    unsigned slot = 0;
  };

  struct Pick {
    bool valid = false;
    bool stale = false;
    bool ready = false;
    bool eligible = false;
    Offset offset = 0;
    VpEntry entry;
    VpCount count = 0;
    Value value = 0;
  };

  struct ValueStage {
    bool valid = false;
    FtqIdx ftq_idx = 0;
    VpSetIdx set = 0;
    VpTag tag = 0;
    std::array<Pick, VpLoadsPerBlock> pick{};
  };

  struct Sweep {
    bool busy = false;
    unsigned row = 0;
    bool discarded_while_off = false;
  };

  // Decisions of the buffer in one cycle
  struct BufferPlan {
    bool discard_head = false;
    bool install = false;
    unsigned landings = 0;
    unsigned land_slot = 0;
    bool fetch = false;
    unsigned fetch_slot = 0;
    VpSetIdx fetch_set = 0;
    bool write_back = false;
    unsigned write_back_slot = 0;
    bool looks_up = false;
    bool lookup_reads = false;
    bool head_waits = false;
  };

  // Outcome of one training on a row
  struct Landing {
    VpRow row;
    bool hit = false;
    unsigned way = 0;
    bool keeps_table = false;
    bool wants_wide = false;
    bool lost_wide = false;
    int to_way = -1;
    bool pattern_update = false;
    uint8_t pattern_index = 0;
    PatternEntry pattern_entry{};
  };

  // Entry and table helpers
  static VpEntry way_entry(const VpRow &row, unsigned way);
  static Value last_value(const VpEntry &entry);
  static bool is_narrow(Value value);
  static bool entry_is_narrow(const VpEntry &entry);
  static Value sext_stride(uint16_t stride);
  static bool conf_step(uint8_t conf, uint16_t lfsr);
  static uint16_t lfsr_next(uint16_t lfsr);
  static uint8_t pattern_index(VpSetIdx set, VpTag tag, Offset offset, uint8_t pattern);
  static int named_slot(const PatternEntry &entry);
  static int find_way(const VpRow &row, VpTag tag, Offset offset);
  static unsigned narrow_victim(const VpRow &row);
  Landing train(const VpRow &row, const VpTrain &op, uint16_t lfsr, bool stale) const;
  static VpRow reset_conf(const VpRow &row, const VpTrain &op);
  void check_row(VpSetIdx set, const VpRow &row);

  // Current contents of a set, buffer first
  const VpRow &current_row(VpSetIdx set) const;
  int buffer_slot_of(VpSetIdx set) const;

  // Pipeline and counts
  bool lookup_active(const VpIn &in) const;
  bool redirect_cuts(const VpIn &in, FtqIdx idx, Offset offset) const;
  ValueStage form_picks(const VpIn &in) const;
  ValueStage predict(const VpIn &in) const;
  VpCount inflight_count(VpSetIdx set, VpTag tag, Offset offset) const;
  bool uncounted(VpSetIdx set, VpTag tag, Offset offset) const;
  bool context_value(const Pick &pick, VpSetIdx set, VpTag tag, Value &value) const;
  std::array<StageLane, CommitLanes> commit_trainings(const VpIn &in);
  void update_records(const VpIn &in, const ValueStage &s4_next);

  // Training queue and buffer
  unsigned offer(std::vector<VpTrain> &accepted, std::vector<VpTrain> &dropped);
  BufferPlan plan_buffer(const VpIn &in, bool sweep_start) const;
  bool pinned(unsigned slot, const VpIn &in) const;
  void step_buffer(const BufferPlan &plan);
  void land(unsigned slot, const VpTrain &op, bool second);
  void start_sweep();

  std::array<VpRow, VpSets> macro_{};
  std::array<BufferSlot, VpWbbSlots> buffer_{};
  Fetch fetch_;
  static constexpr unsigned kHeadWaitMax = 8;
  unsigned head_wait_ = 0;
  std::vector<VpTrain> queue_;
  std::array<std::array<bool, VpWays>, VpSets> stale_{};
  std::array<PatternEntry, VpPatternEntries> pattern_{};
  std::array<VpRecord, FtqDepth> records_{};
  std::array<CommitLane, CommitLanes> commit_q_{};
  bool retire_q_ = false;
  FtqIdx retire_idx_q_ = 0;
  std::array<StageLane, CommitLanes> stage_{};
  std::array<StageLane, WritebackPorts> resets_{};
  bool en_vp_q_ = true;
  Lookup s2_;
  Lookup s3_;
  ValueStage s4_;
  ValueStage s5_;
  Sweep sweep_;
  uint16_t lfsr_ = VpLfsrSeed;
  unsigned drop_backlog_ = 0;
  uint8_t sram_rd_q_ = 0;
  VpTotals totals_;
  std::vector<VpLanded> landed_;
  std::vector<VpTrain> accepted_;
  std::vector<VpTrain> dropped_;
  std::string error_;
};

}  // namespace sbp::ref
