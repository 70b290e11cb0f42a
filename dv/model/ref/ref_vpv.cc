// Value validation reference

#include "ref_vpv.h"

#include <string>

namespace sbp::ref {

RefVpv::RefVpv() { reset(); }

void RefVpv::reset() {
  entries_ = {};
  rename_q_ = {};
  request_q_ = {};
  pending_ = {};
  pending_fresh_ = false;
  matches_q_ = {};
}

// Compare ages from the head

bool RefVpv::younger_than_redirect(FtqIdx idx, Offset offset, const Redirect &redirect, FtqIdx head) {
  const FtqIdx age = ftq_age(idx, head);
  const FtqIdx redirect_age = ftq_age(redirect.ftq_idx, head);
  return age > redirect_age || (idx == redirect.ftq_idx && offset > redirect.offset);
}

bool RefVpv::older_load(FtqIdx idx_a, Offset off_a, FtqIdx idx_b, Offset off_b, FtqIdx head) {
  const FtqIdx age_a = ftq_age(idx_a, head);
  const FtqIdx age_b = ftq_age(idx_b, head);
  return age_a < age_b || (age_a == age_b && off_a < off_b);
}

bool RefVpv::squashed_or_retired(const Entry &entry, const VpvIn &in) const {
  if (in.redirect_valid && younger_than_redirect(entry.ftq_idx, entry.offset, in.redirect, in.ftq_head)) return true;
  return in.retire_valid && entry.ftq_idx == in.retire_idx;
}

int RefVpv::find_load(FtqIdx idx, Offset offset) const {
  for (unsigned tag = 0; tag < VpTrackerDepth; tag++) {
    const Entry &entry = entries_[tag];
    if (entry.valid && entry.ftq_idx == idx && entry.offset == offset) return static_cast<int>(tag);
  }
  return -1;
}

unsigned RefVpv::outstanding() const {
  unsigned count = 0;
  for (const Entry &entry : entries_) count += entry.valid ? 1 : 0;
  return count;
}

// Drive the outputs of the cycle

void RefVpv::evaluate(const VpvIn &in, VpvOut &out) const {
  out = {};
  out.rename = rename_q_;
  for (const RenameRsp &rsp : rename_q_) out.perf_used += rsp.hit ? 1 : 0;

  // Drop the flush request when this cycle's redirect squashes its load
  const bool squashed = in.redirect_valid &&
                        younger_than_redirect(request_q_.ftq_idx, request_q_.offset, in.redirect, in.ftq_head);
  out.vflush_valid = request_q_.valid && !squashed;
  if (out.vflush_valid) {
    out.vflush.ftq_idx = request_q_.ftq_idx;
    out.vflush.offset = request_q_.offset;
    out.vflush.value = request_q_.value;
  }
  out.perf_flush = out.vflush_valid;
  out.vflush_pending = pending_.valid;
  out.vflush_pending_idx = pending_.ftq_idx;

  // Judge this cycle's writebacks
  for (unsigned port = 0; port < WritebackPorts; port++) {
    const LoadWb &wb = in.wb[port];
    if (!wb.valid) continue;
    const Entry &entry = entries_[wb.tag % VpTrackerDepth];
    if (!entry.valid) continue;
    VpVerdict &verdict = out.verdict[port];
    verdict.valid = true;
    verdict.correct = wb.value == entry.value;
    verdict.entry = entry.entry;
    verdict.offset = entry.offset;
  }

  // Count last cycle's matches that this cycle's redirect keeps
  for (const LoadPos &match : matches_q_) {
    if (!match.valid) continue;
    if (in.redirect_valid && younger_than_redirect(match.ftq_idx, match.offset, in.redirect, in.ftq_head)) continue;
    out.perf_correct++;
  }
}

void RefVpv::clock(const VpvIn &in) {
  VpvOut out;
  evaluate(in, out);
  totals_.used += out.perf_used;
  totals_.correct += out.perf_correct;
  totals_.flushed += out.perf_flush ? 1 : 0;

  std::array<Entry, VpTrackerDepth> next = entries_;

  // Insert into the lowest entries free at the start of the cycle
  std::array<bool, VpTrackerDepth> taken{};
  for (const VpRelease &release : in.release) {
    if (!release.valid) continue;
    if (in.redirect_valid && younger_than_redirect(release.ftq_idx, release.offset, in.redirect, in.ftq_head)) continue;
    if (find_load(release.ftq_idx, release.offset) >= 0 && error_.empty()) {
      error_ = "load " + std::to_string(release.ftq_idx) + "/" + std::to_string(release.offset) + " inserted twice";
    }
    int free_entry = -1;
    for (unsigned tag = 0; tag < VpTrackerDepth && free_entry < 0; tag++) {
      if (!entries_[tag].valid && !taken[tag]) free_entry = static_cast<int>(tag);
    }
    if (free_entry < 0) {
      totals_.insert_full++;
      continue;
    }
    taken[free_entry] = true;
    Entry &entry = next[free_entry];
    entry.valid = true;
    entry.ftq_idx = release.ftq_idx;
    entry.offset = release.offset;
    entry.value = release.value;
    entry.entry = release.entry;
    totals_.inserted++;
  }

  // Answer rename in the next cycle
  for (unsigned lane = 0; lane < RenameLanes; lane++) {
    const RenameReq &req = in.rename[lane];
    RenameRsp rsp;
    const int tag = req.valid ? find_load(req.ftq_idx, req.offset) : -1;
    if (tag >= 0 && !squashed_or_retired(entries_[tag], in)) {
      rsp.hit = true;
      rsp.value = entries_[tag].value;
      rsp.tag = static_cast<uint8_t>(tag);
    }
    rename_q_[lane] = rsp;
  }

  // Validate writebacks and choose the oldest kept mismatch
  Request request;
  std::array<LoadPos, WritebackPorts> matches{};
  for (unsigned port = 0; port < WritebackPorts; port++) {
    const LoadWb &wb = in.wb[port];
    if (!wb.valid) continue;
    for (unsigned other = port + 1; other < WritebackPorts; other++) {
      if (in.wb[other].valid && in.wb[other].tag == wb.tag && error_.empty()) {
        error_ = "two writeback ports carry tracker tag " + std::to_string(wb.tag);
      }
    }
    const Entry &entry = entries_[wb.tag % VpTrackerDepth];
    if (!entry.valid) continue;
    next[wb.tag % VpTrackerDepth].valid = false;
    if (wb.value == entry.value) {
      matches[port] = {true, entry.ftq_idx, entry.offset};
      continue;
    }
    if (in.redirect_valid && younger_than_redirect(entry.ftq_idx, entry.offset, in.redirect, in.ftq_head)) continue;
    if (!request.valid || older_load(entry.ftq_idx, entry.offset, request.ftq_idx, request.offset, in.ftq_head)) {
      request = {true, entry.ftq_idx, entry.offset, wb.value};
    }
  }

  // End the pending request on a redirect, then let an older request take it
  bool fresh = false;
  LoadPos pending = pending_;
  if (in.redirect_valid && pending.valid) {
    const FtqIdx redirect_age = ftq_age(in.redirect.ftq_idx, in.ftq_head);
    const FtqIdx pending_age = ftq_age(pending.ftq_idx, in.ftq_head);
    bool ends = redirect_age < pending_age ||
                (in.redirect.ftq_idx == pending.ftq_idx && in.redirect.offset <= pending.offset);

    // The redirect of the raise cycle was presented with the writeback, so it ends the hold only by a squash
    if (pending_fresh_) ends = younger_than_redirect(pending.ftq_idx, pending.offset, in.redirect, in.ftq_head);
    if (ends) pending.valid = false;
  }
  if (request.valid &&
      (!pending.valid || older_load(request.ftq_idx, request.offset, pending.ftq_idx, pending.offset, in.ftq_head))) {
    pending = {true, request.ftq_idx, request.offset};
    fresh = true;
  }

  // Free squashed and retired entries
  for (unsigned tag = 0; tag < VpTrackerDepth; tag++) {
    if (entries_[tag].valid && squashed_or_retired(entries_[tag], in)) next[tag].valid = false;
  }

  entries_ = next;
  request_q_ = request;
  matches_q_ = matches;
  pending_ = pending;
  pending_fresh_ = fresh;
  if (outstanding() > totals_.peak_outstanding) totals_.peak_outstanding = outstanding();
}

}  // namespace sbp::ref
