// Port-level reference model

#include "sbp_port_model.h"

#include <cinttypes>
#include <algorithm>
#include <cstdio>

namespace sbp {

namespace {

// A release comes four cycles after the block's S1 cycle, which is at or before
// its first cycle on the fetch port, and is held from the cycle after
constexpr uint64_t kHeldAfterOffer = 5;

bool same_answer(const RenameRsp &a, const RenameRsp &b) {
  return a.hit == b.hit && (!a.hit || (a.value == b.value && a.tag == b.tag));
}

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof(text), "0x%" PRIx64, value);
  return text;
}

void Log::error(uint64_t cycle, const std::string &text) {
  errors_++;
  if (errors_ <= max_printed) printf("ERROR cycle %" PRIu64 ": %s\n", cycle, text.c_str());
  if (errors_ == max_printed + 1) printf("ERROR further errors not printed\n");
}

void Log::note(uint64_t cycle, const std::string &text) {
  printf("note  cycle %" PRIu64 ": %s\n", cycle, text.c_str());
}

void PortModel::reset() {
  blocks_.clear();
  next_idx_ = -1;
  have_last_ = false;
  expect_flush_ = false;
  pending_.clear();
  expect_vflush_ = false;
  answers_.clear();
  for (RenameReq &req : last_req_) req = RenameReq{};
  first_block_ = true;
  uncertain_valid_ = false;
  expect_no_flush_ = false;
  fresh_ = true;
  offer_valid_ = false;
  port_override_ = false;
  wait_idx_ = -1;
  meet_active_ = false;
}

int PortModel::in_flight() const {
  int count = 0;
  for (const Block &block : blocks_) count += block.complete ? 0 : 1;
  return count;
}

// Indexes just ahead of the fetch port may already be allocated and shown
// by the time the FTQ checks the registered redirect, so they count as unsure.
bool PortModel::not_in_flight(int idx) const {
  if (next_idx_ < 0) return false;
  int pos = position(idx, true);
  if (pos >= 0) return retired(pos, cycle_);
  return (idx - next_idx_ + kFtqDepth) % kFtqDepth >= 4;
}

// The head retires at most once a cycle from the cycle after its last commit.
// Allow eight cycles more for a value flush request that held it.
bool PortModel::retired(int pos, uint64_t cycle) const {
  uint64_t latest = 0;
  for (int older = 0; older <= pos; older++) {
    const Block &block = blocks_[older];
    if (!block.complete || block.hold_offset >= 0) return false;
    latest = std::max(latest, block.complete_cycle);
  }
  return cycle > latest + static_cast<uint64_t>(pos) + 9;
}

// Without value flush holds the head retires in the cycle after it completes,
// one block a cycle. A block cut by a redirect is marked complete only when
// the redirect is applied, so its retire and every younger one count as unknown.
uint64_t PortModel::retire_cycle(int pos, uint64_t cycle, const PortsIn *in) const {
  if (!exact_retire) return 0;
  uint64_t at = 0;
  for (int older = 0; older <= pos; older++) {
    const Block &block = blocks_[older];
    uint64_t done = 0;
    if (block.complete) {
      if (block.cut || block.hold_offset >= 0) return 0;
      done = block.complete_cycle;
    } else {
      bool last = false;
      for (int lane = 0; in && lane < kCommitLanes; lane++) {
        const CommitLane &commit = in->commit[lane];
        last = last || (commit.valid && commit.last && commit.ftq_idx == block.idx);
      }
      if (!last) return 0;
      done = cycle;
    }
    at = std::max(done + 1, at + 1);
  }
  return at;
}

std::vector<PortModel::BlockView> PortModel::view(uint64_t cycle, const PortsIn &in) const {
  std::vector<BlockView> blocks;
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    const Block &block = blocks_[pos];
    BlockView seen;
    seen.idx = block.idx;
    seen.fb = block.fb;
    seen.complete = block.complete;
    seen.high_committed = block.high_committed;
    for (const CommitLane &lane : in.commit) {
      if (!lane.valid || lane.ftq_idx != block.idx || block.complete) continue;
      seen.high_committed = lane.offset;
      seen.completes_now = seen.completes_now || lane.last;
    }
    seen.retire = retire_cycle(static_cast<int>(pos), cycle, &in);
    blocks.push_back(seen);
  }
  return blocks;
}

int PortModel::position(int idx, bool include_complete) const {
  for (size_t pos = 0; pos < blocks_.size(); pos++) {
    if (blocks_[pos].idx == idx && (include_complete || !blocks_[pos].complete)) {
      return static_cast<int>(pos);
    }
  }
  return -1;
}

void PortModel::drop_from(size_t pos) {
  for (size_t i = pos; i < blocks_.size(); i++) {
    int idx = blocks_[i].idx;
    for (size_t a = 0; a < answers_.size();) {
      if (answers_[a].idx == idx) {
        answers_.erase(answers_.begin() + static_cast<long>(a));
      } else {
        a++;
      }
    }
  }
  blocks_.resize(pos);
}

void PortModel::apply_pd_shape(FetchBlock &fb, const PdRedirect &pd) const {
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
}

// A backend redirect is a misprediction when its outcome differs from the
// stored prediction: direction at its offset, or target when taken
int PortModel::classify_mispredict(int pos, const BeRedirect &be) const {
  int kind = 0;
  if (be.kind == Kind::Cond) kind = 1;
  if (be.kind == Kind::Ind || be.kind == Kind::ICall) kind = 2;
  if (be.kind == Kind::Ret) kind = 3;
  if (kind == 0 || be.replay || pos < 0) return 0;
  const FetchBlock &fb = blocks_[pos].fb;
  bool predicted_taken = fb.taken && fb.cfi_off == be.offset;
  if (predicted_taken != be.taken) return kind;
  if (!be.taken) return 0;
  if (static_cast<size_t>(pos) + 1 >= blocks_.size()) return -1;
  return blocks_[pos + 1].fb.start_pc == be.target ? 0 : kind;
}

void PortModel::count_accepted(const Redirect &redirect) {
  if (redirect.backend) {
    stats_.be_accepted++;
  } else {
    stats_.pd_accepted++;
  }
  if (redirect.mispredict == 1) stats_.mispredict_cond++;
  if (redirect.mispredict == 2) stats_.mispredict_ind++;
  if (redirect.mispredict == 3) stats_.mispredict_ret++;
  if (redirect.mispredict < 0) stats_.mispredict_unsure++;
}

void PortModel::check_block_shape(uint64_t cycle, const FetchBlock &fb) {
  int start_off = offset_of(fb.start_pc);
  std::string where = "fetch block " + std::to_string(fb.ftq_idx) + " at " + hex(fb.start_pc);
  if (fb.start_pc & 1) log_.error(cycle, where + ": odd start address");
  if (fb.end_off < start_off) log_.error(cycle, where + ": end offset before start offset");
  if (fb.straddle && fb.end_off != 15) log_.error(cycle, where + ": straddle without end offset 15");
  if (fb.taken) {
    if (fb.cfi_kind == Kind::None) log_.error(cycle, where + ": taken without a CFI kind");
    if (fb.cfi_off < start_off || fb.cfi_off > fb.end_off) {
      log_.error(cycle, where + ": CFI offset outside the block");
    }
    bool short_end = fb.end_off == fb.cfi_off;
    bool long_end = fb.end_off == fb.cfi_off + 1;
    bool straddle_end = fb.straddle && fb.cfi_off == 15;
    if (!short_end && !long_end && !straddle_end) {
      log_.error(cycle, where + ": block does not end at its taken CFI");
    }
  } else if (fb.end_off != 15) {
    log_.error(cycle, where + ": not-taken block ends before the window end");
  }
  if (next_line_only && (fb.taken || fb.straddle || fb.end_off != 15)) {
    log_.error(cycle, where + ": predictors disabled but the block is not next-line");
  }
}

void PortModel::apply_commits(uint64_t cycle, const PortsIn &in) {
  bool gap = false;
  int lanes = 0;
  for (const CommitLane &lane : in.commit) {
    if (!lane.valid) {
      gap = true;
      continue;
    }
    lanes++;
    if (gap) log_.error(cycle, "commit lanes not packed from lane 0");
    int pos = position(lane.ftq_idx, false);
    if (pos < 0) {
      log_.error(cycle, "commit for FTQ index " + std::to_string(lane.ftq_idx) + " not in flight");
      continue;
    }
    Block &block = blocks_[pos];
    if (lane.offset <= block.high_committed) {
      log_.error(cycle, "commit out of program order in block " + std::to_string(lane.ftq_idx));
    }
    for (int older = 0; older < pos; older++) {
      if (!blocks_[older].complete) {
        log_.error(cycle, "commit in block " + std::to_string(lane.ftq_idx) +
                              " before an older block finished");
        break;
      }
    }
    block.high_committed = lane.offset;
    if (lane.last) {
      block.complete = true;
      block.complete_cycle = cycle;

      // Retire follows in the next cycle and the waiting block is allocated after it
      if (block.idx == wait_idx_ && !pending_.empty() && pending_.front().exempt && block.hold_offset < 0) {
        Redirect &waiting = pending_.front();
        uint64_t own_bound = waiting.meet ? waiting.sent + 3 + waiting.stalls : waiting.sent + 2;
        waiting.deadline = std::max(own_bound, cycle + 2);
        wait_idx_ = -1;
      }
    }
  }
  if (in.commit_count < lanes || in.commit_count > kCommitMax) {
    log_.error(cycle, "commit count outside its range");
  }
}

void PortModel::accept_redirect(uint64_t cycle, int pos, const Redirect &redirect, int offset) {
  Block &block = blocks_[pos];
  if (offset <= block.high_committed && !block.complete) {
    block.complete = true;
    block.complete_cycle = cycle;
    block.cut = true;
  }
  if (block.hold_offset >= 0 && offset <= block.hold_offset) block.hold_offset = -1;
  for (size_t a = 0; a < answers_.size();) {
    if (answers_[a].idx == block.idx && answers_[a].offset > offset) {
      answers_.erase(answers_.begin() + static_cast<long>(a));
    } else {
      a++;
    }
  }
  drop_from(static_cast<size_t>(pos) + 1);
  pending_.clear();
  pending_.push_back(redirect);
  count_accepted(redirect);
  if (redirect.exempt) stats_.full_ftq_redirects++;
  expect_flush_ = true;
  expect_flush_idx_ = ftq_inc(block.idx);
}

void PortModel::apply_redirect(uint64_t cycle, const PortsIn &in) {
  if (!in.be_valid && !in.pd_valid) return;
  if (in.be_valid && in.pd_valid) stats_.pd_be_collisions++;
  bool backend = in.be_valid;
  int idx = backend ? in.be.ftq_idx : in.pd.ftq_idx;
  int offset = backend ? in.be.offset : (in.pd.cfi_valid ? in.pd.offset : 15);
  int pos = position(idx, true);

  Redirect redirect;
  redirect.sent = cycle;
  redirect.idx = idx;
  redirect.backend = backend;
  if (backend) {
    redirect.target_known = true;
    redirect.target = in.be.target;
  } else if (!in.pd.cfi_valid) {
    redirect.target_known = pos >= 0;
    if (pos >= 0) redirect.target = window_base(blocks_[pos].fb.start_pc) + 32;
  } else if (in.pd.kind != Kind::Ret) {
    redirect.target_known = true;
    redirect.target = in.pd.target;
  }

  // Correction in the cycle of the S3 override of its block: applied after the override
  if (!backend && !fresh_ && idx == override_idx_now_) {
    stats_.pd_override_meetings++;
    redirect.meet = true;
    redirect.deadline = cycle + 3;

    // The override squashed every younger block, so the correction names the youngest entry.
    // With 48 in flight it also waits for the first retire and takes the later bound.
    if (in_flight() + 1 == kFtqDepth) {
      stats_.meet_full++;
      redirect.exempt = true;
      redirect.deadline = 0;
      for (const Block &block : blocks_) {
        if (!block.complete) {
          wait_idx_ = block.idx;
          break;
        }
      }
    }
    if (!in.pd.cfi_valid) {
      redirect.target_known = true;
      redirect.target = window_base(overridden_start_) + 32;
    }
    pending_.clear();
    pending_.push_back(redirect);
    meet_active_ = true;
    meet_flushed_ = false;
    meet_idx_ = idx;
    meet_sent_ = cycle;
    meet_pd_ = in.pd;
    uncertain_valid_ = false;
    return;
  }

  // Classify the index as in flight, not in flight or uncertain
  enum { kIn, kOut, kUnsure } status;
  if (fresh_) {
    status = kOut;
  } else if (pos < 0) {
    status = not_in_flight(idx) ? kOut : kUnsure;
  } else if (blocks_[pos].offered == cycle) {
    status = kOut;
  } else if (!blocks_[pos].complete) {
    status = kIn;
  } else if (uint64_t retire = retire_cycle(pos, cycle, nullptr)) {
    // Applied in the next cycle only when the block is still valid and does not retire then
    status = retire <= cycle + 1 ? kOut : kIn;
  } else if (blocks_[pos].hold_offset >= 0 || blocks_[pos].complete_cycle == cycle) {
    status = kIn;
  } else if (retired(pos, cycle)) {
    status = kOut;
  } else {
    status = kUnsure;
  }
  if (backend) redirect.mispredict = classify_mispredict(pos, in.be);

  // Redirects to the youngest block of a full queue
  if (status == kIn && static_cast<size_t>(pos) + 1 == blocks_.size()) {
    int live = in_flight();
    if (live == kFtqAllocLimit) stats_.full_first++;
    if (live == kFtqDepth) {
      stats_.full_second++;
      redirect.exempt = true;
      for (const Block &block : blocks_) {
        if (!block.complete) {
          wait_idx_ = block.idx;
          break;
        }
      }
    }
  }

  if (status == kIn) {
    stats_.redirects_checked++;
    accept_redirect(cycle, pos, redirect, offset);
    if (!backend && pos >= 0) apply_pd_shape(blocks_[pos].fb, in.pd);
  } else if (status == kOut) {
    stats_.redirects_expected_ignored++;
    expect_no_flush_idx_ = ftq_inc(idx);
    expect_no_flush_ = true;
  } else {
    stats_.redirects_uncertain++;
    uncertain_valid_ = true;
    uncertain_ = redirect;
    uncertain_offset_ = offset;
  }
}

void PortModel::expect_vflush(uint64_t cycle, const PortsIn &in) {
  expect_vflush_ = false;
  int best_pos = -1;
  int best_offset = 0;
  int mismatches = 0;
  for (const LoadWb &wb : in.wb) {
    if (!wb.valid) continue;
    LoadAnswer *answer = nullptr;
    for (LoadAnswer &candidate : answers_) {
      if (candidate.rsp.hit && !candidate.written_back && candidate.rsp.tag == wb.tag) {
        answer = &candidate;
      }
    }
    if (!answer) {
      stats_.wb_stray++;
      continue;
    }
    answer->written_back = true;
    answer->wb_cycle = cycle;
    if (answer->rsp.value == wb.value) {
      stats_.wb_matched++;
      continue;
    }
    mismatches++;
    int pos = position(answer->idx, true);
    if (pos < 0) continue;
    if (best_pos < 0 || pos < best_pos || (pos == best_pos && answer->offset < best_offset)) {
      best_pos = pos;
      best_offset = answer->offset;
      expected_vflush_.ftq_idx = answer->idx;
      expected_vflush_.offset = answer->offset;
      expected_vflush_.value = wb.value;
    }
  }
  if (mismatches > 1) stats_.vflush_multi++;
  expect_vflush_ = best_pos >= 0;
}

// A load's answers may change only from misses before its release could be
// held to a hit. From the first hit every answer repeats it until the cycle
// of the writeback and misses after it, and a miss five or more cycles after
// the block's first offer means no prediction will be held.
void PortModel::check_rename(uint64_t cycle, LoadAnswer &load, const RenameRsp &rsp, uint64_t first_offered) {
  uint64_t asked = cycle - 1;
  std::string where = "rename request for block " + std::to_string(load.idx) + " offset " +
                      std::to_string(load.offset) + " in cycle " + std::to_string(asked);
  std::string answer = rsp.hit ? "hit with tag " + std::to_string(rsp.tag) + " value " + hex(rsp.value) : "miss";

  // Both lanes of one cycle get one answer
  if (load.answers > 0 && load.asked == asked) {
    if (!same_answer(load.last, rsp)) log_.error(cycle, where + ": the two lanes were answered differently");
    return;
  }
  load.answers++;
  load.asked = asked;
  load.last = rsp;

  bool freed = load.written_back && asked > load.wb_cycle;
  if (load.rsp.hit && !freed) {
    if (!same_answer(load.rsp, rsp)) {
      log_.error(cycle, where + " answered " + answer + " while its prediction is held (hit with tag " +
                            std::to_string(load.rsp.tag) + " value " + hex(load.rsp.value) + ")");
    }
  } else if (load.rsp.hit || load.absent) {
    load.absent = true;
    if (rsp.hit) {
      log_.error(cycle, where + " answered " + answer +
                            (freed ? " after the writeback of its prediction" : " after a miss that came late enough to find any release"));
    }
  } else if (rsp.hit) {
    for (const LoadAnswer &other : answers_) {
      if (&other != &load && other.rsp.hit && !other.written_back && other.rsp.tag == rsp.tag) {
        log_.error(cycle, "tracker tag " + std::to_string(rsp.tag) + " handed out twice");
      }
    }
    load.rsp = rsp;
  } else if (asked >= first_offered + kHeldAfterOffer) {
    load.absent = true;
  }
}

void PortModel::check_vflush(uint64_t cycle, const PortsOut &out) {
  if (expect_vflush_) {
    const ValueFlush &want = expected_vflush_;
    if (!out.vflush_valid) {
      log_.error(cycle, "missing value flush request for block " + std::to_string(want.ftq_idx) +
                            " offset " + std::to_string(want.offset));
    } else if (out.vflush.ftq_idx != want.ftq_idx || out.vflush.offset != want.offset ||
               out.vflush.value != want.value) {
      log_.error(cycle, "value flush names block " + std::to_string(out.vflush.ftq_idx) +
                            " offset " + std::to_string(out.vflush.offset) + " value " +
                            hex(out.vflush.value) + ", expected block " +
                            std::to_string(want.ftq_idx) + " offset " +
                            std::to_string(want.offset) + " value " + hex(want.value));
    }
    if (out.vflush_valid) {
      if (exact_retire) log_.error(cycle, "value flush request in a run that takes retire cycles as exact");
      stats_.vflush_seen++;
      int pos = position(want.ftq_idx, true);
      if (pos >= 0) blocks_[pos].hold_offset = want.offset;
    }
  } else if (out.vflush_valid) {
    log_.error(cycle, "value flush request without a mismatching writeback (block " +
                          std::to_string(out.vflush.ftq_idx) + " offset " +
                          std::to_string(out.vflush.offset) + ")");
  }
  expect_vflush_ = false;
}

void PortModel::apply_flush(uint64_t cycle, const PortsOut &out, bool &drop_transfer) {
  drop_transfer = false;

  // The correction that met an override flushes after the overridden block
  if (meet_active_ && !meet_flushed_ && out.flush_valid && out.flush_idx == ftq_inc(meet_idx_)) {
    meet_flushed_ = true;
    Redirect &redirect = pending_.front();
    redirect.flushed = true;
    count_accepted(redirect);
    stats_.redirects_checked++;
    int pos = position(meet_idx_, false);
    if (pos >= 0) {
      drop_from(static_cast<size_t>(pos) + 1);
      apply_pd_shape(blocks_[pos].fb, meet_pd_);
      next_idx_ = out.flush_idx;
      after_redirect_ = true;
      overridden_ = false;
      meet_active_ = false;
      drop_transfer = true;
    } else {
      next_idx_ = meet_idx_;
      drop_transfer = !(out.fetch_valid && out.fetch.ftq_idx == meet_idx_);
    }
    return;
  }
  if (expect_flush_) {
    expect_flush_ = false;
    drop_transfer = true;
    if (!out.flush_valid) {
      log_.error(cycle, "no fetch flush in the cycle after a redirect (expected index " +
                            std::to_string(expect_flush_idx_) + ")");
    } else if (out.flush_idx != expect_flush_idx_) {
      log_.error(cycle, "fetch flush index " + std::to_string(out.flush_idx) + ", expected " +
                            std::to_string(expect_flush_idx_));
    }
    for (Redirect &redirect : pending_) redirect.flushed = true;
    next_idx_ = expect_flush_idx_;
    after_redirect_ = true;
    uncertain_valid_ = false;
    expect_no_flush_ = false;
    return;
  }

  // An unsure redirect shows whether it was taken by its flush
  if (uncertain_valid_) {
    uncertain_valid_ = false;
    if (out.flush_valid && out.flush_idx == ftq_inc(uncertain_.idx)) {
      int pos = position(uncertain_.idx, true);
      if (pos >= 0) {
        accept_redirect(cycle, pos, uncertain_, uncertain_offset_);
        expect_flush_ = false;
      } else {
        pending_.clear();
        pending_.push_back(uncertain_);
      }
      stats_.redirects_checked++;
      for (Redirect &redirect : pending_) redirect.flushed = true;
      next_idx_ = out.flush_idx;
      after_redirect_ = true;
      drop_transfer = true;
      return;
    }
    stats_.uncertain_ignored++;
  }
  if (expect_no_flush_) {
    expect_no_flush_ = false;
    if (out.flush_valid && out.flush_idx == expect_no_flush_idx_ &&
        position(out.flush_idx, false) < 0) {
      log_.error(cycle, "redirect for an index not in flight was not ignored");
    }
  }
  if (!out.flush_valid) return;

  // S3 override of a transferred block
  if (next_line_only) log_.error(cycle, "fetch flush without a redirect while predictors are off");
  int pos = position(out.flush_idx, false);
  if (pos >= 0) {
    stats_.override_flushes++;
    override_idx_now_ = out.flush_idx;
    overridden_ = true;
    overridden_start_ = blocks_[pos].fb.start_pc;
    overridden_first_ = blocks_[pos].first_offered;
    drop_from(static_cast<size_t>(pos));
    next_idx_ = out.flush_idx;
    have_last_ = !blocks_.empty();
    if (have_last_) last_ = blocks_.back().fb;
    drop_transfer = true;
  } else if (out.flush_idx == next_idx_) {
    port_override_ = true;
    drop_transfer = true;
  } else {
    log_.error(cycle, "fetch flush names index " + std::to_string(out.flush_idx) +
                          ", which was not transferred");
  }
}

void PortModel::apply_transfer(uint64_t cycle, const PortsOut &out) {
  const FetchBlock &fb = out.fetch;
  stats_.transfers++;
  if (!overridden_) stats_.first_transfers++;
  check_block_shape(cycle, fb);
  std::string where = "fetch block " + std::to_string(fb.ftq_idx) + " at " + hex(fb.start_pc);
  if (next_idx_ >= 0 && fb.ftq_idx != next_idx_) {
    log_.error(cycle, where + ": index out of order, expected " + std::to_string(next_idx_));
  }

  // Reuse of an index retires every older block
  int pos = position(fb.ftq_idx, true);
  if (pos >= 0) {
    if (!blocks_[pos].complete) {
      log_.error(cycle, where + ": index reused while in flight");
    }
    for (int older = 0; older <= pos; older++) {
      if (!blocks_[older].complete) {
        log_.error(cycle, where + ": a block retired before an older one");
        break;
      }
    }
    for (size_t a = 0; a < answers_.size();) {
      if (position(answers_[a].idx, true) <= pos) {
        answers_.erase(answers_.begin() + static_cast<long>(a));
      } else {
        a++;
      }
    }
    blocks_.erase(blocks_.begin(), blocks_.begin() + pos + 1);
  }

  // Start address follows the previous block, a redirect, an override or reset
  if (first_block_) {
    if (boot_known && fb.start_pc != boot_addr) {
      log_.error(cycle, where + ": first block after reset does not start at the boot address");
    }
  } else if (after_redirect_) {
    if (!pending_.empty() && pending_.front().target_known &&
        fb.start_pc != pending_.front().target) {
      log_.error(cycle, where + ": first block after a redirect, expected start " +
                            hex(pending_.front().target));
    }
  } else if (overridden_) {
    if (fb.start_pc != overridden_start_) {
      log_.error(cycle, where + ": overridden block transferred again with another start");
    }
  } else if (have_last_ && !last_.taken && fb.start_pc != last_.fall_through()) {
    log_.error(cycle, where + ": does not follow the not-taken block before it (expected " +
                          hex(last_.fall_through()) + ")");
  }

  if (!pending_.empty() && pending_.front().arrived && fb.ftq_idx == ftq_inc(pending_.front().idx)) {
    pending_.pop_front();
  }

  Block block;
  block.idx = fb.ftq_idx;
  block.fb = fb;
  block.offered = overridden_ ? 0 : offer_since_;
  block.first_offered = overridden_ && !after_redirect_ ? overridden_first_ : offer_first_;
  blocks_.push_back(block);
  if (in_flight() > kFtqDepth) log_.error(cycle, "more than 48 blocks in flight");
  next_idx_ = ftq_inc(fb.ftq_idx);
  last_ = fb;
  have_last_ = true;
  first_block_ = false;
  after_redirect_ = false;
  overridden_ = false;

  // Overridden block sent again after its correction was applied
  if (meet_active_ && meet_flushed_ && fb.ftq_idx == meet_idx_) {
    apply_pd_shape(blocks_.back().fb, meet_pd_);
    after_redirect_ = true;
    meet_active_ = false;
  }
}

void PortModel::step(uint64_t cycle, const PortsIn &in, const PortsOut &out) {
  cycle_ = cycle;
  override_idx_now_ = -1;

  // A block waiting on the fetch port keeps the cycle it was first offered
  bool still_offered = offer_valid_ && out.fetch_valid && out.fetch.ftq_idx == offer_.ftq_idx &&
                       out.fetch.start_pc == offer_.start_pc;
  bool same_offer = still_offered && !out.flush_valid;
  if (out.fetch_valid && !same_offer) offer_since_ = cycle;
  offer_valid_ = out.fetch_valid && !in.fetch_ready;
  offer_ = out.fetch;
  if (out.vflush_valid) stats_.vflush_cycles++;

  // Rename answers for last cycle's requests
  for (int lane = 0; lane < kRenameLanes; lane++) {
    const RenameReq &req = last_req_[lane];
    if (out.rename[lane].hit) {
      stats_.rename_hits++;
      if (!req.valid) log_.error(cycle, "rename hit on lane " + std::to_string(lane) + " without a request");
    }
    if (!req.valid) continue;
    int pos = position(req.ftq_idx, false);
    if (pos < 0) continue;
    LoadAnswer *known = nullptr;
    for (LoadAnswer &answer : answers_) {
      if (answer.idx == req.ftq_idx && answer.offset == req.offset) known = &answer;
    }
    if (known) {
      stats_.rename_repeats++;
    } else {
      answers_.push_back(LoadAnswer{});
      known = &answers_.back();
      known->idx = req.ftq_idx;
      known->offset = req.offset;
    }
    check_rename(cycle, *known, out.rename[lane], blocks_[pos].first_offered);
  }

  check_vflush(cycle, out);

  bool drop_transfer = false;
  port_override_ = false;
  apply_flush(cycle, out, drop_transfer);

  // Its first cycle there also survives a flush that does not void it
  bool voided = out.flush_valid && out.flush_idx == out.fetch.ftq_idx && !port_override_;
  if (out.fetch_valid && (!still_offered || voided)) offer_first_ = cycle;

  // Redirect latency: the corrected block appears on the port, ready or not
  if (!drop_transfer && out.fetch_valid && !pending_.empty() && pending_.front().flushed &&
      out.fetch.ftq_idx == ftq_inc(pending_.front().idx) && !pending_.front().arrived) {
    Redirect &redirect = pending_.front();
    redirect.arrived = true;
    uint64_t latency = cycle - redirect.sent;
    if (redirect.exempt) {
      stats_.latency_exempt++;
      if (redirect.deadline && cycle <= redirect.deadline && !redirect.meet) stats_.full_second_checked++;
    } else if (redirect.meet) {
      stats_.meet_latency_max = std::max(stats_.meet_latency_max, latency);
    } else {
      stats_.latency_samples++;
      stats_.latency_sum += latency;
      if (latency > stats_.latency_max) stats_.latency_max = latency;
    }
  }
  if (out.fetch_valid && in.fetch_ready && !drop_transfer) apply_transfer(cycle, out);

  apply_commits(cycle, in);
  apply_redirect(cycle, in);
  expect_vflush(cycle, in);

  // Redirect deadline: two cycles, three after meeting an override, and
  // for a second full-queue redirect two cycles after the oldest block completes
  // (or the meeting bound, when that is later)
  if (!pending_.empty()) {
    Redirect &redirect = pending_.front();

    // Extend the bound by every stalled cycle of the block sent again, which must move first
    if (redirect.meet && !redirect.arrived && out.fetch_valid && !in.fetch_ready &&
        out.fetch.ftq_idx == redirect.idx) {
      if (redirect.deadline) {
        redirect.deadline++;
      } else {
        redirect.stalls++;
      }
      stats_.meet_stalls++;
    }
    uint64_t due = redirect.deadline ? redirect.deadline : redirect.sent + 2;
    bool bounded = !redirect.exempt || redirect.deadline;
    if (bounded && !redirect.arrived && !redirect.late_reported && cycle >= due) {
      log_.error(cycle, "no block on the fetch port " + std::to_string(due - redirect.sent) +
                            " cycles after the redirect to block " + std::to_string(redirect.idx) +
                            (redirect.exempt ? " (second redirect to the youngest of a full queue, bound from the first retire)" : "") +
                            (redirect.meet ? " (correction that met an S3 override)" : ""));
      redirect.late_reported = true;
    }
  }
  if (meet_active_ && !meet_flushed_ && cycle >= meet_sent_ + 2) {
    log_.error(cycle, "predecode correction of block " + std::to_string(meet_idx_) +
                          " that met its S3 override was not applied");
    meet_active_ = false;
  }
  fresh_ = false;

  for (int lane = 0; lane < kRenameLanes; lane++) last_req_[lane] = in.rename[lane];
}

}  // namespace sbp
