// Core model around the block

#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <vector>

#include "sbp_port_model.h"
#include "sbp_ports.h"
#include "sbp_trace.h"

namespace sbp {

struct CoreConfig {
  double fetch_ready = 0.85;
  int pd_min = 3;  // an S3 override of the block can no longer meet the correction
  int pd_max = 5;
  int resolve_min = 3;
  int resolve_max = 14;
  double extra_redirect = 0.01;
  double commit_stall = 0.15;
  int rename_min = 2;
  int rename_max = 6;
  double rename_repeat = 0.05;
  int wb_min = 1;
  int wb_max = 10;
  int replay_min = 1;
  int replay_max = 5;
  bool force_pd_be = false;       // send a pending correction with every backend redirect
  double wb_squash_collide = 0.0; // send a writeback with the redirect that squashes it
  double wb_redirect_meet = 0.0;  // redirect at a mispredicted load in the cycle of its writeback
  double past_hold = 0.0;         // resolve younger blocks while a replay is still pending
  int load_commit_gap = 0;        // least cycles between two committed loads
  uint64_t wb_stall_period = 0;   // writebacks stop for wb_stall_length cycles of every period
  uint64_t wb_stall_length = 0;
  double early_resolve = 0.0;     // predecode and resolve a block in the cycle after its transfer
  double early_rename = 0.0;      // chance that a load is also renamed soon after its block's transfer
  int early_rename_min = 1;       // cycles from the transfer to that request
  int early_rename_max = 6;
  double override_redirect = 0.0; // redirect a block in the cycle of its S3 override flush
  double waiting_redirect = 0.0;  // hold fetch and redirect the block waiting on the port
  uint64_t watchdog = 4000;
  uint64_t measure_from = 0;      // first cycle of the throughput window
  uint64_t fetch_from = 0;        // first cycle in which fetch takes a block
};

// A load renamed soon after its block's transfer and again at its usual time
struct EarlyRename {
  int idx = 0;
  int offset = 0;
  uint64_t early_cycle = 0;
  uint64_t late_cycle = 0;
  RenameRsp early;
  RenameRsp late;
};

struct CoreStats {
  uint64_t committed = 0;
  uint64_t committed_blocks = 0;
  uint64_t committed_loads = 0;
  uint64_t used_committed = 0;
  uint64_t validated = 0;
  uint64_t validated_correct = 0;
  uint64_t hits = 0;
  uint64_t replays = 0;
  uint64_t replay_after_commit = 0;
  uint64_t replay_after_last = 0;
  uint64_t replay_mid_block = 0;
  uint64_t mispredict_cond = 0;
  uint64_t mispredict_other = 0;
  uint64_t extra_redirects = 0;
  uint64_t pd_sent = 0;
  uint64_t be_sent = 0;
  uint64_t wrong_path_blocks = 0;
  uint64_t window_cycles = 0;
  uint64_t window_unstalled = 0;
  uint64_t window_transfers = 0;
  uint64_t window_blocks = 0;
  uint64_t straddle_blocks = 0;
  uint64_t wb_squash_collisions = 0;
  uint64_t wb_squash_matching = 0;
  uint64_t max_outstanding = 0;
  uint64_t youngest_redirects = 0;
  uint64_t wb_redirect_meetings = 0;
  uint64_t redirects_past_hold = 0;
  uint64_t stray_writebacks = 0;
  uint64_t offset15_plain = 0;
  uint64_t offset15_continued = 0;
  uint64_t fetch_stall_cycles = 0;
  uint64_t commit_stall_cycles = 0;
  uint64_t early_resolved = 0;
  uint64_t override_redirects = 0;  // sent in the cycle of the S3 override flush of their block
  uint64_t waiting_redirects = 0;   // sent to the block waiting on the fetch port
  uint64_t waiting_first = 0;       // of those, at the block's first instruction
  uint64_t waiting_not_taken = 0;
  std::map<uint64_t, uint64_t> target_miss_by_pc;

  // Per trace line: mispredicted redirects sent at it (direction for a conditional
  // branch, target for the others), taken conditional branches sent to a wrong
  // target, and how its load used a value
  std::vector<uint16_t> misses_at;
  std::vector<uint16_t> cond_target_misses_at;
  std::vector<uint8_t> value_use;  // 0 not used, 1 used and right, 2 used and wrong
  std::vector<size_t> reset_points;  // commit positions at which a reset restarted the trace
  uint64_t max_inflight_at_flush = 0;  // used instances of one load awaiting commit at a redirect
  uint64_t window_loads = 0;
  uint64_t last_commit_cycle = 0;
  std::vector<EarlyRename> early_renames;
};

enum : uint8_t { kValueUnused = 0, kValueRight = 1, kValueWrong = 2 };

class Core {
 public:
  Core(const Trace &trace, const CoreConfig &config, uint64_t seed, Log &log, PortModel &model);

  // Restart after reset at the first instruction not yet committed
  void reset();
  uint64_t boot_addr() const;

  // Outputs of this cycle, seen before its inputs are chosen
  bool reads_outputs() const { return config_.override_redirect > 0 || config_.waiting_redirect > 0; }
  void peek(const PortsOut &out);
  // Inputs for this cycle
  void decide(uint64_t cycle, PortsIn &in);
  // Outputs of this cycle
  void observe(uint64_t cycle, const PortsIn &in, const PortsOut &out);

  bool finished() const { return commit_pos_ >= trace_.insts.size(); }
  bool hung(uint64_t cycle) const { return cycle > last_progress_ + config_.watchdog; }
  const CoreStats &stats() const { return stats_; }
  size_t commit_pos() const { return commit_pos_; }
  int live_blocks() const;
  void describe(int count) const;

  // First-cycle accesses after reset, aimed at the block now on the fetch port
  void first_cycle_accesses(uint64_t cycle, const PortsOut &peek, PortsIn &in);
  // Nothing transferred is left to resolve, commit or validate
  bool drained() const;
  bool hold_commits = false;
  bool no_redirects = false;
  bool quiet = false;
  bool stall_fetch = false;

  // Backend redirect at the last instruction of the youngest block, on the path
  bool redirect_youngest(uint64_t cycle, PortsIn &in);
  // Writeback with a tag that no tracker entry can hold (value prediction disabled)
  void stray_writeback(PortsIn &in);

 private:
  struct Cursor {
    bool on_path = true;
    size_t tpos = 0;
    bool exact = true;
    int64_t prev = -1;
  };
  struct Block {
    uint64_t serial = 0;
    int idx = 0;
    FetchBlock fb;
    uint64_t fetched = 0;
    Cursor before;
    bool on_path = false;
    size_t tpos0 = 0;
    size_t count = 0;
    bool diverged = false;
    size_t div_pos = 0;
    bool needs_succ = false;
    bool succ_checked = false;
    bool pd_done = false;
    uint64_t pd_due = 0;
    bool planned = false;
    bool plan_redirect = false;
    size_t plan_pos = 0;
    bool plan_extra = false;
    bool resolved = false;
    uint64_t resolve_due = 0;
    bool redirected = false;
    uint64_t redirect_cycle = 0;
    size_t committed = 0;
    bool complete = false;
    bool loads_made = false;
    uint64_t rename_due = 0;
  };
  struct Load {
    uint64_t serial = 0;
    size_t tpos = 0;
    int idx = 0;
    int offset = 0;
    bool requested = false;
    uint64_t request_cycle = 0;
    bool answered = false;
    bool hit = false;
    uint64_t predicted = 0;
    int tag = 0;
    uint64_t wb_due = 0;
    bool wb_sent = false;
    uint64_t wb_cycle = 0;
    bool flushed = false;
    uint64_t replay_due = 0;
    bool committed = false;
  };
  using LoadKey = std::pair<uint64_t, size_t>;
  struct Early {
    int idx = 0;
    int offset = 0;
    uint64_t due = 0;
    bool requested = false;
    bool answered = false;
    uint64_t cycle = 0;
    RenameRsp rsp;
  };

  Block *find(uint64_t serial);
  int find_pos(uint64_t serial) const;
  int offset_in(const Block &block, size_t tpos) const;
  void walk(Block &block);
  bool predecode(const Block &block, PdRedirect &pd) const;
  void plan(Block &block);
  BeRedirect redirect_at(const Block &block, size_t tpos) const;
  void squash_after(size_t pos, size_t keep_count);
  void apply_be(uint64_t cycle, size_t pos, size_t tpos);
  void apply_pd(uint64_t cycle, size_t pos, const PdRedirect &pd);
  void make_loads(Block &block, uint64_t cycle);
  void plan_early_renames(const Block &block);
  void early_renames(uint64_t cycle, PortsIn &in, int &lane);
  void commit(uint64_t cycle, PortsIn &in);
  void redirects(uint64_t cycle, PortsIn &in);
  bool values_unsettled(uint64_t cycle) const;
  bool redirect_overridden(uint64_t cycle, PortsIn &in);
  bool redirect_waiting(uint64_t cycle, PortsIn &in);
  void transfer(uint64_t cycle, const FetchBlock &fb);
  void flush(uint64_t cycle, int idx, int fetch_idx, bool &drop_transfer);
  int rand_range(int low, int high);
  bool chance(double p);

  const Trace &trace_;
  CoreConfig config_;
  std::mt19937_64 rng_;
  Log &log_;
  PortModel &model_;
  CoreStats stats_;

  std::deque<Block> blocks_;
  std::map<LoadKey, Load> loads_;
  std::map<LoadKey, Early> early_;
  Cursor cursor_;
  uint64_t serial_ = 0;
  size_t commit_pos_ = 0;
  uint64_t last_progress_ = 0;
  RenameReq last_req_[kRenameLanes];
  LoadKey last_req_key_[kRenameLanes];
  bool last_req_early_[kRenameLanes] = {};
  RenameReq prev_req_[kRenameLanes];
  LoadKey prev_req_key_[kRenameLanes];
  bool prev_req_early_[kRenameLanes] = {};
  bool sent_redirect_ = false;
  bool flush_awaited_ = false;
  int flush_after_idx_ = 0;
  uint64_t flush_after_serial_ = 0;
  uint64_t last_load_commit_ = 0;
  uint64_t hold_wb_serial_ = 0;
  size_t hold_wb_tpos_ = 0;
  bool gate_valid_ = false;
  LoadKey gate_key_{0, 0};
  bool first_rename_check_ = false;
  bool first_rename_sent_ = false;
  bool peeked_ = false;
  PortsOut peek_;
  bool sent_before_ = false;     // a redirect or correction was presented last cycle
  bool waited_ = false;          // a block was offered last cycle, not taken, with no flush
  FetchBlock waited_block_;
  int own_flush_idx_ = -1;       // flush of a redirect whose block the core does not hold
  uint64_t own_flush_cycle_ = 0;
};

}  // namespace sbp
