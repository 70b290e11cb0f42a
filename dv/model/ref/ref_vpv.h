// Value validation reference

#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "ref_pkg.h"

// Use from RefTop, once per cycle, after RefVp::evaluate():
//
//   1. The FTQ reads vflush_pending() and vflush_pending_idx() for its retire
//      decision. Both are registers.
//   2. Fill VpvIn with RefVp's release of this cycle, the rename and writeback
//      ports, the FTQ's applied redirect, retire and head of this cycle.
//   3. vpv.evaluate(in, out). out.verdict goes into VpIn::verdict before
//      RefVp::clock(). out.rename, out.vflush_valid and out.vflush go to the
//      ports, out.perf_* to the counters (vp_used, vp_correct, vp_flush).
//   4. vpv.clock(in).
//
// Call reset() in every cycle with the block reset asserted.

namespace sbp::ref {

struct VpvIn {
  std::array<VpRelease, VpLoadsPerBlock> release{};
  std::array<RenameReq, RenameLanes> rename{};
  std::array<LoadWb, WritebackPorts> wb{};
  bool redirect_valid = false;
  Redirect redirect;
  bool retire_valid = false;
  FtqIdx retire_idx = 0;
  FtqIdx ftq_head = 0;
};

struct VpvOut {
  std::array<RenameRsp, RenameLanes> rename{};
  bool vflush_valid = false;
  ValueFlush vflush;
  bool vflush_pending = false;
  FtqIdx vflush_pending_idx = 0;
  std::array<VpVerdict, WritebackPorts> verdict{};
  uint8_t perf_used = 0;
  uint8_t perf_correct = 0;
  bool perf_flush = false;
};

// Running totals, for test reports
struct VpvTotals {
  uint64_t used = 0;
  uint64_t correct = 0;
  uint64_t flushed = 0;
  uint64_t inserted = 0;
  uint64_t insert_full = 0;
  unsigned peak_outstanding = 0;
};

class RefVpv {
 public:
  RefVpv();

  void reset();
  bool vflush_pending() const { return pending_.valid; }
  FtqIdx vflush_pending_idx() const { return pending_.ftq_idx; }
  void evaluate(const VpvIn &in, VpvOut &out) const;
  void clock(const VpvIn &in);

  unsigned outstanding() const;
  const VpvTotals &totals() const { return totals_; }

  // Rule breach seen by the tracker, empty when none
  const std::string &error() const { return error_; }

 private:
  struct Entry {
    bool valid = false;
    FtqIdx ftq_idx = 0;
    Offset offset = 0;
    Value value = 0;
    VpEntryId entry;
  };

  struct LoadPos {
    bool valid = false;
    FtqIdx ftq_idx = 0;
    Offset offset = 0;
  };

  struct Request {
    bool valid = false;
    FtqIdx ftq_idx = 0;
    Offset offset = 0;
    Value value = 0;
  };

  static bool younger_than_redirect(FtqIdx idx, Offset offset, const Redirect &redirect, FtqIdx head);
  static bool older_load(FtqIdx idx_a, Offset off_a, FtqIdx idx_b, Offset off_b, FtqIdx head);
  bool squashed_or_retired(const Entry &entry, const VpvIn &in) const;
  int find_load(FtqIdx idx, Offset offset) const;

  std::array<Entry, VpTrackerDepth> entries_{};
  std::array<RenameRsp, RenameLanes> rename_q_{};
  Request request_q_;
  LoadPos pending_;
  bool pending_fresh_ = false;
  std::array<LoadPos, WritebackPorts> matches_q_{};
  VpvTotals totals_;
  std::string error_;
};

}  // namespace sbp::ref
