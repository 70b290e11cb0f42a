// Fetch target queue

#include "ref_ftq.h"

#include <cstdio>

namespace sbp::ref {

void RefFtq::reset() {
  for (Entry &entry : entries_) {
    entry.valid = false;
    entry.offered = false;
    entry.issued = false;
    entry.s3_written = false;
    entry.complete = false;
    entry.mispredicted = false;
  }
  head_ = 0;
  tail_ = 0;
  spare_ = false;
  request_ = Request{};
  upd_valid_ = false;
  upd_record_ = UpdRecord{};
  ras_retire_valid_ = false;
  ras_retire_ = RasRetire{};
}

unsigned RefFtq::count() const {
  unsigned valid = 0;
  for (const Entry &entry : entries_) valid += entry.valid;
  return valid;
}

bool RefFtq::retiring(const FtqIn &in) const {
  const Entry &entry = entries_[head_];
  return entry.valid && entry.complete && !(in.vflush_pending && in.vflush_pending_idx == head_);
}

FtqState RefFtq::state(const FtqIn &in) const {
  FtqState out;
  out.retire_valid = retiring(in);
  out.retire_idx = head_;
  unsigned valid = count();
  out.alloc_ready = valid < FtqAllocLimit || (valid == FtqAllocLimit && spare_);
  out.tail = tail_;
  out.head = head_;
  out.upd_valid = upd_valid_;
  out.upd_record = upd_record_;
  out.ras_retire_valid = ras_retire_valid_;
  out.ras_retire = ras_retire_;
  return out;
}

HistPush RefFtq::corrected_push(const std::array<SlotPred, NumSlots> &slots, Offset offset, Kind kind, bool taken,
                                bool predecode) {
  // Collect the bits in slot order, the redirecting branch last
  uint8_t bits[NumSlots + 1] = {};
  unsigned count = 0;
  for (const SlotPred &slot : slots) {
    if (!slot.valid || slot.kind != Kind::Cond || slot.offset >= offset) continue;
    if (predecode && slot.taken) continue;
    bits[count++] = 0;
  }
  if (kind == Kind::Cond) bits[count++] = taken;

  // Drop the first zero when three bits would be pushed
  HistPush push;
  if (count == 3) {
    bits[0] = bits[1];
    bits[1] = bits[2];
    count = 2;
  }
  push.count = static_cast<uint8_t>(count);
  for (unsigned i = 0; i < count; i++) push.bits |= static_cast<uint8_t>(bits[i] << i);
  return push;
}

FtqRedirectOut RefFtq::redirect(const FtqIn &in) const {
  FtqRedirectOut out;
  if (!request_.valid) return out;
  out.request = true;
  FtqIdx idx = request_.backend ? request_.be.ftq_idx : request_.pd.ftq_idx;
  const Entry &entry = entries_[idx];
  bool applied = request_.in_flight && entry.valid && !(retiring(in) && idx == head_);
  if (!applied) {
    out.perf_redirect_ignored = true;
    return out;
  }

  // Take slots and return-stack checkpoint from S3 while the entry is there
  bool in_s3 = in.ctrl.s3_valid && in.ctrl.s3_idx == idx;
  const std::array<SlotPred, NumSlots> &slots = in_s3 ? in.s3_write.slot : entry.slot;
  Redirect &r = out.redirect;
  r.ftq_idx = idx;
  r.start_pc = entry.start_pc;
  r.hist = entry.hist;
  r.ras = in_s3 ? in.s3_write.ras : entry.ras;

  // Bring the request to one form
  if (request_.backend) {
    const BeRedirect &be = request_.be;
    r.src = RedirectSrc::Backend;
    r.offset = be.offset;
    r.rvc = be.rvc;
    r.replay = be.replay;
    r.target = be.target;
    r.kind = be.replay ? Kind::None : be.kind;
    r.taken = be.replay ? false : be.taken;
    r.push = corrected_push(slots, r.offset, r.kind, r.taken, false);
    out.perf_redirect_backend = true;

    // Compare with the stored prediction
    if (r.kind != Kind::None) {
      bool predicted_taken = entry.pred.taken && entry.pred.cfi_off == r.offset;
      bool wrong = r.taken != predicted_taken || (r.taken && r.target != entry.pred.target);
      if (wrong) {
        out.mispredict = true;
        out.perf_mispredict_cond = r.kind == Kind::Cond;
        out.perf_mispredict_ind = is_indirect(r.kind);
        out.perf_mispredict_ret = r.kind == Kind::Ret;
      }
    }
  } else {
    const PdRedirect &pd = request_.pd;
    r.src = RedirectSrc::Predecode;
    if (pd.cfi_valid) {
      r.offset = pd.offset;
      r.kind = pd.kind;
      r.rvc = pd.rvc;
      r.taken = true;
      // A return takes the stack top of the checkpoint when the stack holds one
      r.target = pd.kind == Kind::Ret && in.ras_redirect_top_valid ? in.ras_redirect_top : pd.target;
      r.push = corrected_push(slots, r.offset, r.kind, r.taken, true);
    } else {
      r.offset = 15;
      r.kind = Kind::None;
      r.rvc = true;
      r.taken = false;
      r.target = next_window(entry.start_pc);
      r.push = corrected_push(slots, 16, Kind::None, false, true);
    }
    out.perf_redirect_predecode = true;
  }
  r.target &= VaMask;
  out.redirect_valid = true;
  return out;
}

void RefFtq::correct(BlockPred &pred, const Redirect &redirect) {
  bool no_cfi = redirect.src == RedirectSrc::Predecode && redirect.kind == Kind::None;
  if (no_cfi) {
    pred.end_off = 15;
    pred.straddle = false;
  } else if (redirect.rvc) {
    pred.end_off = redirect.offset;
    pred.straddle = false;
  } else if (redirect.offset == 15) {
    pred.end_off = 15;
    pred.straddle = redirect.kind != Kind::None;
  } else {
    pred.end_off = static_cast<Offset>(redirect.offset + 1);
    pred.straddle = false;
  }
  pred.taken = redirect.taken;
  pred.cfi_off = redirect.offset;
  pred.cfi_kind = redirect.kind;
  pred.cfi_rvc = redirect.rvc;
  pred.target = redirect.target;
  pred.push = redirect.push;
}

int RefFtq::offered_entry() const {
  FtqIdx idx = head_;
  for (unsigned i = 0; i < FtqDepth; i++) {
    const Entry &entry = entries_[idx];
    if (!entry.valid) return -1;
    if (!entry.issued) return idx;
    idx = ftq_inc(idx);
  }
  return -1;
}

FtqFetchOut RefFtq::fetch(const FtqIn &in, const FtqRedirectOut &redirect) const {
  FtqFetchOut out;
  int offered = offered_entry();
  if (offered >= 0) {
    const Entry &entry = entries_[offered];
    BlockPred pred = entry.pred;
    if (redirect.redirect_valid && redirect.redirect.ftq_idx == offered) correct(pred, redirect.redirect);
    out.fetch_valid = true;
    out.fetch_block.ftq_idx = static_cast<FtqIdx>(offered);
    out.fetch_block.start_pc = entry.start_pc;
    out.fetch_block.end_off = pred.end_off;
    out.fetch_block.straddle = pred.straddle;
    out.fetch_block.taken = pred.taken;
    out.fetch_block.cfi_off = pred.cfi_off;
    out.fetch_block.cfi_kind = pred.cfi_kind;
  } else if (in.alloc_valid) {
    out.fetch_valid = true;
    out.bypass = true;
    out.fetch_block.ftq_idx = tail_;
    out.fetch_block.start_pc = in.alloc.start_pc;
    out.fetch_block.end_off = in.alloc.pred.end_off;
    out.fetch_block.straddle = in.alloc.pred.straddle;
    out.fetch_block.taken = in.alloc.pred.taken;
    out.fetch_block.cfi_off = in.alloc.pred.cfi_off;
    out.fetch_block.cfi_kind = in.alloc.pred.cfi_kind;
  }

  // Flush on a redirect, or on an override of a block that fetch has seen
  if (redirect.redirect_valid) {
    out.fetch_flush_valid = true;
    out.fetch_flush_idx = ftq_inc(redirect.redirect.ftq_idx);
  } else if (in.s3_valid && in.s3_override) {
    FtqIdx s3 = in.s3_write.ftq_idx;
    bool on_port = out.fetch_valid && out.fetch_block.ftq_idx == s3;
    if (entries_[s3].issued || on_port) {
      out.fetch_flush_valid = true;
      out.fetch_flush_idx = s3;
    }
  }
  return out;
}

void RefFtq::squash_after(FtqIdx idx) {
  for (FtqIdx i = ftq_inc(idx); i != tail_; i = ftq_inc(i)) entries_[i].valid = false;
  tail_ = ftq_inc(idx);
}

void RefFtq::clock(const FtqIn &in, const FtqRedirectOut &redirect, const FtqFetchOut &fetch) {
  bool retire = retiring(in);
  FtqIdx request_idx = in.be_valid ? in.be.ftq_idx : in.pd.ftq_idx;
  bool request_in_flight = request_idx < FtqDepth && entries_[request_idx].valid && entries_[request_idx].offered;

  // Apply commit lanes, lane 0 first
  for (const CommitLane &lane : in.commit) {
    if (!lane.valid) continue;
    Entry &entry = entries_[lane.ftq_idx];
    if (!entry.valid) continue;
    Commit &commit = entry.commit;
    commit.any = true;
    commit.high_off = lane.offset;
    if (lane.is_load) commit.load = true;
    if (lane.kind != Kind::None) {
      unsigned slot = commit.slot[0].valid ? 1 : 0;
      commit.slot[slot] = SlotPred{true, lane.offset, lane.kind, lane.rvc, lane.taken};
      commit.target[slot] = lane.target & VaMask;
    }
    if (lane.last) entry.complete = true;
  }

  // Mark the offered and transferred block
  bool transfer = fetch.fetch_valid && in.fetch_ready;
  if (fetch.fetch_valid && !fetch.bypass) {
    Entry &entry = entries_[fetch.fetch_block.ftq_idx];
    entry.offered = true;
    if (transfer) entry.issued = true;
  }

  // Retire the head and hold its record for the next cycle
  upd_valid_ = false;
  ras_retire_valid_ = false;
  if (retire) {
    Entry &entry = entries_[head_];
    UpdRecord record;
    record.ftq_idx = head_;
    record.start_pc = entry.start_pc;
    record.pred_slot = entry.slot;

    // Drop predicted slots past the end, cut off by a redirect
    for (SlotPred &slot : record.pred_slot) {
      if (slot.offset > entry.pred.end_off) slot = SlotPred{};
    }

    record.slot = entry.commit.slot;
    record.target = entry.commit.target;
    for (unsigned s = 0; s < NumSlots; s++) {
      if (!record.slot[s].valid) record.target[s] = 0;
    }
    record.mispredict = entry.mispredicted;
    record.has_value_load = entry.commit.load;
    record.meta_valid = entry.s3_written;
    if (entry.s3_written) {
      record.btb_hit = entry.btb_hit;
      record.hints = entry.hints;
      record.meta = entry.meta;
    }
    upd_valid_ = true;
    upd_record_ = record;

    // Find the committed call or return
    for (unsigned s = 0; s < NumSlots; s++) {
      const SlotPred &slot = entry.commit.slot[s];
      if (!slot.valid || !slot.taken) continue;
      Va pc = (entry.start_pc & ~Va{WindowBytes - 1}) + 2 * slot.offset;
      if (is_call(slot.kind)) {
        ras_retire_valid_ = true;
        ras_retire_ = RasRetire{true, false, (pc + (slot.rvc ? 2 : 4)) & VaMask};
      } else if (slot.kind == Kind::Ret) {
        ras_retire_valid_ = true;
        ras_retire_ = RasRetire{false, true, 0};
      }
      break;
    }
    entry.valid = false;
    head_ = ftq_inc(head_);
  }

  // Store the S3 write, in part also when a redirect kills it
  if (in.s3_valid || in.ctrl.s3_valid) {
    Entry &entry = entries_[in.s3_write.ftq_idx];
    entry.slot = in.s3_write.slot;
    entry.ras = in.s3_write.ras;
  }
  if (in.s3_valid && !redirect.redirect_valid) {
    Entry &entry = entries_[in.s3_write.ftq_idx];
    entry.s3_written = true;
    entry.hints = in.s3_write.hints;
    entry.btb_hit = in.s3_write.btb_hit;
    entry.meta = in.s3_write.meta;
    if (in.s3_override) {
      entry.pred = in.s3_write.pred;
      entry.issued = false;
      squash_after(in.s3_write.ftq_idx);
    }
  }

  // Correct the redirected entry and squash younger ones
  if (redirect.redirect_valid) {
    const Redirect &r = redirect.redirect;
    Entry &entry = entries_[r.ftq_idx];
    correct(entry.pred, r);
    if (redirect.mispredict) entry.mispredicted = true;
    if (entry.commit.any && r.offset <= entry.commit.high_off) entry.complete = true;
    squash_after(r.ftq_idx);
    spare_ = true;
  }

  // Allocate at the tail
  if (in.alloc_valid && !redirect.redirect_valid && !(in.s3_valid && in.s3_override)) {
    Entry &entry = entries_[tail_];
    entry = Entry{};
    entry.valid = true;
    entry.start_pc = in.alloc.start_pc;
    entry.pred = in.alloc.pred;
    entry.hist = in.alloc.hist;
    if (fetch.bypass) {
      entry.offered = true;
      entry.issued = transfer;
    }
    tail_ = ftq_inc(tail_);
    spare_ = false;
  }

  // Register the request of this cycle
  request_ = Request{};
  if (in.be_valid || in.pd_valid) {
    request_.valid = true;
    request_.backend = in.be_valid;
    request_.be = in.be;
    request_.pd = in.pd;
    request_.be.target &= VaMask;
    request_.pd.target &= VaMask;
    request_.in_flight = request_in_flight;
  }
}

std::string RefFtq::describe(FtqIdx idx) const {
  const Entry &entry = entries_[idx];
  char text[200];
  snprintf(text, sizeof text, "entry %u %s start %#llx end %u%s%s cfi %u kind %u target %#llx", idx,
           entry.valid ? "valid" : "invalid", static_cast<unsigned long long>(entry.start_pc), entry.pred.end_off,
           entry.pred.straddle ? " straddle" : "", entry.pred.taken ? " taken" : "", entry.pred.cfi_off,
           static_cast<unsigned>(entry.pred.cfi_kind), static_cast<unsigned long long>(entry.pred.target));
  return text;
}

}  // namespace sbp::ref
