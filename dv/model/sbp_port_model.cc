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

// No instruction commits before its block can have released its predictions
constexpr uint64_t kCommitAfterOffer = 4;

bool same_answer(const RenameRsp &a, const RenameRsp &b) {
  return a.hit == b.hit && (!a.hit || (a.value == b.value && a.tag == b.tag));
}

bool same_range(const FetchBlock &a, const FetchBlock &b) {
  return a.end_off == b.end_off && a.straddle == b.straddle && a.taken == b.taken && a.cfi_off == b.cfi_off &&
         a.cfi_kind == b.cfi_kind;
}

void take_range(FetchBlock &fb, const FetchBlock &range) {
  fb.end_off = range.end_off;
  fb.straddle = range.straddle;
  fb.taken = range.taken;
  fb.cfi_off = range.cfi_off;
  fb.cfi_kind = range.cfi_kind;
}

std::string describe_range(const FetchBlock &fb) {
  std::string text = "end " + std::to_string(fb.end_off) + (fb.straddle ? " straddle" : "");
  text += fb.taken ? " taken" : " not taken";
  return text + " cfi " + std::to_string(fb.cfi_off) + " kind " + std::to_string(static_cast<int>(fb.cfi_kind));
}

// Range of a block after a redirect: the instruction at the offset ends it
FetchBlock corrected_range(const PortsIn &in) {
  FetchBlock range;
  bool rvc = true;
  if (in.be_valid) {
    range.cfi_off = in.be.offset;
    range.cfi_kind = in.be.replay ? Kind::None : in.be.kind;
    range.taken = !in.be.replay && in.be.taken;
    rvc = in.be.rvc;
  } else if (in.pd.cfi_valid) {
    range.cfi_off = in.pd.offset;
    range.cfi_kind = in.pd.kind;
    range.taken = true;
    rvc = in.pd.rvc;
  } else {
    range.cfi_off = 15;
  }
  range.end_off = rvc || range.cfi_off == 15 ? range.cfi_off : range.cfi_off + 1;
  range.straddle = !rvc && range.cfi_off == 15 && range.cfi_kind != Kind::None;
  return range;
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
  port_valid_ = false;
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

// A backend redirect is a misprediction when its outcome differs from the
// stored prediction: direction at its offset, or target when taken. The
// target is the start of the next block, when that is known.
int PortModel::classify_mispredict(const FetchBlock *predicted, const FetchBlock *next, const BeRedirect &be) const {
  int kind = 0;
  if (be.kind == Kind::Cond) kind = 1;
  if (be.kind == Kind::Ind || be.kind == Kind::ICall) kind = 2;
  if (be.kind == Kind::Ret) kind = 3;
  if (kind == 0 || be.replay) return 0;
  if (!predicted) return -1;
  bool predicted_taken = predicted->taken && predicted->cfi_off == be.offset;
  if (predicted_taken != be.taken) return kind;
  if (!be.taken) return 0;
  if (!next) return -1;
  return next->start_pc == be.target ? 0 : kind;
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

// A backend redirect that is not taken may end the block that waits on the
// fetch port before the window end, and only that block
void PortModel::check_block_shape(uint64_t cycle, const FetchBlock &fb, bool cut_not_taken) {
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
  } else if (fb.end_off != 15 && !cut_not_taken) {
    log_.error(cycle, where + ": not-taken block ends before the window end");
  }
  if (next_line_only && !cut_not_taken && (fb.taken || fb.straddle || fb.end_off != 15)) {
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

    // No commit within four cycles of the block's first offer
    if (cycle < block.first_offered + kCommitAfterOffer) {
      log_.error(cycle, "commit at block " + std::to_string(lane.ftq_idx) + " offset " + std::to_string(lane.offset) +
                            " " + std::to_string(static_cast<int64_t>(cycle - block.first_offered)) +
                            " cycles after its block was first offered on the fetch port, in cycle " +
                            std::to_string(block.first_offered) + " (at least 4)");
    }

    // Hold a load with a used prediction until its writeback
    if (lane.is_load) check_load_commit(cycle, in, lane);
    if (lane.last) {
      block.complete = true;
      block.complete_cycle = cycle;

      // Retire follows in the next cycle and the waiting block is allocated after it
      if (block.idx == wait_idx_ && !pending_.empty() && pending_.front().exempt && block.hold_offset < 0) {
        Redirect &waiting = pending_.front();
        uint64_t own_bound = waiting.sent + (waiting.meet ? 3 : 2) + waiting.stalls;
        waiting.deadline = std::max(own_bound, cycle + 2);
        wait_idx_ = -1;
      }
    }
  }
  if (in.commit_count < lanes || in.commit_count > kCommitMax) {
    log_.error(cycle, "commit count outside its range");
  }
}

// A load with a used prediction commits not before the cycle of its writeback.
// The ports do not show whether the core used a hit, so every hit counts as
// used, which holds for the harness core.
void PortModel::check_load_commit(uint64_t cycle, const PortsIn &in, const CommitLane &lane) {
  std::string where = "load at block " + std::to_string(lane.ftq_idx) + " offset " + std::to_string(lane.offset);
  for (const LoadAnswer &load : answers_) {
    if (load.idx != lane.ftq_idx || load.offset != lane.offset || !load.rsp.hit || load.written_back) continue;
    if (load.hit_seen >= cycle) continue;
    bool now = false;
    for (const LoadWb &wb : in.wb) now = now || (wb.valid && wb.tag == load.rsp.tag);
    if (!now) {
      log_.error(cycle, where + " committed before the writeback of its predicted value (tag " +
                            std::to_string(load.rsp.tag) + ", hit in cycle " + std::to_string(load.hit_seen) + ")");
    }
  }
}

// A block that waits on the fetch port is not held by the model, so pos is -1 for it
void PortModel::accept_redirect(uint64_t cycle, int pos, const Redirect &redirect, int offset) {
  if (pos >= 0) {
    Block &block = blocks_[pos];
    if (offset <= block.high_committed && !block.complete) {
      block.complete = true;
      block.complete_cycle = cycle;
      block.cut = true;
    }
    if (block.hold_offset >= 0 && offset <= block.hold_offset) block.hold_offset = -1;
    drop_from(static_cast<size_t>(pos) + 1);
  }
  for (size_t a = 0; a < answers_.size();) {
    if (answers_[a].idx == redirect.idx && answers_[a].offset > offset) {
      answers_.erase(answers_.begin() + static_cast<long>(a));
    } else {
      a++;
    }
  }
  pending_.clear();
  pending_.push_back(redirect);
  count_accepted(redirect);
  if (redirect.exempt) stats_.full_ftq_redirects++;
  expect_flush_ = true;
  expect_flush_idx_ = ftq_inc(redirect.idx);
}

void PortModel::apply_redirect(uint64_t cycle, const PortsIn &in) {
  if (!in.be_valid && !in.pd_valid) return;
  if (in.be_valid && in.pd_valid) stats_.pd_be_collisions++;
  bool backend = in.be_valid;
  int idx = backend ? in.be.ftq_idx : in.pd.ftq_idx;
  int offset = backend ? in.be.offset : (in.pd.cfi_valid ? in.pd.offset : 15);
  int pos = position(idx, true);

  // A new block on the port under an index the model still holds means the old one retired
  if (pos >= 0 && port_valid_ && port_.ftq_idx == idx && blocks_[pos].complete) pos = -1;

  Redirect redirect;
  redirect.sent = cycle;
  redirect.idx = idx;
  redirect.backend = backend;
  redirect.shape = corrected_range(in);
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
    redirect.start_known = true;
    redirect.start_pc = overridden_start_;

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
    uncertain_valid_ = false;
    return;
  }

  // A redirect of a block that was offered before this cycle and not transferred, or that
  // an S3 override sends again in this cycle, names the block that waits on the port in
  // the next cycle. A fetch flush in this cycle must not void that block.
  bool offered_before = offer_first_ < cycle || (overridden_ && !after_redirect_ && idx == next_idx_) ||
                        (resend_pending() && idx == pending_.front().idx);
  bool waiting = !fresh_ && pos < 0 && port_valid_ && port_.ftq_idx == idx && offered_before &&
                 (survivor_ < 0 || survivor_ == idx);
  bool resent = !fresh_ && pos < 0 && idx == override_idx_now_;
  if (waiting || resent) {
    // Check its start now, since its transfer will follow the redirect
    if (waiting && !(resend_pending() && idx == pending_.front().idx)) check_start(cycle, port_);
    redirect.on_port = true;
    redirect.start_known = true;
    redirect.start_pc = resent ? overridden_start_ : port_.start_pc;
    if (!backend && !in.pd.cfi_valid) {
      redirect.target_known = true;
      redirect.target = window_base(redirect.start_pc) + 32;
    }

    // An override in this cycle gives the block a prediction that the ports never show
    if (backend) redirect.mispredict = classify_mispredict(resent || port_override_ ? nullptr : &port_, nullptr, in.be);

    // A correction that meets the override of the block on the port keeps its own bound
    if (!backend && port_override_) {
      stats_.pd_override_meetings++;
      redirect.meet = true;
      redirect.deadline = cycle + 3;
    }
    if (in_flight() + 1 == kFtqDepth) {
      redirect.exempt = true;
      redirect.deadline = 0;
      for (const Block &block : blocks_) {
        if (!block.complete) {
          wait_idx_ = block.idx;
          break;
        }
      }
    }
    if (backend && (resent || port_override_)) {
      stats_.be_resent++;
    } else if (backend) {
      stats_.be_waiting++;
    }
    stats_.redirects_checked++;
    accept_redirect(cycle, -1, redirect, offset);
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
  if (backend && pos >= 0) {
    bool next = static_cast<size_t>(pos) + 1 < blocks_.size();
    redirect.mispredict = classify_mispredict(&blocks_[pos].fb, next ? &blocks_[pos + 1].fb : nullptr, in.be);
  } else if (backend) {
    redirect.mispredict = classify_mispredict(nullptr, nullptr, in.be);
  }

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
    if (!backend) take_range(blocks_[pos].fb, redirect.shape);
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
    load.hit_seen = cycle;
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

// Only the redirected block itself, waiting on the port, and the blocks before it
// are older than the flush index of its redirect. A transfer of one of those in the
// flush cycle is kept, and a transfer of an older block is then reported as a reuse.
bool PortModel::kept_in_flush(int idx, int redirected) const {
  return idx == redirected || position(idx, false) >= 0;
}

void PortModel::apply_flush(uint64_t cycle, const PortsOut &out, bool &drop_transfer) {
  drop_transfer = false;
  survivor_ = -1;
  int shown = out.fetch_valid ? out.fetch.ftq_idx : -1;

  // The correction that met an override flushes after the overridden block
  if (meet_active_ && !meet_flushed_ && out.flush_valid && out.flush_idx == ftq_inc(meet_idx_)) {
    meet_flushed_ = true;
    meet_active_ = false;
    survivor_ = meet_idx_;
    Redirect &redirect = pending_.front();
    redirect.flushed = true;
    count_accepted(redirect);
    stats_.redirects_checked++;
    int pos = position(meet_idx_, false);
    if (pos >= 0) {
      drop_from(static_cast<size_t>(pos) + 1);
      take_range(blocks_[pos].fb, redirect.shape);
      next_idx_ = out.flush_idx;
      after_redirect_ = true;
      overridden_ = false;
    } else {
      redirect.on_port = true;
      next_idx_ = meet_idx_;
    }
    drop_transfer = !kept_in_flush(shown, meet_idx_);
    return;
  }
  if (expect_flush_) {
    expect_flush_ = false;
    if (!out.flush_valid) {
      log_.error(cycle, "no fetch flush in the cycle after a redirect (expected index " +
                            std::to_string(expect_flush_idx_) + ")");
    } else if (out.flush_idx != expect_flush_idx_) {
      log_.error(cycle, "fetch flush index " + std::to_string(out.flush_idx) + ", expected " +
                            std::to_string(expect_flush_idx_));
    }
    for (Redirect &redirect : pending_) redirect.flushed = true;
    survivor_ = pending_.front().idx;
    next_idx_ = pending_.front().on_port ? survivor_ : expect_flush_idx_;
    after_redirect_ = true;
    uncertain_valid_ = false;
    expect_no_flush_ = false;
    drop_transfer = !kept_in_flush(shown, survivor_);
    return;
  }

  // An unsure redirect shows whether it was taken by its flush. A block that the
  // model does not hold was never transferred and waits on the port.
  if (uncertain_valid_) {
    uncertain_valid_ = false;
    if (out.flush_valid && out.flush_idx == ftq_inc(uncertain_.idx)) {
      int pos = position(uncertain_.idx, true);
      uncertain_.on_port = pos < 0;
      accept_redirect(cycle, pos, uncertain_, uncertain_offset_);
      expect_flush_ = false;
      stats_.redirects_checked++;
      for (Redirect &redirect : pending_) redirect.flushed = true;
      survivor_ = uncertain_.idx;
      next_idx_ = pos >= 0 ? out.flush_idx : survivor_;
      after_redirect_ = true;
      drop_transfer = !kept_in_flush(shown, survivor_);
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
  survivor_ = out.flush_idx;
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

// The block that a redirect named while it waited on the port must show the
// corrected range there from the cycle of the flush until it is transferred
bool PortModel::resend_pending() const {
  if (pending_.empty()) return false;
  const Redirect &redirect = pending_.front();
  return redirect.on_port && redirect.flushed && !redirect.resent;
}

void PortModel::check_resend(uint64_t cycle, const PortsOut &out) {
  if (!resend_pending()) return;
  Redirect &redirect = pending_.front();
  if (redirect.port_reported) return;
  std::string where = "block " + std::to_string(redirect.idx) + " named by a redirect while it waited on the fetch port";
  if (!out.fetch_valid || out.fetch.ftq_idx != redirect.idx) {
    log_.error(cycle, where + " is not on the port" +
                          (out.fetch_valid ? " (index " + std::to_string(out.fetch.ftq_idx) + " is)" : ""));
    redirect.port_reported = true;
  } else if (!same_range(out.fetch, redirect.shape)) {
    log_.error(cycle, where + " shows " + describe_range(out.fetch) + ", expected " + describe_range(redirect.shape));
    redirect.port_reported = true;
  } else if (redirect.start_known && out.fetch.start_pc != redirect.start_pc) {
    log_.error(cycle, where + " starts at " + hex(out.fetch.start_pc) + ", expected " + hex(redirect.start_pc));
    redirect.port_reported = true;
  }
}

// Start address follows the previous block, a redirect, an override or reset
void PortModel::check_start(uint64_t cycle, const FetchBlock &fb) {
  std::string where = "fetch block " + std::to_string(fb.ftq_idx) + " at " + hex(fb.start_pc);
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
}

void PortModel::apply_transfer(uint64_t cycle, const PortsOut &out) {
  const FetchBlock &fb = out.fetch;
  stats_.transfers++;
  if (!overridden_) stats_.first_transfers++;
  bool resend = resend_pending() && fb.ftq_idx == pending_.front().idx;
  check_block_shape(cycle, fb, resend && pending_.front().backend && !pending_.front().shape.taken);
  if (!fb.taken && fb.end_off != 15) stats_.short_not_taken++;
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

  // A block that a redirect named while it waited had its start checked when the redirect came
  if (!resend) check_start(cycle, fb);

  if (!pending_.empty() && pending_.front().arrived && fb.ftq_idx == ftq_inc(pending_.front().idx)) {
    pending_.pop_front();
  }

  // A block sent again keeps the cycle of its first offer
  Block block;
  block.idx = fb.ftq_idx;
  block.fb = fb;
  block.offered = overridden_ || resend ? 0 : offer_since_;
  block.first_offered = overridden_ && (!after_redirect_ || resend) ? overridden_first_ : offer_first_;
  blocks_.push_back(block);
  if (in_flight() > kFtqDepth) log_.error(cycle, "more than 48 blocks in flight");
  next_idx_ = ftq_inc(fb.ftq_idx);
  last_ = fb;
  have_last_ = true;
  first_block_ = false;
  after_redirect_ = false;
  overridden_ = false;

  // The corrected path follows the block that waited
  if (resend) {
    pending_.front().resent = true;
    after_redirect_ = true;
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
  offer_ = out.fetch;
  port_valid_ = out.fetch_valid;
  port_ = out.fetch;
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
  check_resend(cycle, out);
  if (out.flush_valid && out.fetch_valid && in.fetch_ready && !drop_transfer) stats_.flush_kept++;

  // Its first cycle there also survives a flush that does not void it. A block
  // in the next cycle after a voided one is new, even with the same index and start.
  bool voided = out.flush_valid && out.flush_idx == out.fetch.ftq_idx && !port_override_;
  if (out.fetch_valid && (!still_offered || voided)) offer_first_ = cycle;
  offer_valid_ = out.fetch_valid && !in.fetch_ready && !voided;

  // Redirect latency: the corrected block appears on the port, ready or not, and an
  // S3 override of it in that cycle sends it again later
  bool shown = !drop_transfer || (port_override_ && out.flush_idx == out.fetch.ftq_idx);
  if (shown && out.fetch_valid && !pending_.empty() && pending_.front().flushed &&
      out.fetch.ftq_idx == ftq_inc(pending_.front().idx) && !pending_.front().arrived) {
    Redirect &redirect = pending_.front();
    redirect.arrived = true;
    uint64_t latency = cycle - redirect.sent - (redirect.on_port && !redirect.meet ? redirect.stalls : 0);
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

    // Extend the bound by every stalled cycle of the redirected block on the port, which must move first
    if ((redirect.meet || redirect.on_port) && redirect.flushed && !redirect.arrived && out.fetch_valid &&
        !in.fetch_ready && out.fetch.ftq_idx == redirect.idx) {
      if (redirect.deadline) {
        redirect.deadline++;
      } else {
        redirect.stalls++;
      }
      if (redirect.meet) stats_.meet_stalls++;
    }
    uint64_t due = redirect.deadline ? redirect.deadline : redirect.sent + 2 + redirect.stalls;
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
