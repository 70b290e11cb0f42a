// Return stack reference

#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "ref_pkg.h"

namespace sbp::ref {

// The outputs are functions of the registers. redirect_top() answers for the
// checkpoint on the redirect of this cycle (the FTQ needs it for a predecode
// return). clock() takes the S3 operation, the redirect and the retire of the
// cycle. While the block is held in reset, call reset() in place of clock().
class RefRas {
 public:
  RefRas();

  void reset();
  bool top_valid(const Cfg &cfg) const;
  Va top() const;
  RasCkpt ckpt() const { return ckpt_; }
  bool redirect_top_valid(const Cfg &cfg, const RasCkpt &ckpt) const;
  Va redirect_top(const RasCkpt &ckpt) const;
  void clock(const Cfg &cfg, const PipeCtrl &ctrl, bool s3_push, bool s3_pop, Va s3_push_addr, bool redirect_valid,
             const Redirect &redirect, bool retire_valid, const RasRetire &retire);

  static Va return_addr(Va start_pc, Offset offset, bool rvc);

  // Invariant breach against the 32-level stack of each FTQ entry, empty when none
  const std::string &error() const { return error_; }

 private:
  struct QueueEntry {
    Va addr = 0;
    uint8_t link = 0;
    bool link_spec = false;
  };

  // The stack that the pointers and queue must reproduce
  struct Stack {
    std::array<Va, RasCommitDepth> level{};
    unsigned ptr = 0;
    unsigned depth = 0;
    void push(Va addr);
    void pop();
  };

  bool allocated(unsigned entry, unsigned live) const;
  unsigned live_before(unsigned entry) const;
  Va read_top(const RasCkpt &ckpt, unsigned live) const;
  void spec_push(Va addr);
  void spec_pop();
  void check(const char *event, const Cfg &cfg);

  std::array<QueueEntry, RasSpecDepth> queue_{};
  std::array<Va, RasCommitDepth> committed_{};
  RasCkpt ckpt_;
  unsigned head_ = 0;
  unsigned count_ = 0;
  unsigned retire_ptr_ = 0;
  unsigned retire_depth_ = 0;

  Stack stack_;
  std::array<Stack, FtqDepth> entry_stack_{};
  std::string error_;
};

}  // namespace sbp::ref
