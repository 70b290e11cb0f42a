// Redirects that race a retire or a squash

#include "sbp_race.h"

#include <algorithm>

namespace sbp {

namespace {

// No program places code here, so only a stale request can start a block at it
constexpr uint64_t kStaleTarget = 0x40;

// Cycles after a request in which its target is watched on the fetch port
constexpr uint64_t kWatchCycles = 4;

}  // namespace

void RedirectRace::reset() {
  open_.clear();
  before_.clear();
  squashed_.clear();
  redirected_ = -1;
  injected_now_ = false;
}

void RedirectRace::send(uint64_t cycle, PortsIn &in, int idx, int offset, bool squash) {
  if (rng_() & 1) {
    in.be_valid = true;
    in.be = BeRedirect{};
    in.be.ftq_idx = idx;
    in.be.offset = offset;
    in.be.target = kStaleTarget;
    stale_backend_++;
  } else {
    in.pd_valid = true;
    in.pd = PdRedirect{};
    in.pd.ftq_idx = idx;
    in.pd.cfi_valid = true;
    in.pd.offset = offset;
    in.pd.kind = Kind::Jump;
    in.pd.target = kStaleTarget;
    stale_predecode_++;
  }
  open_.push_back(Sent{cycle, idx, squash});
  injected_now_ = true;
  sent_++;
}

void RedirectRace::inject(uint64_t cycle, PortsIn &in, const PortModel &model) {
  injected_now_ = false;
  std::vector<PortModel::BlockView> squashed;
  squashed.swap(squashed_);
  if (in.be_valid || in.pd_valid) return;

  // Name a block that the redirect applied in this cycle squashes
  if (!squashed.empty() && squash_cycle_ + 1 == cycle) {
    const PortModel::BlockView &block = squashed[rng_() % squashed.size()];
    if (squash_backend_) {
      squash_be_++;
    } else {
      squash_pd_++;
    }
    send(cycle, in, block.idx, offset_of(block.fb.start_pc), true);
    return;
  }

  // Name a completed block that retires in this cycle or the next
  if (model.awaiting_redirect() || rng_() % 4 != 0) return;
  std::vector<PortModel::BlockView> retiring;
  for (const PortModel::BlockView &block : model.view(cycle, in)) {
    if (block.retire == cycle || block.retire == cycle + 1) retiring.push_back(block);
  }
  if (retiring.empty()) return;
  const PortModel::BlockView &block = retiring[rng_() % retiring.size()];
  if (block.retire == cycle) {
    retire_now_++;
  } else if (block.completes_now) {
    retire_commit_++;
  } else {
    retire_next_++;
  }

  // At the last committed instruction, since a redirect never names an older one
  send(cycle, in, block.idx, std::max(block.high_committed, offset_of(block.fb.start_pc)), false);
}

void RedirectRace::before_step(uint64_t cycle, const PortsIn &in, const PortsOut &out, const PortModel &model) {
  // Check the ports after every request
  for (const Sent &sent : open_) {
    if (sent.squash && cycle == sent.cycle + 1 && out.flush_valid) {
      log_.error(cycle, "fetch flush of index " + std::to_string(out.flush_idx) + " after a request for block " +
                            std::to_string(sent.idx) + ", which an older redirect squashed before the apply");
    }
    if (cycle > sent.cycle && out.fetch_valid && out.fetch.start_pc == kStaleTarget) {
      log_.error(cycle, "fetch block " + std::to_string(out.fetch.ftq_idx) +
                            " starts at the target of the request for block " + std::to_string(sent.idx) +
                            " sent in cycle " + std::to_string(sent.cycle) + ", which had to be ignored");
    }
  }
  open_.erase(std::remove_if(open_.begin(), open_.end(),
                             [cycle](const Sent &sent) { return cycle >= sent.cycle + kWatchCycles; }),
              open_.end());

  // Keep the blocks behind a redirect of the core, which the FTQ applies in the next cycle
  before_.clear();
  redirected_ = -1;
  if ((in.be_valid || in.pd_valid) && !injected_now_ && !out.flush_valid) {
    redirected_ = in.be_valid ? in.be.ftq_idx : in.pd.ftq_idx;
    squash_backend_ = in.be_valid;
    squash_cycle_ = cycle;
    before_ = model.view(cycle, in);
  }
}

// The port model drops the younger blocks when it accepts a redirect, so the
// blocks it dropped in this step are the ones the FTQ squashes in the next cycle
void RedirectRace::after_step(const PortModel &model) {
  if (redirected_ < 0) return;
  std::vector<PortModel::BlockView> after = model.view(squash_cycle_, PortsIn{});
  bool younger = false;
  for (const PortModel::BlockView &block : before_) {
    if (block.idx == redirected_) {
      younger = true;
      continue;
    }
    if (!younger || block.complete) continue;
    bool kept = std::any_of(after.begin(), after.end(),
                            [&block](const PortModel::BlockView &other) { return other.idx == block.idx; });
    if (!kept) squashed_.push_back(block);
  }
  redirected_ = -1;
}

void RedirectRace::report(std::map<std::string, double> &figures) const {
  figures["race_sent"] = static_cast<double>(sent_);
  figures["race_retire_now"] = static_cast<double>(retire_now_);
  figures["race_retire_next"] = static_cast<double>(retire_next_);
  figures["race_retire_commit"] = static_cast<double>(retire_commit_);
  figures["race_retire"] = static_cast<double>(retire_now_ + retire_next_ + retire_commit_);
  figures["race_squash_be"] = static_cast<double>(squash_be_);
  figures["race_squash_pd"] = static_cast<double>(squash_pd_);
  figures["race_squash"] = static_cast<double>(squash_be_ + squash_pd_);
  figures["race_stale_backend"] = static_cast<double>(stale_backend_);
  figures["race_stale_predecode"] = static_cast<double>(stale_predecode_);
}

}  // namespace sbp
