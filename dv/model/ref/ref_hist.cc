// Global and path history reference

#include "ref_hist.h"

#include <cstdio>

namespace sbp::ref {

namespace {

constexpr unsigned GhistMask = GhistBits - 1;
constexpr unsigned PhistMask = PhistBits - 1;

uint16_t rotate_left(uint16_t value, unsigned width) {
  uint16_t mask = static_cast<uint16_t>((1u << width) - 1);
  return static_cast<uint16_t>(((value << 1) | (value >> (width - 1))) & mask);
}

// One pushed bit on a fold of width W over L bits, with the bit leaving the window
uint16_t advance_fold(uint16_t fold, unsigned width, unsigned length, bool bit, bool leaving) {
  fold = rotate_left(fold, width);
  fold ^= bit ? 1 : 0;
  fold ^= static_cast<uint16_t>((leaving ? 1u : 0u) << (length % width));
  return fold;
}

}  // namespace

RefHist::RefHist() { reset(); }

void RefHist::reset() {
  ghist_.reset();
  phist_.reset();
  ghist_ptr_ = 0;
  phist_ptr_ = 0;
  folds_ = TageFolds{};
  s2_ = Snapshot{};
  s3_ = Snapshot{};
  entry_history_.fill(EntryHistory{});
}

HistCkpt RefHist::ckpt() const {
  HistCkpt ckpt;
  ckpt.ghist_ptr = static_cast<uint16_t>(ghist_ptr_);
  ckpt.phist_ptr = static_cast<uint8_t>(phist_ptr_);
  return ckpt;
}

PathHist RefHist::path_hist() const {
  PathHist bits = 0;
  for (unsigned i = 0; i < 64; ++i) {
    if (phist_[(phist_ptr_ - 1 - i) & PhistMask]) bits |= PathHist{1} << i;
  }
  return bits;
}

uint8_t RefHist::path_bits(Va target) {
  return static_cast<uint8_t>(((target >> 1) ^ (target >> 3) ^ (target >> 5) ^ (target >> 7)) & 3);
}

TageFolds RefHist::recompute_folds(unsigned ghist_ptr) const {
  TageFolds folds;
  for (unsigned table = 0; table < TageTables; ++table) {
    unsigned length = TageHistLen[table];
    uint16_t idx = 0;
    uint16_t tag = 0;
    for (unsigned i = 0; i < length; ++i) {
      if (!ghist_[(ghist_ptr - 1 - i) & GhistMask]) continue;
      idx ^= static_cast<uint16_t>(1u << (i % TageIdxWidth));
      tag ^= static_cast<uint16_t>(1u << (i % TageTagWidth));
    }
    folds.idx[table] = idx;
    folds.tag[table] = tag;
  }
  return folds;
}

// Write the pushed bits at the write position and advance every fold by them
void RefHist::push_global(const HistPush &push) {
  for (unsigned step = 0; step < push.count && step < 2; ++step) {
    bool bit = (push.bits >> step) & 1;
    for (unsigned table = 0; table < TageTables; ++table) {
      unsigned length = TageHistLen[table];
      bool leaving = ghist_[(ghist_ptr_ - length) & GhistMask];
      folds_.idx[table] = advance_fold(folds_.idx[table], TageIdxWidth, length, bit, leaving);
      folds_.tag[table] = advance_fold(folds_.tag[table], TageTagWidth, length, bit, leaving);
    }
    ghist_[ghist_ptr_] = bit;
    ghist_ptr_ = (ghist_ptr_ + 1) & GhistMask;
  }
}

void RefHist::push_path(const PathPush &target) {
  if (!target.taken) return;
  uint8_t bits = path_bits(target.target);
  phist_[phist_ptr_] = bits & 1;
  phist_[(phist_ptr_ + 1) & PhistMask] = (bits >> 1) & 1;
  phist_ptr_ = (phist_ptr_ + PhistPerCfi) & PhistMask;
}

void RefHist::check_folds(const char *event) {
  TageFolds expected = recompute_folds(ghist_ptr_);
  if (!error_.empty()) return;
  for (unsigned table = 0; table < TageTables; ++table) {
    if (folds_.idx[table] == expected.idx[table] && folds_.tag[table] == expected.tag[table]) continue;
    char text[160];
    std::snprintf(text, sizeof text, "folds of table %u differ from a recompute after %s (idx %03x/%03x, tag %03x/%03x)",
                  table, event, folds_.idx[table], expected.idx[table], folds_.tag[table], expected.tag[table]);
    error_ = text;
    return;
  }
}

// The buffers must hold the entry's S1 history with the corrected outcome on top
void RefHist::check_redirect(const Redirect &redirect, bool path_taken) {
  if (!error_.empty()) return;
  const EntryHistory &entry = entry_history_[redirect.ftq_idx % FtqDepth];
  unsigned count = redirect.push.count;
  unsigned advance = path_taken ? PhistPerCfi : 0;
  const char *field = nullptr;
  if (ghist_ptr_ != ((entry.ghist_ptr + count) & GhistMask) || phist_ptr_ != ((entry.phist_ptr + advance) & PhistMask)) {
    field = "positions";
  }
  for (unsigned i = 0; !field && i < TageHistLen[TageTables - 1]; ++i) {
    bool now = ghist_[(ghist_ptr_ - 1 - i) & GhistMask];
    bool expected = i < count ? ((redirect.push.bits >> (count - 1 - i)) & 1) : entry.global[i - count];
    if (now != expected) field = "global history";
  }
  PathHist expected_path = entry.path << advance;
  if (path_taken) {
    uint8_t bits = path_bits(redirect.target);
    expected_path |= PathHist{(bits >> 1) & 1u} | PathHist{bits & 1u} << 1;
  }
  if (!field && path_hist() != expected_path) field = "path history";
  if (!field) return;
  char text[160];
  std::snprintf(text, sizeof text, "%s after the redirect of FTQ entry %u differ from its S1 history plus the corrected outcome",
                field, redirect.ftq_idx);
  error_ = text;
}

void RefHist::clock(const PipeCtrl &ctrl, bool s1_push_valid, const HistPush &s1_push, const PathPush &s1_target,
                    bool override_valid, const HistPush &override_push, const PathPush &override_target,
                    bool redirect_valid, const Redirect &redirect) {
  // Keep what the S1 block saw for a later override and redirect
  Snapshot current{ghist_ptr_, phist_ptr_, folds_};
  if (ctrl.s1_fire) {
    EntryHistory &entry = entry_history_[ctrl.s1_idx % FtqDepth];
    entry.ghist_ptr = ghist_ptr_;
    entry.phist_ptr = phist_ptr_;
    for (unsigned i = 0; i < TageHistLen[TageTables - 1]; ++i) entry.global[i] = ghist_[(ghist_ptr_ - 1 - i) & GhistMask];
    entry.path = path_hist();
  }
  Snapshot s2_next = ctrl.s1_fire ? current : s2_;
  Snapshot s3_next = ctrl.s2_valid ? s2_ : s3_;

  if (redirect_valid) {
    // Restore the checkpoint, recompute the folds, then apply the corrected outcome
    ghist_ptr_ = redirect.hist.ghist_ptr & GhistMask;
    phist_ptr_ = redirect.hist.phist_ptr & PhistMask;
    folds_ = recompute_folds(ghist_ptr_);
    push_global(redirect.push);
    PathPush path;
    path.taken = redirect.taken && !redirect.replay;
    path.target = redirect.target;
    push_path(path);

    unsigned ghist_expected = (redirect.hist.ghist_ptr + redirect.push.count) & GhistMask;
    unsigned phist_expected = (redirect.hist.phist_ptr + (path.taken ? PhistPerCfi : 0)) & PhistMask;
    if (error_.empty() && (ghist_ptr_ != ghist_expected || phist_ptr_ != phist_expected)) {
      error_ = "positions after a redirect differ from the checkpoint plus the corrected outcome";
    }
    check_folds("a redirect");
    check_redirect(redirect, path.taken);
  } else if (override_valid) {
    // Return to the S3 block's S1 view and apply its final push
    ghist_ptr_ = s3_.ghist_ptr;
    phist_ptr_ = s3_.phist_ptr;
    folds_ = s3_.folds;
    push_global(override_push);
    push_path(override_target);
    check_folds("an override");
  } else if (s1_push_valid) {
    push_global(s1_push);
    push_path(s1_target);
    check_folds("an S1 push");
  }

  s2_ = s2_next;
  s3_ = s3_next;
}

}  // namespace sbp::ref
