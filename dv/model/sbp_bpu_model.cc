// Behavioural stand-in for sbp_top

#include "sbp_bpu_model.h"

namespace sbp {

void BpuModel::reset_state() {
  for (Entry &entry : ftq_) entry = Entry{};
  for (Tracked &entry : tracker_) entry = Tracked{};
  head_ = tail_ = count_ = 0;
  pending_ = Pending{};
  vflush_valid_ = false;
  for (RenameRsp &rsp : rename_) rsp = RenameRsp{};
  extra_slot_ = false;
  for (auto &[pc, entry] : values_) entry.inflight = 0;
}

int BpuModel::age(int idx) const { return (idx - head_ + kFtqDepth) % kFtqDepth; }

bool BpuModel::younger_load(int idx, int offset, int red_idx, int red_offset) const {
  return age(idx) > age(red_idx) || (idx == red_idx && offset > red_offset);
}

FetchBlock BpuModel::predict(uint64_t pc, int idx, uint64_t &next) const {
  FetchBlock fb;
  fb.ftq_idx = idx;
  fb.start_pc = pc;
  fb.end_off = 15;
  next = window_base(pc) + 32;
  auto found = predictors ? btb_.find(pc) : btb_.end();
  if (found != btb_.end() && found->second.cfi_off >= offset_of(pc)) {
    const BtbEntry &entry = found->second;
    fb.taken = true;
    fb.cfi_off = entry.cfi_off;
    fb.cfi_kind = entry.kind;
    fb.straddle = entry.cfi_off == 15 && !entry.rvc;
    fb.end_off = entry.cfi_off + ((entry.rvc || fb.straddle) ? 0 : 1);
    next = entry.target;
  }
  return fb;
}

void BpuModel::squash_tracker(int idx, int offset) {
  for (Tracked &entry : tracker_) {
    if (entry.valid && younger_load(entry.idx, entry.offset, idx, offset)) {
      entry.valid = false;
      values_[entry.pc].inflight--;
    }
  }
}

void BpuModel::drive(const PortsIn &in, PortsOut &out) {
  in_ = in;
  out = PortsOut{};
  show_s1_ = false;
  if (!in.rst_n || in_reset_) {
    out_ = out;
    return;
  }
  out.rename[0] = rename_[0];
  out.rename[1] = rename_[1];
  out.vflush_valid = vflush_valid_;
  out.vflush = vflush_;
  if (in.apb.psel && in.apb.penable) {
    out.apb.pready = true;
    uint32_t addr = in.apb.paddr;
    if (addr == 0x000) {
      out.apb.prdata = 0x53425055;
      out.apb.pslverr = in.apb.pwrite;
    } else if (addr == 0x010) {
      out.apb.prdata = ctrl_;
    } else if (addr == 0x014) {
      out.apb.prdata = 0;
      out.apb.pslverr = in.apb.pwrite;
    } else if (addr >= 0x100 && addr < 0x100 + 8 * 23) {
      uint64_t value = 0;
      if (addr / 8 == (0x100 + 8 * 4) / 8) value = ignored_;
      if (addr / 8 == (0x100 + 8 * 20) / 8) value = committed_;
      out.apb.prdata = static_cast<uint32_t>((addr & 4) ? value >> 32 : value);
    } else {
      out.apb.pslverr = true;
    }
  }

  // A registered redirect voids every younger block this cycle
  bool accepted = pending_.valid && pending_.in_flight && ftq_[pending_.idx].valid;
  if (accepted) {
    out.flush_valid = true;
    out.flush_idx = ftq_inc(pending_.idx);
    out_ = out;
    return;
  }

  // Oldest untransferred block, or the S1 block through the bypass
  for (int i = 0, idx = head_; i < count_; i++, idx = ftq_inc(idx)) {
    if (ftq_[idx].valid && !ftq_[idx].transferred) {
      out.fetch_valid = true;
      out.fetch = ftq_[idx].fb;
      out_ = out;
      return;
    }
  }
  int limit = extra_slot_ ? kFtqDepth : kFtqAllocLimit;
  if (count_ < limit) {
    s1_block_ = predict(s1_pc_, tail_, s1_next_);
    show_s1_ = true;
    out.fetch_valid = true;
    out.fetch = s1_block_;
  }
  out_ = out;
}

void BpuModel::clock() {
  const PortsIn &in = in_;
  if (!in.rst_n) {
    in_reset_ = true;
    reset_cycles_ = 0;
    reset_state();
    ctrl_ = 0x13f;
    predictors = true;
    btb_.clear();
    values_.clear();
    ignored_ = 0;
    committed_ = 0;
    return;
  }
  if (in_reset_) {
    // Two-stage synchronizer: out of reset on the second rising edge
    if (++reset_cycles_ < 2) return;
    in_reset_ = false;
    s1_pc_ = in.boot_addr;
    return;
  }

  // Register writes
  if (in.apb.psel && in.apb.penable && in.apb.pwrite && in.apb.paddr == 0x010) {
    for (int byte = 0; byte < 4; byte++) {
      if (in.apb.pstrb >> byte & 1) {
        uint32_t mask = 0xffu << (8 * byte);
        ctrl_ = (ctrl_ & ~mask) | (in.apb.pwdata & mask);
      }
    }
    predictors = (ctrl_ & 0x3f) == 0x3f;
  }
  committed_ += static_cast<uint64_t>(in.commit_count);

  // An index is in flight once its block was offered in an earlier cycle
  int request_idx = in.be_valid ? in.be.ftq_idx : in.pd.ftq_idx;
  bool request_in_flight = ftq_[request_idx].valid && ftq_[request_idx].offered;

  // Transfer, and S1 allocation
  bool redirecting = pending_.valid && pending_.in_flight && ftq_[pending_.idx].valid;
  if (!redirecting) {
    if (out_.fetch_valid && !show_s1_) ftq_[out_.fetch.ftq_idx].offered = true;
    if (out_.fetch_valid && in.fetch_ready && !show_s1_) ftq_[out_.fetch.ftq_idx].transferred = true;
    if (show_s1_) {
      Entry &entry = ftq_[tail_];
      entry = Entry{};
      entry.valid = true;
      entry.fb = s1_block_;
      entry.transferred = out_.fetch_valid && in.fetch_ready;
      entry.offered = out_.fetch_valid;
      tail_ = ftq_inc(tail_);
      count_++;
      s1_pc_ = s1_next_;
      if (count_ == kFtqDepth) extra_slot_ = false;
    }
  }

  // Commit lanes, with training
  for (const CommitLane &lane : in.commit) {
    if (!lane.valid) continue;
    Entry &entry = ftq_[lane.ftq_idx];
    if (!entry.valid) continue;
    entry.high_committed = lane.offset;
    if (lane.last) entry.complete = true;
    uint64_t pc = window_base(entry.fb.start_pc) + 2 * static_cast<uint64_t>(lane.offset);
    if (lane.taken) {
      btb_[entry.fb.start_pc] = BtbEntry{lane.offset, lane.kind, lane.rvc, lane.target};
    } else if (lane.kind == Kind::Cond) {
      btb_.erase(entry.fb.start_pc);
    }
    if (lane.is_load) {
      ValueEntry &value = values_[pc];
      int64_t stride = static_cast<int64_t>(lane.value - value.last);
      value.conf = stride == value.stride ? std::min(value.conf + 1, 7) : 0;
      value.stride = stride;
      value.last = lane.value;
    }
  }

  // Apply last cycle's redirect
  if (pending_.valid) {
    int idx = pending_.idx;
    if (ftq_[idx].valid && pending_.in_flight) {
      for (int i = age(idx) + 1, j = ftq_inc(idx); i < count_; i++, j = ftq_inc(j)) ftq_[j] = Entry{};
      count_ = age(idx) + 1;
      tail_ = ftq_inc(idx);
      if (pending_.offset <= ftq_[idx].high_committed) ftq_[idx].complete = true;
      if (!pending_.keeps_hold) ftq_[idx].hold = false;
      s1_pc_ = pending_.target;
      extra_slot_ = count_ == kFtqAllocLimit;
    } else {
      ignored_++;
    }
    pending_ = Pending{};
  }

  // Register this cycle's redirect, backend first
  if (in.be_valid || in.pd_valid) {
    Pending next;
    next.valid = true;
    next.backend = in.be_valid;
    next.idx = request_idx;
    next.in_flight = request_in_flight;
    if (in.be_valid) {
      next.offset = in.be.offset;
      next.target = in.be.target;
    } else {
      const Entry &entry = ftq_[next.idx];
      next.offset = in.pd.cfi_valid ? in.pd.offset : 15;
      next.target = in.pd.cfi_valid ? in.pd.target : window_base(entry.fb.start_pc) + 32;
      if (in.pd.cfi_valid && in.pd.kind == Kind::Ret) next.target = window_base(entry.fb.start_pc) + 32;
    }
    pending_ = next;
    if (request_in_flight) squash_tracker(next.idx, next.offset);
  }

  // Retire the head
  if (count_ > 0 && ftq_[head_].valid && ftq_[head_].complete && !ftq_[head_].hold) {
    ftq_[head_] = Entry{};
    head_ = ftq_inc(head_);
    count_--;
  }

  // Writeback validation, oldest mismatch flushes
  vflush_valid_ = false;
  int best = -1;
  for (const LoadWb &wb : in.wb) {
    if (!wb.valid || wb.tag < 0 || wb.tag >= 64) continue;
    Tracked &entry = tracker_[wb.tag];
    if (!entry.valid) continue;
    entry.valid = false;
    ValueEntry &value = values_[entry.pc];
    value.inflight--;
    if (entry.value == wb.value) continue;
    value.conf = 0;
    if (best < 0 || age(entry.idx) < age(vflush_.ftq_idx) ||
        (entry.idx == vflush_.ftq_idx && entry.offset < vflush_.offset)) {
      best = wb.tag;
      vflush_ = ValueFlush{entry.idx, entry.offset, wb.value};
    }
  }
  if (best >= 0) {
    vflush_valid_ = true;
    ftq_[vflush_.ftq_idx].hold = true;
    if (pending_.valid) pending_.keeps_hold = true;
  }

  // Rename hand-out
  for (int lane = 0; lane < kRenameLanes; lane++) {
    const RenameReq &req = in.rename[lane];
    rename_[lane] = RenameRsp{};
    if (!req.valid || !ftq_[req.ftq_idx].valid) continue;
    int free_slot = -1;
    bool found = false;
    for (int tag = 0; tag < 64; tag++) {
      const Tracked &entry = tracker_[tag];
      if (entry.valid && entry.idx == req.ftq_idx && entry.offset == req.offset) {
        rename_[lane] = RenameRsp{true, entry.value, tag};
        found = true;
      }
      if (!entry.valid && free_slot < 0) free_slot = tag;
    }
    if (found || free_slot < 0 || !predictors) continue;
    uint64_t pc = window_base(ftq_[req.ftq_idx].fb.start_pc) + 2 * static_cast<uint64_t>(req.offset);
    auto value = values_.find(pc);
    if (value == values_.end() || value->second.conf < 3) continue;
    ValueEntry &entry = value->second;
    uint64_t predicted = entry.last + static_cast<uint64_t>(entry.stride) * static_cast<uint64_t>(1 + entry.inflight);
    tracker_[free_slot] = Tracked{true, req.ftq_idx, req.offset, pc, predicted};
    entry.inflight++;
    rename_[lane] = RenameRsp{true, predicted, free_slot};
  }

}

}  // namespace sbp
