// Global and path history reference

#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <string>

#include "ref_pkg.h"

namespace sbp::ref {

// The outputs are functions of the registers, so they can be read at any time
// in a cycle. clock() takes the S1 push, the override and the redirect of the
// cycle. While the block is held in reset, call reset() in place of clock().
class RefHist {
 public:
  RefHist();

  void reset();
  HistCkpt ckpt() const;
  const TageFolds &folds() const { return folds_; }
  PathHist path_hist() const;
  void clock(const PipeCtrl &ctrl, bool s1_push_valid, const HistPush &s1_push, const PathPush &s1_target,
             bool override_valid, const HistPush &override_push, const PathPush &override_target,
             bool redirect_valid, const Redirect &redirect);

  // Folds recomputed from the buffer at a write position
  TageFolds recompute_folds(unsigned ghist_ptr) const;
  static uint8_t path_bits(Va target);
  bool ghist_bit(unsigned position) const { return ghist_[position % GhistBits]; }
  bool phist_bit(unsigned position) const { return phist_[position % PhistBits]; }

  // Invariant breach seen after a redirect or in the folds, empty when none
  const std::string &error() const { return error_; }

 private:
  struct Snapshot {
    unsigned ghist_ptr = 0;
    unsigned phist_ptr = 0;
    TageFolds folds;
  };

  // History that a block saw in S1, kept per FTQ entry for the redirect check
  struct EntryHistory {
    unsigned ghist_ptr = 0;
    unsigned phist_ptr = 0;
    std::bitset<GhistBits> global;
    PathHist path = 0;
  };

  void push_global(const HistPush &push);
  void push_path(const PathPush &target);
  void check_folds(const char *event);
  void check_redirect(const Redirect &redirect, bool path_taken);

  std::bitset<GhistBits> ghist_;
  std::bitset<PhistBits> phist_;
  unsigned ghist_ptr_ = 0;
  unsigned phist_ptr_ = 0;
  TageFolds folds_;
  Snapshot s2_;
  Snapshot s3_;
  std::array<EntryHistory, FtqDepth> entry_history_{};
  std::string error_;
};

}  // namespace sbp::ref
