// Core model around the block

#include "sbp_core.h"

#include <algorithm>

namespace sbp {

namespace {

// A block is taken at or after its first offer, and no instruction of it may
// commit within four cycles of that offer (Interface, Commit port)
constexpr uint64_t kCommitAfterFetch = 4;

}  // namespace

Core::Core(const Trace &trace, const CoreConfig &config, uint64_t seed, Log &log,
           PortModel &model)
    : trace_(trace), config_(config), rng_(seed), log_(log), model_(model) {
  stats_.misses_at.assign(trace.insts.size(), 0);
  stats_.cond_target_misses_at.assign(trace.insts.size(), 0);
  stats_.value_use.assign(trace.insts.size(), kValueUnused);
  reset();
}

int Core::rand_range(int low, int high) {
  if (high <= low) return low;
  return low + static_cast<int>(rng_() % static_cast<uint64_t>(high - low + 1));
}

bool Core::chance(double p) {
  return p > 0 && static_cast<double>(rng_() % 1000000) < p * 1000000.0;
}

void Core::reset() {
  if (commit_pos_ > 0) stats_.reset_points.push_back(commit_pos_);
  blocks_.clear();
  loads_.clear();
  early_.clear();
  cursor_ = Cursor{};
  cursor_.tpos = commit_pos_;
  flush_awaited_ = false;
  for (RenameReq &req : last_req_) req = RenameReq{};
  for (RenameReq &req : prev_req_) req = RenameReq{};
  for (int lane = 0; lane < kRenameLanes; lane++) last_req_early_[lane] = prev_req_early_[lane] = false;
  gate_valid_ = false;
  first_rename_check_ = false;
  first_rename_sent_ = false;
  peeked_ = false;
  sent_before_ = false;
  waited_ = false;
  own_flush_idx_ = -1;
}

uint64_t Core::boot_addr() const {
  size_t pos = std::min(commit_pos_, trace_.insts.size() - 1);
  return trace_.insts[pos].pc;
}

int Core::live_blocks() const {
  int count = 0;
  for (const Block &block : blocks_) count += block.complete ? 0 : 1;
  return count;
}

Core::Block *Core::find(uint64_t serial) {
  for (Block &block : blocks_) {
    if (block.serial == serial) return &block;
  }
  return nullptr;
}

int Core::find_pos(uint64_t serial) const {
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    if (blocks_[pos].serial == serial) return static_cast<int>(pos);
  }
  return -1;
}

int Core::offset_in(const Block &block, size_t tpos) const {
  return static_cast<int>((trace_.insts[tpos].pc - window_base(block.fb.start_pc)) >> 1);
}

// Follow the committed path through a block's predicted range
void Core::walk(Block &block) {
  block.count = 0;
  block.diverged = false;
  block.needs_succ = false;
  block.succ_checked = false;
  if (!block.on_path) return;
  const FetchBlock &fb = block.fb;
  uint64_t base = window_base(fb.start_pc);
  uint64_t limit = std::min(fb.last_pc(), base + 30);
  size_t pos = block.tpos0;
  while (pos < trace_.insts.size()) {
    const Inst &inst = trace_.insts[pos];
    if (inst.pc < fb.start_pc || inst.pc > limit) break;
    int offset = static_cast<int>((inst.pc - base) >> 1);
    block.count++;
    pos++;
    bool predicted_here = fb.taken && offset == fb.cfi_off;
    if (inst.taken) {
      if (predicted_here) {
        block.needs_succ = true;
      } else {
        block.diverged = true;
        block.div_pos = pos - 1;
      }
      break;
    }
    if (predicted_here) {
      block.diverged = true;
      block.div_pos = pos - 1;
      break;
    }
  }

  // A predicted CFI that no instruction starts at
  if (!block.diverged && !block.needs_succ && fb.taken && block.count > 0) {
    block.diverged = true;
    block.div_pos = block.tpos0 + block.count - 1;
  }
}

// Compare a fetched block with the static code
bool Core::predecode(const Block &block, PdRedirect &pd) const {
  const FetchBlock &fb = block.fb;
  uint64_t base = window_base(fb.start_pc);
  bool predicted_exists = false;
  if (fb.taken) {
    const StaticInst *at = trace_.lookup(base + 2 * static_cast<uint64_t>(fb.cfi_off));
    predicted_exists = at && at->kind != Kind::None;
  }
  int scan_end = predicted_exists ? fb.cfi_off - 1 : 15;
  if (!fb.taken) scan_end = 15;

  uint64_t pc = fb.start_pc;
  while (pc <= base + 30) {
    int offset = static_cast<int>((pc - base) >> 1);
    if (offset > scan_end) break;
    const StaticInst *code = trace_.lookup(pc);
    if (code && is_direct_uncond(code->kind)) {
      pd.ftq_idx = fb.ftq_idx;
      pd.cfi_valid = true;
      pd.offset = offset;
      pd.kind = code->kind;
      pd.rvc = code->size == 2;
      pd.target = code->kind == Kind::Ret ? 0 : code->target;
      return true;
    }
    pc += code ? static_cast<uint64_t>(code->size) : 2;
  }
  if (fb.taken && !predicted_exists) {
    pd = PdRedirect{};
    pd.ftq_idx = fb.ftq_idx;
    pd.cfi_valid = false;
    return true;
  }
  return false;
}

void Core::plan(Block &block) {
  block.planned = true;
  if (block.diverged) {
    block.plan_redirect = true;
    block.plan_pos = block.div_pos;
  } else if (block.count > 0 && chance(config_.extra_redirect)) {
    block.plan_redirect = true;
    block.plan_extra = true;
    block.plan_pos = block.tpos0 + static_cast<size_t>(rand_range(0, static_cast<int>(block.count) - 1));
  }
}

BeRedirect Core::redirect_at(const Block &block, size_t tpos) const {
  const Inst &inst = trace_.insts[tpos];
  BeRedirect be;
  be.ftq_idx = block.idx;
  be.offset = offset_in(block, tpos);
  be.kind = inst.kind;
  be.rvc = inst.size == 2;
  be.taken = inst.taken;
  be.target = inst.next_pc();
  return be;
}

// Drop every block after pos and the instructions of pos past keep
void Core::squash_after(size_t pos, size_t keep) {
  while (blocks_.size() > pos + 1) {
    uint64_t serial = blocks_.back().serial;
    for (auto it = loads_.lower_bound({serial, 0}); it != loads_.end() && it->first.first == serial;) {
      it = loads_.erase(it);
    }
    blocks_.pop_back();
  }
  const Block &block = blocks_[pos];
  for (auto it = loads_.lower_bound({block.serial, block.tpos0 + keep});
       it != loads_.end() && it->first.first == block.serial;) {
    it = loads_.erase(it);
  }
}

void Core::apply_be(uint64_t cycle, size_t pos, size_t tpos) {
  Block &block = blocks_[pos];
  flush_awaited_ = true;
  flush_after_idx_ = block.idx;
  flush_after_serial_ = block.serial;
  block.count = tpos - block.tpos0 + 1;
  block.diverged = false;
  block.needs_succ = false;
  block.resolved = true;
  block.redirected = true;
  block.redirect_cycle = cycle;
  block.pd_done = true;
  squash_after(pos, block.count);
  Block &kept = blocks_[pos];
  if (kept.committed >= kept.count && !kept.complete) {
    kept.complete = true;
    stats_.committed_blocks++;
  }
  cursor_ = Cursor{};
  cursor_.tpos = kept.tpos0 + kept.count;
  cursor_.exact = true;
  cursor_.prev = static_cast<int64_t>(kept.serial);
  stats_.be_sent++;
}

void Core::apply_pd(uint64_t cycle, size_t pos, const PdRedirect &pd) {
  (void)cycle;
  Block &block = blocks_[pos];
  flush_awaited_ = true;
  flush_after_idx_ = block.idx;
  flush_after_serial_ = block.serial;
  FetchBlock &fb = block.fb;
  fb.taken = pd.cfi_valid;
  if (pd.cfi_valid) {
    fb.cfi_off = pd.offset;
    fb.cfi_kind = pd.kind;
    fb.straddle = pd.offset == 15 && !pd.rvc;
    fb.end_off = pd.offset + ((pd.rvc || fb.straddle) ? 0 : 1);
  } else {
    fb.end_off = 15;
    fb.straddle = false;
  }
  block.pd_done = true;
  squash_after(pos, block.on_path ? block.count : 0);
  Block &kept = blocks_[pos];
  cursor_ = Cursor{};
  cursor_.prev = static_cast<int64_t>(kept.serial);
  if (kept.on_path) {
    walk(kept);
    cursor_.on_path = !kept.diverged;
    cursor_.tpos = kept.tpos0 + kept.count;
    cursor_.exact = pd.cfi_valid && pd.kind != Kind::Ret;
    if (kept.count == 0) cursor_.on_path = false;
  } else {
    cursor_.on_path = false;
  }
  stats_.pd_sent++;
}

void Core::make_loads(Block &block, uint64_t cycle) {
  block.loads_made = true;
  if (!block.on_path) return;
  for (size_t i = 0; i < block.count; i++) {
    size_t tpos = block.tpos0 + i;
    if (!trace_.insts[tpos].is_load) continue;
    Load load;
    load.serial = block.serial;
    load.tpos = tpos;
    load.idx = block.idx;
    load.offset = offset_in(block, tpos);
    load.wb_due = std::max(cycle + 1, block.fetched + static_cast<uint64_t>(
                                                         rand_range(config_.rename_min, config_.rename_max)));
    loads_[{block.serial, tpos}] = load;
  }
}

// Pick loads of a transferred block to ask for early
void Core::plan_early_renames(const Block &block) {
  for (size_t i = 0; i < block.count; i++) {
    size_t tpos = block.tpos0 + i;
    if (!trace_.insts[tpos].is_load || !chance(config_.early_rename)) continue;
    Early early;
    early.idx = block.idx;
    early.offset = offset_in(block, tpos);
    early.due = block.fetched + static_cast<uint64_t>(rand_range(config_.early_rename_min, config_.early_rename_max));
    early_[{block.serial, tpos}] = early;
  }
}

// Requests that may come before the prediction is released. A load whose
// usual request went first, or that left its block, is not asked early.
void Core::early_renames(uint64_t cycle, PortsIn &in, int &lane) {
  for (auto it = early_.begin(); it != early_.end();) {
    Early &early = it->second;
    int pos = find_pos(it->first.first);
    auto load = loads_.find(it->first);
    bool gone = pos < 0;
    if (!gone) {
      const Block &block = blocks_[static_cast<size_t>(pos)];
      gone = it->first.second >= block.tpos0 + block.count;
    }
    bool late = !early.requested && load != loads_.end() && load->second.requested;
    if (gone || late) {
      it = early_.erase(it);
      continue;
    }
    if (!early.requested && early.due <= cycle && lane < kRenameLanes) {
      early.requested = true;
      early.cycle = cycle;
      in.rename[lane] = RenameReq{true, early.idx, early.offset};
      last_req_key_[lane] = it->first;
      last_req_early_[lane++] = true;
    }
    ++it;
  }
}

void Core::transfer(uint64_t cycle, const FetchBlock &fb) {
  Block block;
  block.serial = ++serial_;
  block.idx = fb.ftq_idx;
  block.fb = fb;
  block.fetched = cycle;
  block.before = cursor_;
  block.pd_due = cycle + static_cast<uint64_t>(rand_range(config_.pd_min, config_.pd_max));
  block.resolve_due = cycle + static_cast<uint64_t>(rand_range(config_.resolve_min, config_.resolve_max));
  if (chance(config_.early_resolve)) {
    block.pd_due = cycle + 1;
    block.resolve_due = cycle + 1;
    stats_.early_resolved++;
  }
  if (fb.straddle) stats_.straddle_blocks++;

  if (cursor_.on_path && cursor_.tpos >= trace_.insts.size() && cursor_.prev >= 0) {
    // Past the end of the trace every successor is accepted
    Block *prev = find(static_cast<uint64_t>(cursor_.prev));
    if (prev) prev->succ_checked = true;
  }
  if (cursor_.on_path && cursor_.tpos < trace_.insts.size()) {
    const Inst &next = trace_.insts[cursor_.tpos];
    bool match = fb.start_pc == next.pc;
    if (!match && cursor_.tpos > 0) {
      // The block starts inside a 4-byte instruction that ends the previous window
      const Inst &prior = trace_.insts[cursor_.tpos - 1];
      match = prior.size == 4 && !prior.taken && fb.start_pc == prior.pc + 2 && (fb.start_pc & 31) == 0;
      if (match) stats_.offset15_continued++;
    }
    Block *prev = cursor_.prev >= 0 ? find(static_cast<uint64_t>(cursor_.prev)) : nullptr;
    if (match) {
      block.on_path = true;
      block.tpos0 = cursor_.tpos;
      if (prev) prev->succ_checked = true;
    } else {
      if (cursor_.exact || !prev || prev->count == 0) {
        log_.error(cycle, "block " + std::to_string(fb.ftq_idx) + " starts at " + hex(fb.start_pc) +
                              " but the path continues at " + hex(next.pc));
      }
      if (prev && prev->count > 0 && !prev->resolved) {
        prev->diverged = true;
        prev->div_pos = prev->tpos0 + prev->count - 1;
        prev->succ_checked = true;
      }
    }
  }

  if (block.on_path) {
    walk(block);
    if (config_.early_rename > 0) plan_early_renames(block);

    // A 4-byte non-CFI at offset 15 stays in this block, which does not straddle
    uint64_t last_half = window_base(fb.start_pc) + 30;
    for (size_t i = 0; i < block.count; i++) {
      const Inst &inst = trace_.insts[block.tpos0 + i];
      if (inst.pc != last_half || inst.size != 4 || is_cfi(inst.kind)) continue;
      stats_.offset15_plain++;
      if (fb.straddle) {
        log_.error(cycle, "block " + std::to_string(fb.ftq_idx) + " at " + hex(fb.start_pc) +
                              " straddles over a 4-byte non-CFI at offset 15");
      }
    }

    cursor_ = Cursor{};
    cursor_.on_path = !block.diverged && block.count > 0;
    cursor_.tpos = block.tpos0 + block.count;
    cursor_.exact = false;
    cursor_.prev = static_cast<int64_t>(block.serial);
  } else {
    stats_.wrong_path_blocks++;
    cursor_.on_path = false;
  }
  blocks_.push_back(block);
}

void Core::flush(uint64_t cycle, int idx, int fetch_idx, bool &drop_transfer) {
  // Keep a block sent again after its override, because it is older than the correction's flush
  drop_transfer = drop_transfer || ftq_inc(fetch_idx) != idx;

  // Skip the flush after a redirect of the block on the port, because the core holds no block
  // younger than that one. With 48 blocks in flight it names the oldest block, which must stay.
  if (cycle == own_flush_cycle_ && idx == own_flush_idx_) {
    own_flush_idx_ = -1;
    return;
  }

  // Skip the flush of our own redirect, whose younger blocks are already dropped. With 48
  // blocks in flight its index is also the oldest block's, which must stay.
  if (flush_awaited_ && idx == ftq_inc(flush_after_idx_) && find(flush_after_serial_)) {
    flush_awaited_ = false;
    return;
  }
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    if (blocks_[pos].idx != idx || blocks_[pos].complete) continue;
    cursor_ = blocks_[pos].before;
    if (pos == 0) {
      for (const Block &block : blocks_) {
        for (auto it = loads_.lower_bound({block.serial, 0});
             it != loads_.end() && it->first.first == block.serial;) {
          it = loads_.erase(it);
        }
      }
      blocks_.clear();
    } else {
      squash_after(pos - 1, blocks_[pos - 1].count);
    }
    // Reopen the successor check only when the flushed block was on the path
    Block *prev = cursor_.prev >= 0 ? find(static_cast<uint64_t>(cursor_.prev)) : nullptr;
    if (prev && !prev->diverged && cursor_.on_path) prev->succ_checked = false;
    return;
  }
}

void Core::commit(uint64_t cycle, PortsIn &in) {
  in.commit_count = 0;
  if (hold_commits) return;
  if (chance(config_.commit_stall)) {
    stats_.commit_stall_cycles++;
    return;
  }
  int lanes = 0;
  int count = 0;
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    Block &block = blocks_[pos];
    if (block.complete) continue;
    if (!block.on_path || !block.resolved) break;
    if (block.redirected && block.redirect_cycle >= cycle) break;

    // Commit nothing before the block's releases are in the tracker
    if (cycle < block.fetched + kCommitAfterFetch) break;
    if (block.tpos0 + block.committed != commit_pos_) {
      log_.error(cycle, "harness lost the commit position");
      return;
    }
    while (block.committed < block.count) {
      size_t tpos = block.tpos0 + block.committed;
      const Inst &inst = trace_.insts[tpos];
      bool last = block.committed + 1 == block.count;
      bool lane = is_cfi(inst.kind) || inst.is_load || last;
      if (count >= kCommitMax || (lane && lanes >= kCommitLanes)) goto done;

      // Younger than a used prediction: wait for its flush window or replay
      if (gate_valid_) {
        auto gate = loads_.find(gate_key_);
        if (gate == loads_.end()) {
          gate_valid_ = false;
        } else if (gate->second.flushed || cycle < gate->second.wb_cycle + 2) {
          goto done;
        } else {
          gate_valid_ = false;
        }
      }

      Load *load = nullptr;
      if (inst.is_load) {
        auto found = loads_.find({block.serial, tpos});
        if (found == loads_.end()) {
          log_.error(cycle, "harness has no record of a load at " + hex(inst.pc));
          return;
        }
        load = &found->second;
        if (!load->answered) goto done;
        if (config_.load_commit_gap > 0 && last_load_commit_ > 0 &&
            cycle < last_load_commit_ + static_cast<uint64_t>(config_.load_commit_gap)) {
          goto done;
        }
        if (load->hit && (!load->wb_sent || load->wb_cycle >= cycle)) goto done;
      }

      if (lane) {
        CommitLane &out = in.commit[lanes++];
        out.valid = true;
        out.ftq_idx = block.idx;
        out.offset = offset_in(block, tpos);
        out.kind = inst.kind;
        out.rvc = inst.size == 2;
        out.taken = inst.taken;
        out.target = inst.taken ? inst.target : 0;
        out.is_load = inst.is_load;
        out.value = inst.value;
        out.last = last;
      }
      count++;
      block.committed++;
      commit_pos_++;
      stats_.committed++;
      last_progress_ = cycle;
      stats_.last_commit_cycle = cycle;
      if (load) {
        last_load_commit_ = cycle;
        load->committed = true;
        stats_.committed_loads++;
        if (cycle >= config_.measure_from) stats_.window_loads++;
        if (load->hit) {
          stats_.value_use[tpos] = load->predicted == inst.value ? kValueRight : kValueWrong;
          stats_.used_committed++;
          gate_valid_ = true;
          gate_key_ = {block.serial, tpos};
        }
      }
      if (last) {
        block.complete = true;
        stats_.committed_blocks++;
        if (cycle >= config_.measure_from) stats_.window_blocks++;
      }
    }
  }
done:
  in.commit_count = count;
}

void Core::redirects(uint64_t cycle, PortsIn &in) {
  // Pick the oldest backend redirect: a replay or a resolved misprediction
  bool have_be = false;
  size_t be_pos = 0;
  size_t be_tpos = 0;
  bool be_replay = false;
  LoadKey be_load{0, 0};
  for (auto &[key, load] : loads_) {
    if (!load.flushed || load.replay_due > cycle) continue;
    int pos = find_pos(key.first);
    if (pos < 0) continue;
    if (!have_be || static_cast<size_t>(pos) < be_pos ||
        (static_cast<size_t>(pos) == be_pos && key.second < be_tpos)) {
      have_be = true;
      be_pos = static_cast<size_t>(pos);
      be_tpos = key.second;
      be_replay = true;
      be_load = key;
    }
  }
  // A pending replay squashes everything younger, so nothing younger resolves first
  int replay_pos = -1;
  size_t replay_tpos = 0;
  for (auto &[key, load] : loads_) {
    if (!load.flushed) continue;
    int pos = find_pos(key.first);
    if (pos >= 0 && (replay_pos < 0 || pos < replay_pos || (pos == replay_pos && key.second < replay_tpos))) {
      replay_pos = pos;
      replay_tpos = key.second;
    }
  }
  bool allow_past_replay = replay_pos >= 0 && chance(config_.past_hold);
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    Block &block = blocks_[pos];
    if (!block.on_path || block.resolved || block.complete) continue;

    // Resolve past a pending replay only when allowed, so that the hold on the load outlives it
    if (replay_pos >= 0 && static_cast<int>(pos) > replay_pos && !allow_past_replay) break;
    if (!block.pd_done && !(config_.force_pd_be && block.diverged)) continue;
    if (cycle < block.resolve_due) continue;
    if (!block.diverged && block.needs_succ && !block.succ_checked) continue;
    if (!block.planned) plan(block);

    // Let only a redirect younger than the load go first in the replay's own block
    if (static_cast<int>(pos) == replay_pos && block.plan_redirect &&
        (!allow_past_replay || block.plan_pos <= replay_tpos)) {
      break;
    }
    if (!block.plan_redirect) {
      block.resolved = true;
      continue;
    }

    // Keep clear of a flush request that may still come for a load at or before the redirect
    bool unsettled = false;
    for (auto it = loads_.lower_bound({block.serial, 0});
         it != loads_.end() && it->first.first == block.serial && it->first.second <= block.plan_pos; ++it) {
      if (it->second.wb_sent && cycle <= it->second.wb_cycle + 1) unsettled = true;
    }
    if (unsettled) break;
    if (!have_be || pos < be_pos || (pos == be_pos && block.plan_pos < be_tpos)) {
      have_be = true;
      be_pos = pos;
      be_tpos = block.plan_pos;
      be_replay = false;
    }
    break;
  }

  if (have_be && !be_replay && replay_pos >= 0 &&
      (static_cast<int>(be_pos) > replay_pos || (static_cast<int>(be_pos) == replay_pos && be_tpos > replay_tpos))) {
    stats_.redirects_past_hold++;
  }

  // Redirect at a mispredicted load in the cycle of its writeback
  bool meet = false;
  LoadKey meet_key{0, 0};
  bool recent_mismatch = false;
  for (const auto &[key, load] : loads_) {
    if (load.wb_sent && cycle <= load.wb_cycle + 1 && load.predicted != trace_.insts[key.second].value) {
      recent_mismatch = true;
    }
  }
  if (config_.wb_redirect_meet > 0 && !have_be && !recent_mismatch) {
    for (auto &[key, load] : loads_) {
      if (!load.answered || !load.hit || load.wb_sent || load.flushed || load.wb_due > cycle) continue;
      if (load.predicted == trace_.insts[key.second].value) continue;
      int pos = find_pos(key.first);
      if (pos < 0 || (replay_pos >= 0 && pos >= replay_pos)) continue;
      const Block &block = blocks_[static_cast<size_t>(pos)];
      if (!block.on_path || block.complete || !block.pd_done) continue;
      if (!chance(config_.wb_redirect_meet)) continue;
      bool unsettled = false;
      for (auto it = loads_.lower_bound({key.first, 0}); it != loads_.end() && it->first.first == key.first &&
                                                         it->first.second < key.second; ++it) {
        if (it->second.wb_sent && cycle <= it->second.wb_cycle + 1) unsettled = true;
      }
      if (unsettled) continue;
      meet = true;
      meet_key = key;
      have_be = true;
      be_pos = static_cast<size_t>(pos);
      be_tpos = key.second;
      be_replay = false;
      break;
    }
  }

  // Predecode corrections
  bool have_pd = false;
  size_t pd_pos = 0;
  PdRedirect pd;
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    Block &block = blocks_[pos];
    if (block.pd_done || block.complete) continue;
    bool forced = have_be && config_.force_pd_be && pos >= be_pos;
    if (cycle < block.pd_due && !forced) continue;
    PdRedirect candidate;
    if (!predecode(block, candidate)) {
      if (cycle >= block.pd_due) {
        block.pd_done = true;
        make_loads(block, cycle);
      }
      continue;
    }
    if (have_be && !forced) {
      block.pd_due = cycle + 1;
      break;
    }
    have_pd = true;
    pd_pos = pos;
    pd = candidate;
    break;
  }

  // Send and apply the backend redirect, which wins over a correction
  if (have_be) {
    Block &block = blocks_[be_pos];
    BeRedirect be = redirect_at(block, be_tpos);
    if (be_replay) {
      const Inst &inst = trace_.insts[be_tpos];
      be.kind = Kind::None;
      be.taken = false;
      be.replay = true;
      be.target = inst.pc + static_cast<uint64_t>(inst.size);
      stats_.replays++;
      Load &load = loads_[be_load];
      if (load.committed) stats_.replay_after_commit++;
      if (load.committed && !block.complete) stats_.replay_mid_block++;
      if (block.complete) stats_.replay_after_last++;
      if (gate_valid_ && gate_key_ == be_load) gate_valid_ = false;
    } else if (meet) {
      stats_.wb_redirect_meetings++;
      Load &load = loads_[meet_key];
      load.wb_sent = true;
      load.wb_cycle = cycle;
      in.wb[0].valid = true;
      in.wb[0].tag = load.tag;
      in.wb[0].value = trace_.insts[meet_key.second].value;
      stats_.validated++;
    } else if (block.plan_extra) {
      stats_.extra_redirects++;
    } else if (trace_.insts[be_tpos].kind == Kind::Cond) {
      stats_.mispredict_cond++;

      // Predicted taken in the right direction, so the target was wrong
      bool predicted_taken = block.fb.taken && block.fb.cfi_off == be.offset;
      if (predicted_taken && trace_.insts[be_tpos].taken) {
        stats_.cond_target_misses_at[be_tpos]++;
      } else {
        stats_.misses_at[be_tpos]++;
      }
    } else {
      stats_.mispredict_other++;
      stats_.target_miss_by_pc[trace_.insts[be_tpos].pc]++;
      stats_.misses_at[be_tpos]++;
    }

    // Count the used instances of each load still waiting to commit
    std::map<uint64_t, uint64_t> waiting;
    for (const auto &[key, load] : loads_) {
      if (load.hit && !load.committed) waiting[trace_.insts[key.second].pc]++;
    }
    for (const auto &[pc, count] : waiting) stats_.max_inflight_at_flush = std::max(stats_.max_inflight_at_flush, count);
    in.be_valid = true;
    in.be = be;

    // Optionally validate a load in the same cycle as the redirect that squashes it
    if (config_.wb_squash_collide > 0) {
      for (auto &[key, load] : loads_) {
        int pos = find_pos(key.first);
        bool squashed = pos > static_cast<int>(be_pos) ||
                        (pos == static_cast<int>(be_pos) && key.second > be_tpos);
        if (squashed && load.hit && !load.wb_sent && chance(config_.wb_squash_collide)) {
          in.wb[kWritebackPorts - 1].valid = true;
          in.wb[kWritebackPorts - 1].tag = load.tag;
          in.wb[kWritebackPorts - 1].value = trace_.insts[key.second].value;
          stats_.wb_squash_collisions++;
          if (load.predicted == trace_.insts[key.second].value) stats_.wb_squash_matching++;
          break;
        }
      }
    }

    if (be_replay) loads_[be_load].flushed = false;
    hold_wb_serial_ = blocks_[be_pos].serial;
    hold_wb_tpos_ = be_tpos;
    apply_be(cycle, be_pos, be_tpos);
    sent_redirect_ = true;
    if (have_pd) {
      in.pd_valid = true;
      in.pd = pd;
      if (pd_pos < blocks_.size()) blocks_[pd_pos].pd_done = true;
    }
  } else if (have_pd) {
    in.pd_valid = true;
    in.pd = pd;
    apply_pd(cycle, pd_pos, pd);
    sent_redirect_ = true;
  }

}

void Core::peek(const PortsOut &out) {
  peeked_ = true;
  peek_ = out;
}

// A replay pending or a mismatching writeback in this or the last cycle
bool Core::values_unsettled(uint64_t cycle) const {
  for (const auto &[key, load] : loads_) {
    if (load.flushed) return true;
    if (load.wb_sent && cycle <= load.wb_cycle + 1 && load.predicted != trace_.insts[key.second].value) return true;
  }
  return false;
}

// Redirect an on-path block in the cycle in which S3 overrides it. The override
// squashes the block here, and the port shows it again with the corrected range.
bool Core::redirect_overridden(uint64_t cycle, PortsIn &in) {
  const PortsOut &out = peek_;
  if (!out.flush_valid || sent_before_ || config_.override_redirect <= 0) return false;
  int pos = -1;
  for (size_t i = 0; i < blocks_.size(); i++) {
    if (blocks_[i].idx == out.flush_idx && !blocks_[i].complete) pos = static_cast<int>(i);
  }
  if (pos < 0) return false;
  const Block &block = blocks_[static_cast<size_t>(pos)];
  if (!block.on_path || block.count == 0 || block.committed > 0 || block.pd_done || block.resolved) return false;
  if (values_unsettled(cycle) || !chance(config_.override_redirect)) return false;

  size_t tpos = block.tpos0 + static_cast<size_t>(rand_range(0, static_cast<int>(block.count) - 1));
  in.be_valid = true;
  in.be = redirect_at(block, tpos);
  own_flush_idx_ = ftq_inc(block.idx);
  own_flush_cycle_ = cycle + 1;
  sent_redirect_ = true;
  stats_.override_redirects++;
  return true;
}

// Hold fetch and redirect the on-path block that waited on the port last cycle.
// It stays on the port with the corrected range, and the corrected path follows it.
bool Core::redirect_waiting(uint64_t cycle, PortsIn &in) {
  const PortsOut &out = peek_;
  if (!waited_ || sent_before_ || !out.fetch_valid || out.flush_valid || config_.waiting_redirect <= 0) return false;
  if (out.fetch.ftq_idx != waited_block_.ftq_idx || out.fetch.start_pc != waited_block_.start_pc) return false;
  if (!cursor_.on_path || cursor_.tpos >= trace_.insts.size() || trace_.insts[cursor_.tpos].pc != out.fetch.start_pc) {
    return false;
  }
  Block waiting;
  waiting.idx = out.fetch.ftq_idx;
  waiting.fb = out.fetch;
  waiting.on_path = true;
  waiting.tpos0 = cursor_.tpos;
  walk(waiting);
  if (waiting.count == 0 || values_unsettled(cycle) || !chance(config_.waiting_redirect)) return false;

  // Pick the first instruction in one redirect of four, else any
  size_t tpos = waiting.tpos0;
  if (!chance(0.25)) tpos += static_cast<size_t>(rand_range(0, static_cast<int>(waiting.count) - 1));
  in.fetch_ready = false;
  in.be_valid = true;
  in.be = redirect_at(waiting, tpos);
  own_flush_idx_ = ftq_inc(waiting.idx);
  own_flush_cycle_ = cycle + 1;
  sent_redirect_ = true;
  stats_.waiting_redirects++;
  if (tpos == waiting.tpos0) stats_.waiting_first++;
  if (!in.be.taken) stats_.waiting_not_taken++;
  return true;
}

bool Core::drained() const {
  for (const Block &block : blocks_) {
    if (!block.complete) return false;
  }
  return true;
}

void Core::decide(uint64_t cycle, PortsIn &in) {
  in.fetch_ready = chance(config_.fetch_ready) && !stall_fetch && cycle >= config_.fetch_from;
  if (!in.fetch_ready && !stall_fetch && !quiet) stats_.fetch_stall_cycles++;
  sent_redirect_ = false;
  hold_wb_serial_ = 0;
  bool peeked = peeked_;
  peeked_ = false;

  // Stop all traffic so that counters read in different cycles agree
  if (quiet) {
    in.fetch_ready = false;
    return;
  }

  // Send a redirect chosen from the outputs alone, since one is taken a cycle
  bool early = peeked && !no_redirects && (redirect_overridden(cycle, in) || redirect_waiting(cycle, in));
  if (!no_redirects && !early) redirects(cycle, in);

  // Loads of blocks whose predecode finished
  for (Block &block : blocks_) {
    if (block.pd_done && !block.loads_made) make_loads(block, cycle);
  }

  commit(cycle, in);

  // Rename requests, oldest first, and an occasional repeat
  int lane = 0;
  for (bool &early : last_req_early_) early = false;
  for (auto &[key, load] : loads_) {
    if (lane >= kRenameLanes) break;
    if (load.requested || load.wb_due > cycle) continue;
    load.requested = true;
    load.request_cycle = cycle;
    in.rename[lane] = RenameReq{true, load.idx, load.offset};
    last_req_key_[lane++] = key;
  }
  if (config_.early_rename > 0) early_renames(cycle, in, lane);
  if (lane < kRenameLanes && chance(config_.rename_repeat)) {
    for (auto &[key, load] : loads_) {
      if (load.answered && !load.wb_sent && load.hit) {
        in.rename[lane] = RenameReq{true, load.idx, load.offset};
        last_req_key_[lane++] = key;
        break;
      }
    }
  }

  // Writebacks of used predictions, with a periodic backend stall
  int port = 0;
  bool wb_stalled = config_.wb_stall_period > 0 && cycle % config_.wb_stall_period < config_.wb_stall_length;
  for (auto &[key, load] : loads_) {
    if (wb_stalled) break;
    if (port >= kWritebackPorts || in.wb[port].valid) break;
    if (!load.hit || load.wb_sent || load.wb_due > cycle) continue;
    // A mismatch found with a redirect at or after the load would meet it in the FTQ
    if (key.first == hold_wb_serial_ && key.second <= hold_wb_tpos_) continue;
    load.wb_sent = true;
    load.wb_cycle = cycle;
    in.wb[port].valid = true;
    in.wb[port].tag = load.tag;
    in.wb[port].value = trace_.insts[key.second].value;
    stats_.validated++;
    if (load.predicted == trace_.insts[key.second].value) stats_.validated_correct++;
    port++;
  }

  for (int l = 0; l < kRenameLanes; l++) last_req_[l] = in.rename[l];
}

// Print the oldest blocks, so that a hang can be placed between harness and design
void Core::describe(int count) const {
  printf("  harness: %zu blocks held, next commit at instruction %zu of %zu\n", blocks_.size(), commit_pos_,
         trace_.insts.size());
  for (size_t pos = 0; pos < blocks_.size() && static_cast<int>(pos) < count; pos++) {
    const Block &block = blocks_[pos];
    printf("  block %d at %s: %s, %zu of %zu committed, pd %s, %s, %s%s\n", block.idx, hex(block.fb.start_pc).c_str(),
           block.on_path ? "on path" : "wrong path", block.committed, block.count, block.pd_done ? "done" : "pending",
           block.resolved ? "resolved" : "unresolved", block.complete ? "complete" : "open",
           block.needs_succ && !block.succ_checked ? ", successor not yet seen" : "");
  }
  for (const auto &[key, load] : loads_) {
    if (load.flushed) printf("  replay pending for block %d offset %d\n", load.idx, load.offset);
  }
}

bool Core::redirect_youngest(uint64_t cycle, PortsIn &in) {
  if (blocks_.empty() || in.be_valid || in.pd_valid) return false;
  size_t pos = blocks_.size() - 1;
  Block &block = blocks_[pos];
  if (!block.on_path || block.count == 0 || block.complete) return false;
  size_t tpos = block.tpos0 + block.count - 1;
  in.be_valid = true;
  in.be = redirect_at(block, tpos);
  apply_be(cycle, pos, tpos);
  sent_redirect_ = true;
  stats_.youngest_redirects++;
  return true;
}

// Nothing is in flight in the first cycle after reset: the redirect and the
// correction must be ignored, the rename request must miss and the writeback
// must be dropped. A commit would be a protocol error, so none is sent.
void Core::first_cycle_accesses(uint64_t cycle, const PortsOut &peek, PortsIn &in) {
  if (!peek.fetch_valid || trace_.insts.empty()) return;
  in.fetch_ready = true;
  const Inst &inst = trace_.insts[commit_pos_];
  int offset = offset_of(inst.pc);
  in.be_valid = true;
  in.be = BeRedirect{};
  in.be.ftq_idx = peek.fetch.ftq_idx;
  in.be.offset = offset;
  in.be.kind = inst.kind;
  in.be.rvc = inst.size == 2;
  in.be.taken = inst.taken;
  in.be.target = inst.next_pc();
  in.pd_valid = true;
  in.pd = PdRedirect{};
  in.pd.ftq_idx = peek.fetch.ftq_idx;
  in.rename[0] = RenameReq{true, peek.fetch.ftq_idx, offset};
  last_req_[0] = in.rename[0];
  in.wb[0] = LoadWb{true, 0, 0x5a5a};
  first_rename_sent_ = true;
  (void)cycle;
}

void Core::stray_writeback(PortsIn &in) {
  for (LoadWb &wb : in.wb) {
    if (wb.valid) continue;
    wb = LoadWb{true, static_cast<int>(rng_() % 64), rng_()};
    stats_.stray_writebacks++;
    return;
  }
}

void Core::observe(uint64_t cycle, const PortsIn &in, const PortsOut &out) {
  // Rename answers for last cycle's requests
  if (first_rename_check_) {
    first_rename_check_ = false;
    if (out.rename[0].hit) log_.error(cycle, "rename hit for a load asked in the first cycle after reset");
  }
  if (first_rename_sent_) {
    first_rename_sent_ = false;
    first_rename_check_ = true;
  }
  for (int lane = 0; lane < kRenameLanes; lane++) {
    if (!prev_req_[lane].valid) continue;
    if (prev_req_early_[lane]) {
      auto early = early_.find(prev_req_key_[lane]);
      if (early == early_.end()) continue;
      early->second.answered = true;
      early->second.rsp = out.rename[lane];
      continue;
    }
    auto found = loads_.find(prev_req_key_[lane]);
    if (found == loads_.end() || found->second.answered) continue;
    Load &load = found->second;
    load.answered = true;
    load.hit = out.rename[lane].hit;
    if (load.hit) {
      load.predicted = out.rename[lane].value;
      load.tag = out.rename[lane].tag;
      load.wb_due = cycle + static_cast<uint64_t>(rand_range(config_.wb_min, config_.wb_max));
      stats_.hits++;
    }

    // Pair the usual answer with the early one
    auto early = early_.find(found->first);
    if (early != early_.end() && early->second.answered) {
      const Early &first = early->second;
      stats_.early_renames.push_back(
          EarlyRename{load.idx, load.offset, first.cycle, load.request_cycle, first.rsp, out.rename[lane]});
      early_.erase(early);
    }
  }
  uint64_t outstanding = 0;
  for (const auto &[key, load] : loads_) outstanding += (load.hit && !load.wb_sent) ? 1 : 0;
  if (outstanding > stats_.max_outstanding) stats_.max_outstanding = outstanding;
  for (int lane = 0; lane < kRenameLanes; lane++) {
    prev_req_[lane] = last_req_[lane];
    prev_req_key_[lane] = last_req_key_[lane];
    prev_req_early_[lane] = last_req_early_[lane];
    last_req_[lane] = RenameReq{};
    last_req_early_[lane] = false;
  }

  // Value flush request: replay after the load
  if (out.vflush_valid) {
    for (auto &[key, load] : loads_) {
      if (load.idx == out.vflush.ftq_idx && load.offset == out.vflush.offset && load.wb_sent &&
          load.hit && !load.flushed) {
        load.flushed = true;
        load.replay_due = cycle + static_cast<uint64_t>(rand_range(config_.replay_min, config_.replay_max));
      }
    }
  }

  // While fetch is held, check a taken block's target against the block waiting on the port
  if (stall_fetch && out.fetch_valid && !in.fetch_ready && cursor_.on_path && cursor_.prev >= 0 &&
      cursor_.tpos < trace_.insts.size()) {
    Block *prev = find(static_cast<uint64_t>(cursor_.prev));
    if (prev && prev->needs_succ && !prev->succ_checked && !prev->resolved) {
      if (out.fetch.start_pc == trace_.insts[cursor_.tpos].pc) {
        prev->succ_checked = true;
      } else {
        prev->diverged = true;
        prev->div_pos = prev->tpos0 + prev->count - 1;
        prev->succ_checked = true;
      }
    }
  }

  // A block transferred with our own redirect is younger and is flushed next cycle
  bool drop_transfer = sent_redirect_;
  if (out.flush_valid) flush(cycle, out.flush_idx, out.fetch_valid ? out.fetch.ftq_idx : -2, drop_transfer);
  if (out.fetch_valid && in.fetch_ready && !drop_transfer) transfer(cycle, out.fetch);

  // Remember the block left waiting on the port
  sent_before_ = in.be_valid || in.pd_valid;
  waited_ = out.fetch_valid && !in.fetch_ready && !out.flush_valid;
  waited_block_ = out.fetch;

  // Throughput window
  if (cycle >= config_.measure_from) {
    stats_.window_cycles++;
    if (in.fetch_ready && model_.in_flight() < kFtqAllocLimit) stats_.window_unstalled++;
    if (out.fetch_valid && in.fetch_ready && !drop_transfer) stats_.window_transfers++;
  }

  // Forget finished blocks
  while (!blocks_.empty() && blocks_.front().complete) {
    uint64_t serial = blocks_.front().serial;
    bool pending = false;
    for (auto it = loads_.lower_bound({serial, 0}); it != loads_.end() && it->first.first == serial; ++it) {
      if (it->second.flushed) pending = true;
    }
    if (pending) break;
    for (auto it = loads_.lower_bound({serial, 0}); it != loads_.end() && it->first.first == serial;) {
      it = loads_.erase(it);
    }
    blocks_.pop_front();
  }
}

}  // namespace sbp
