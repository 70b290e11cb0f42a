// Fetch target queue

#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "ref_pkg.h"

namespace sbp::ref {

struct FtqIn {
  PipeCtrl ctrl;
  bool alloc_valid = false;
  FtqAlloc alloc;
  bool s3_valid = false;
  bool s3_override = false;
  FtqS3Write s3_write;
  bool fetch_ready = false;
  bool pd_valid = false;
  PdRedirect pd;
  bool be_valid = false;
  BeRedirect be;
  std::array<CommitLane, CommitLanes> commit{};
  bool ras_redirect_top_valid = false;
  Va ras_redirect_top = 0;
  bool vflush_pending = false;
  FtqIdx vflush_pending_idx = 0;
};

// Outputs that depend on flops only
struct FtqState {
  bool alloc_ready = false;
  FtqIdx tail = 0;
  FtqIdx head = 0;
  bool retire_valid = false;
  FtqIdx retire_idx = 0;
  bool ras_retire_valid = false;
  RasRetire ras_retire;
  bool upd_valid = false;
  UpdRecord upd_record;
};

struct FtqRedirectOut {
  bool request = false;
  bool redirect_valid = false;
  Redirect redirect;
  bool mispredict = false;
  bool perf_redirect_backend = false;
  bool perf_redirect_predecode = false;
  bool perf_redirect_ignored = false;
  bool perf_mispredict_cond = false;
  bool perf_mispredict_ind = false;
  bool perf_mispredict_ret = false;
};

struct FtqFetchOut {
  bool fetch_valid = false;
  FetchBlock fetch_block;
  bool bypass = false;
  bool fetch_flush_valid = false;
  FtqIdx fetch_flush_idx = 0;
};

class RefFtq {
 public:
  // Register files of 64 bits that hold the predictor metadata, all read at a retire
  static constexpr unsigned MetaMacros = 5;

  RefFtq() { reset(); }

  void reset();
  bool retiring(const FtqIn &in) const;

  // Evaluate steps, in this order within a cycle
  FtqState state(const FtqIn &in) const;
  FtqRedirectOut redirect(const FtqIn &in) const;
  FtqFetchOut fetch(const FtqIn &in, const FtqRedirectOut &redirect) const;
  void clock(const FtqIn &in, const FtqRedirectOut &redirect, const FtqFetchOut &fetch);

  // Queue view for the invariant checks and mismatch reports
  unsigned count() const;
  bool entry_valid(FtqIdx idx) const { return entries_[idx].valid; }
  bool entry_complete(FtqIdx idx) const { return entries_[idx].complete; }
  Va entry_start(FtqIdx idx) const { return entries_[idx].start_pc; }
  const BlockPred &entry_pred(FtqIdx idx) const { return entries_[idx].pred; }
  const HistCkpt &entry_hist(FtqIdx idx) const { return entries_[idx].hist; }
  const RasCkpt &entry_ras(FtqIdx idx) const { return entries_[idx].ras; }
  std::string describe(FtqIdx idx) const;

 private:
  struct Commit {
    std::array<SlotPred, NumSlots> slot{};
    std::array<Va, NumSlots> target{};
    bool any = false;
    Offset high_off = 0;
    bool load = false;
  };

  struct Entry {
    bool valid = false;
    bool offered = false;
    bool issued = false;
    bool s3_written = false;
    bool complete = false;
    bool mispredicted = false;
    Va start_pc = 0;
    BlockPred pred;
    HistCkpt hist;
    std::array<SlotPred, NumSlots> slot{};
    RasCkpt ras;
    Hints hints;
    bool btb_hit = false;
    PredMeta meta;
    Commit commit;
  };

  // Request registered in the cycle it arrives
  struct Request {
    bool valid = false;
    bool backend = false;
    bool in_flight = false;
    PdRedirect pd;
    BeRedirect be;
  };

  int offered_entry() const;
  static HistPush corrected_push(const std::array<SlotPred, NumSlots> &slots, Offset offset, Kind kind, bool taken,
                                 bool predecode);
  static void correct(BlockPred &pred, const Redirect &redirect);
  void squash_after(FtqIdx idx);

  std::array<Entry, FtqDepth> entries_{};
  FtqIdx head_ = 0;
  FtqIdx tail_ = 0;
  bool spare_ = false;
  Request request_;

  // Retire outputs of the previous cycle
  bool upd_valid_ = false;
  UpdRecord upd_record_;
  bool ras_retire_valid_ = false;
  RasRetire ras_retire_;
};

}  // namespace sbp::ref
