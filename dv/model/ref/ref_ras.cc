// Return stack reference

#include "ref_ras.h"

#include <cstdio>

namespace sbp::ref {

namespace {

unsigned spec_inc(unsigned entry) { return entry + 1 == RasSpecDepth ? 0 : entry + 1; }

unsigned spec_distance(unsigned from, unsigned to) { return (to + RasSpecDepth - from) % RasSpecDepth; }

}  // namespace

void RefRas::Stack::push(Va addr) {
  ptr = (ptr + 1) % RasCommitDepth;
  level[ptr] = addr;
  if (depth < RasCommitDepth) ++depth;
}

void RefRas::Stack::pop() {
  if (depth == 0) return;
  ptr = (ptr + RasCommitDepth - 1) % RasCommitDepth;
  --depth;
}

RefRas::RefRas() { reset(); }

void RefRas::reset() {
  ckpt_ = RasCkpt{};
  head_ = 0;
  count_ = 0;
  retire_ptr_ = 0;
  retire_depth_ = 0;
  stack_ = Stack{};
  entry_stack_.fill(Stack{});
}

Va RefRas::return_addr(Va start_pc, Offset offset, bool rvc) {
  Va branch = (start_pc & VaMask & ~Va{31}) | Va{offset} << 1;
  return (branch + (rvc ? 2 : 4)) & VaMask;
}

// A queue entry is allocated when it lies among the oldest live entries
bool RefRas::allocated(unsigned entry, unsigned live) const { return spec_distance(head_, entry) < live; }

unsigned RefRas::live_before(unsigned entry) const {
  unsigned live = spec_distance(head_, entry);
  return live < count_ ? live : count_;
}

Va RefRas::read_top(const RasCkpt &ckpt, unsigned live) const {
  if (ckpt.tosr_spec && allocated(ckpt.tosr, live)) return queue_[ckpt.tosr].addr;
  return committed_[ckpt.commit_ptr % RasCommitDepth];
}

bool RefRas::top_valid(const Cfg &cfg) const { return cfg.en_ras && ckpt_.commit_depth > 0; }

Va RefRas::top() const { return read_top(ckpt_, count_); }

bool RefRas::redirect_top_valid(const Cfg &cfg, const RasCkpt &ckpt) const {
  return cfg.en_ras && ckpt.commit_depth != 0;
}

Va RefRas::redirect_top(const RasCkpt &ckpt) const { return read_top(ckpt, live_before(ckpt.tosw % RasSpecDepth)); }

void RefRas::spec_push(Va addr) {
  QueueEntry &entry = queue_[ckpt_.tosw];
  entry.addr = addr;
  entry.link = ckpt_.tosr;
  entry.link_spec = ckpt_.tosr_spec;
  ckpt_.tosr = ckpt_.tosw;
  ckpt_.tosr_spec = true;
  ckpt_.tosw = static_cast<uint8_t>(spec_inc(ckpt_.tosw));
  ckpt_.commit_ptr = static_cast<uint8_t>((ckpt_.commit_ptr + 1) % RasCommitDepth);
  if (ckpt_.commit_depth < RasCommitDepth) ++ckpt_.commit_depth;
  if (count_ < RasSpecDepth) {
    ++count_;
  } else if (error_.empty()) {
    error_ = "speculative queue overflow";
  }
}

void RefRas::spec_pop() {
  if (ckpt_.commit_depth == 0) return;
  // A link is followed only to an entry older than the one it leaves. An index
  // that was freed at retire and taken again by a younger push counts as freed,
  // and the top then comes from the committed stack.
  if (ckpt_.tosr_spec && allocated(ckpt_.tosr, count_)) {
    const QueueEntry &entry = queue_[ckpt_.tosr];
    bool older = allocated(entry.link, live_before(ckpt_.tosr));
    ckpt_.tosr = entry.link;
    ckpt_.tosr_spec = entry.link_spec && older;
  }
  ckpt_.commit_ptr = static_cast<uint8_t>((ckpt_.commit_ptr + RasCommitDepth - 1) % RasCommitDepth);
  --ckpt_.commit_depth;
}

void RefRas::check(const char *event, const Cfg &cfg) {
  if (!error_.empty()) return;
  bool depth_ok = ckpt_.commit_ptr == stack_.ptr && ckpt_.commit_depth == stack_.depth;
  bool top_ok = stack_.depth == 0 || top() == stack_.level[stack_.ptr];
  if (depth_ok && top_ok) return;
  char text[200];
  std::snprintf(text, sizeof text,
                "after %s the pointers give p=%u d=%u top=%llx, the stack gives p=%u d=%u top=%llx%s",
                event, ckpt_.commit_ptr, ckpt_.commit_depth, static_cast<unsigned long long>(top()), stack_.ptr,
                stack_.depth, static_cast<unsigned long long>(stack_.level[stack_.ptr]),
                cfg.en_ras ? "" : " (stack disabled)");
  error_ = text;
}

void RefRas::clock(const Cfg &cfg, const PipeCtrl &ctrl, bool s3_push, bool s3_pop, Va s3_push_addr,
                   bool redirect_valid, const Redirect &redirect, bool retire_valid, const RasRetire &retire) {
  // Checkpoint the stack as S3 sees it for the block in S3
  if (ctrl.s3_valid) entry_stack_[ctrl.s3_idx % FtqDepth] = stack_;

  // Free the oldest queue entry at a retired push
  bool retire_push = retire_valid && retire.push;
  bool retire_pop = retire_valid && retire.pop;
  if (retire_push) {
    retire_ptr_ = (retire_ptr_ + 1) % RasCommitDepth;
    committed_[retire_ptr_] = retire.addr & VaMask;
    if (retire_depth_ < RasCommitDepth) ++retire_depth_;
    if (count_ > 0) {
      head_ = spec_inc(head_);
      --count_;
    } else if (error_.empty()) {
      error_ = "retired push without an allocated queue entry";
    }
  } else if (retire_pop && retire_depth_ > 0) {
    retire_ptr_ = (retire_ptr_ + RasCommitDepth - 1) % RasCommitDepth;
    --retire_depth_;
  }

  if (redirect_valid) {
    // Restore the checkpoint and free what was written after it
    count_ = live_before(redirect.ras.tosw % RasSpecDepth);
    ckpt_ = redirect.ras;
    ckpt_.tosw = static_cast<uint8_t>(ckpt_.tosw % RasSpecDepth);
    stack_ = entry_stack_[redirect.ftq_idx % FtqDepth];

    // Apply the corrected call or return
    if (redirect.taken && is_call(redirect.kind)) {
      Va addr = return_addr(redirect.start_pc, redirect.offset, redirect.rvc);
      spec_push(addr);
      stack_.push(addr);
    } else if (redirect.taken && redirect.kind == Kind::Ret) {
      spec_pop();
      stack_.pop();
    }
    check("a redirect", cfg);
  } else if (ctrl.s3_fire && s3_push) {
    spec_push(s3_push_addr & VaMask);
    stack_.push(s3_push_addr & VaMask);
    check("an S3 push", cfg);
  } else if (ctrl.s3_fire && s3_pop) {
    spec_pop();
    stack_.pop();
    check("an S3 pop", cfg);
  } else {
    check("a cycle without a speculative push or pop", cfg);
  }
}

}  // namespace sbp::ref
