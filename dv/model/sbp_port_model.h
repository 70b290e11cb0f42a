// Port-level reference model

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "sbp_ports.h"

namespace sbp {

class Log {
 public:
  void error(uint64_t cycle, const std::string &text);
  void note(uint64_t cycle, const std::string &text);
  int errors() const { return errors_; }
  int max_printed = 40;

 private:
  int errors_ = 0;
};

std::string hex(uint64_t value);

struct PortStats {
  uint64_t transfers = 0;
  uint64_t override_flushes = 0;
  uint64_t redirects_checked = 0;
  uint64_t redirects_uncertain = 0;
  uint64_t redirects_expected_ignored = 0;
  uint64_t latency_samples = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_max = 0;
  uint64_t latency_exempt = 0;
  uint64_t pd_be_collisions = 0;
  uint64_t vflush_seen = 0;
  uint64_t vflush_multi = 0;
  uint64_t wb_squash_collisions = 0;
  uint64_t rename_repeats = 0;
  uint64_t full_ftq_redirects = 0;
  uint64_t uncertain_ignored = 0;
  uint64_t be_accepted = 0;
  uint64_t pd_accepted = 0;
  uint64_t mispredict_cond = 0;
  uint64_t mispredict_ind = 0;
  uint64_t mispredict_ret = 0;
  uint64_t mispredict_unsure = 0;
  uint64_t rename_hits = 0;
  uint64_t wb_matched = 0;
  uint64_t wb_stray = 0;
  uint64_t vflush_cycles = 0;
  uint64_t first_transfers = 0;
  uint64_t full_first = 0;
  uint64_t full_second = 0;
  uint64_t full_second_checked = 0;
  uint64_t pd_override_meetings = 0;
  uint64_t meet_latency_max = 0;
  uint64_t meet_stalls = 0;
  uint64_t meet_full = 0;  // meeting corrections with 48 blocks in flight, bound from the first retire
  uint64_t be_resent = 0;        // backend redirects of a block that an S3 override sends again in their cycle
  uint64_t be_waiting = 0;       // backend redirects of a block waiting on the port, never transferred
  uint64_t short_not_taken = 0;  // not-taken blocks transferred with an end before the window end
  uint64_t flush_kept = 0;       // transfers kept in the cycle of a fetch flush
};

// Follows the FTQ's in-flight set, index order, flushes, redirect latency and
// value flush requests from the ports alone. Expected values come from the
// specification of the ports, never from the design.
class PortModel {
 public:
  explicit PortModel(Log &log) : log_(log) {}

  bool next_line_only = false;  // every predictor disabled: blocks are next-line
  bool exact_retire = false;    // no value flush request can hold a retire, so retire cycles follow from commits
  bool boot_known = false;
  uint64_t boot_addr = 0;

  void reset();
  // One clock of port activity, after the outputs settled
  void step(uint64_t cycle, const PortsIn &in, const PortsOut &out);

  const PortStats &stats() const { return stats_; }
  int in_flight() const;
  bool awaiting_redirect() const { return !pending_.empty() || expect_flush_ || uncertain_valid_; }
  // The index is neither transferred and unfinished nor next on the fetch port
  bool not_in_flight(int idx) const;

  // A transferred block, with the commit lanes of this cycle applied
  struct BlockView {
    int idx = 0;
    FetchBlock fb;
    bool complete = false;
    bool completes_now = false;  // its last instruction commits in this cycle
    int high_committed = -1;
    uint64_t retire = 0;         // cycle of its retire with exact_retire, else 0
  };
  std::vector<BlockView> view(uint64_t cycle, const PortsIn &in) const;

 private:
  struct Block {
    int idx = 0;
    FetchBlock fb;
    bool complete = false;
    int high_committed = -1;
    uint64_t complete_cycle = 0;
    int hold_offset = -1;  // outstanding value flush
    bool cut = false;      // completed by a redirect at or below its highest committed offset
    uint64_t offered = 0;  // first cycle on the fetch port
    uint64_t first_offered = 0;  // first cycle on the fetch port, kept across an override
  };
  struct LoadAnswer {
    int idx = 0;
    int offset = 0;
    RenameRsp rsp;              // the hit that binds every later answer
    bool written_back = false;
    uint64_t wb_cycle = 0;
    bool absent = false;        // after a late miss or the writeback, every later answer misses
    int answers = 0;
    uint64_t asked = 0;         // request cycle of the latest answer
    uint64_t hit_seen = 0;      // cycle of the first hit
    RenameRsp last;
  };
  struct Redirect {
    uint64_t sent = 0;
    int idx = 0;
    bool target_known = false;
    uint64_t target = 0;
    bool exempt = false;
    bool backend = false;
    int mispredict = 0;  // 0 none, 1 cond, 2 indirect, 3 return, -1 unsure
    uint64_t deadline = 0;
    bool meet = false;  // predecode correction that met an S3 override of its block
    uint64_t stalls = 0;  // cycles the block sent again waited on a stalled port before the bound was set
    bool flushed = false;
    bool late_reported = false;
    bool arrived = false;
    FetchBlock shape;        // corrected range in the form the FTQ applies
    bool on_port = false;    // the block was not transferred and waits on the fetch port
    bool start_known = false;
    uint64_t start_pc = 0;
    bool resent = false;
    bool port_reported = false;
  };

  int position(int idx, bool include_complete) const;
  void apply_commits(uint64_t cycle, const PortsIn &in);
  void apply_redirect(uint64_t cycle, const PortsIn &in);
  void check_load_commit(uint64_t cycle, const PortsIn &in, const CommitLane &lane);
  void accept_redirect(uint64_t cycle, int pos, const Redirect &redirect, int offset);
  bool kept_in_flush(int idx, int redirected) const;
  bool resend_pending() const;
  void check_resend(uint64_t cycle, const PortsOut &out);
  void expect_vflush(uint64_t cycle, const PortsIn &in);
  void check_vflush(uint64_t cycle, const PortsOut &out);
  void apply_flush(uint64_t cycle, const PortsOut &out, bool &drop_transfer);
  void apply_transfer(uint64_t cycle, const PortsOut &out);
  void check_start(uint64_t cycle, const FetchBlock &fb);
  void check_block_shape(uint64_t cycle, const FetchBlock &fb, bool cut_not_taken);
  void check_rename(uint64_t cycle, LoadAnswer &load, const RenameRsp &rsp, uint64_t first_offered);
  void drop_from(size_t pos);
  bool retired(int pos, uint64_t cycle) const;
  uint64_t retire_cycle(int pos, uint64_t cycle, const PortsIn *in) const;
  int classify_mispredict(const FetchBlock *predicted, const FetchBlock *next, const BeRedirect &be) const;
  void count_accepted(const Redirect &redirect);

  Log &log_;
  PortStats stats_;
  std::deque<Block> blocks_;  // transfer order
  int next_idx_ = -1;
  bool have_last_ = false;
  FetchBlock last_;
  bool expect_flush_ = false;
  int expect_flush_idx_ = 0;
  std::deque<Redirect> pending_;
  bool expect_vflush_ = false;
  ValueFlush expected_vflush_;
  std::vector<LoadAnswer> answers_;
  RenameReq last_req_[kRenameLanes];
  bool first_block_ = true;
  bool after_redirect_ = false;
  bool overridden_ = false;
  uint64_t overridden_start_ = 0;
  uint64_t overridden_first_ = 0;
  uint64_t offer_first_ = 0;
  bool port_override_ = false;
  bool uncertain_valid_ = false;
  Redirect uncertain_;
  int uncertain_offset_ = 0;
  bool expect_no_flush_ = false;
  int expect_no_flush_idx_ = 0;
  bool fresh_ = true;
  bool pd_meets_override_ = false;
  int wait_idx_ = -1;  // oldest unfinished block when a second full-queue redirect was sent
  int override_idx_now_ = -1;
  uint64_t cycle_ = 0;
  bool offer_valid_ = false;
  FetchBlock offer_;
  uint64_t offer_since_ = 0;
  bool port_valid_ = false;  // the block on the fetch port in this cycle
  FetchBlock port_;
  int survivor_ = -1;        // youngest block kept by this cycle's fetch flush
  bool meet_active_ = false;
  bool meet_flushed_ = false;
  int meet_idx_ = 0;
  uint64_t meet_sent_ = 0;
};

}  // namespace sbp
