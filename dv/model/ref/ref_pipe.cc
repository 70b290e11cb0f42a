// Prediction pipeline

#include "ref_pipe.h"

#include <algorithm>
#include <vector>

namespace sbp::ref {

namespace {

Va window_base(Va pc) { return pc & VaMask & ~Va{WindowBytes - 1}; }

Va cfi_pc(Va start_pc, Offset offset) { return window_base(start_pc) + 2 * Va{offset}; }

}  // namespace

void RefPipe::reset() {
  boot_ = true;
  pc_ = 0;
  s2_ = Stage{};
  s3_ = Stage{};
  s4_valid_ = false;
  s4_idx_ = 0;
  s5_valid_ = false;
  s5_idx_ = 0;
}

LookupEn RefPipe::read_enables(const Cfg &cfg, const UbtbRsp &rsp, uint8_t tage_present) {
  LookupEn en;
  en.btb = cfg.en_btb;
  if (cfg.gate_en) {
    en.tgt = cfg.en_btb && rsp.hints.has_far;
    en.bim = cfg.en_btb && rsp.hints.has_cond;
    en.tage = (cfg.en_btb && cfg.en_tage && rsp.hints.has_cond) ? tage_present : 0;
    en.ittage = cfg.en_ittage && rsp.hints.has_ind;
    en.vp = cfg.en_vp && rsp.hints.has_load;
  } else {
    en.tgt = cfg.en_btb;
    en.bim = cfg.en_btb;
    en.tage = (cfg.en_btb && cfg.en_tage) ? 0xFF : 0;
    en.ittage = cfg.en_ittage;
    en.vp = cfg.en_vp;
  }
  return en;
}

RefPipe::Final RefPipe::final_prediction(const Stage &stage, const PipeIn &in) {
  struct Candidate {
    Offset offset = 0;
    Kind kind = Kind::None;
    bool rvc = false;
    bool taken = false;
    Va target = 0;
    int slot = -1;
  };

  Offset start = offset_of(stage.pc);
  const BtbRsp &btb = in.btb_rsp;

  // Resolve each BTB slot of the block
  std::vector<Candidate> candidates;
  bool slot_straddles = false;
  for (unsigned s = 0; s < NumSlots; s++) {
    const BtbSlot &slot = btb.slot[s];
    if (!btb.hit || !slot.valid || slot.offset < start) continue;
    Candidate candidate;
    candidate.offset = slot.offset;
    candidate.kind = slot.kind;
    candidate.rvc = slot.rvc;
    candidate.slot = static_cast<int>(s);
    bool direction = slot.kind == Kind::Cond ? (in.tage_rsp.taken >> s & 1) : true;
    bool known = btb.target_valid >> s & 1;
    candidate.target = btb.target[s];
    if (is_indirect(slot.kind) && in.itt_rsp.hit) {
      candidate.target = in.itt_rsp.target;
      known = true;
    } else if (slot.kind == Kind::Ret && in.ras_top_valid) {
      candidate.target = in.ras_top;
      known = true;
    }
    candidate.taken = direction && known;
    candidates.push_back(candidate);
    if (!slot.rvc && slot.offset == 15) slot_straddles = true;
  }

  // Add the micro-BTB candidate, for a CFI the BTB does not hold
  const BlockPred &s1 = stage.pred;
  if (stage.ubtb_hit && s1.taken) {
    bool slot_there = false;
    unsigned cond_before = 0;
    for (unsigned s = 0; s < NumSlots; s++) {
      const BtbSlot &slot = btb.slot[s];
      if (!btb.hit || !slot.valid) continue;
      if (slot.offset == s1.cfi_off) slot_there = true;
      if (slot.offset >= start && slot.kind == Kind::Cond && slot.offset < s1.cfi_off) cond_before++;
    }
    if (!slot_there && !(s1.cfi_kind == Kind::Cond && cond_before == 2)) {
      Candidate candidate;
      candidate.offset = s1.cfi_off;
      candidate.kind = s1.cfi_kind;
      candidate.rvc = s1.cfi_rvc;
      candidate.taken = true;
      candidate.target = s1.target;
      if (is_indirect(s1.cfi_kind) && in.itt_rsp.hit) {
        candidate.target = in.itt_rsp.target;
      } else if (s1.cfi_kind == Kind::Ret && in.ras_top_valid) {
        candidate.target = in.ras_top;
      }
      candidates.push_back(candidate);
    }
  }
  std::stable_sort(candidates.begin(), candidates.end(),
                   [](const Candidate &a, const Candidate &b) { return a.offset < b.offset; });

  // End the block at the first taken candidate
  int ending = -1;
  for (size_t i = 0; i < candidates.size(); i++) {
    if (candidates[i].taken) {
      ending = static_cast<int>(i);
      break;
    }
  }

  Final result;
  BlockPred &pred = result.pred;
  if (ending >= 0) {
    const Candidate &end = candidates[ending];
    pred.taken = true;
    pred.cfi_off = end.offset;
    pred.cfi_kind = end.kind;
    pred.cfi_rvc = end.rvc;
    pred.end_off = static_cast<Offset>((!end.rvc && end.offset < 15) ? end.offset + 1 : end.offset);
    pred.straddle = !end.rvc && end.offset == 15;
    pred.target = end.target & VaMask;
  } else {
    pred.end_off = 15;
    pred.straddle = slot_straddles;
    pred.target = (next_window(stage.pc) + (slot_straddles ? 2 : 0)) & VaMask;
  }

  // Push a bit for each conditional candidate up to the end
  size_t last = ending >= 0 ? static_cast<size_t>(ending) : candidates.size() - 1;
  for (size_t i = 0; i < candidates.size() && i <= last; i++) {
    if (candidates[i].kind != Kind::Cond) continue;
    bool bit = static_cast<int>(i) == ending;
    pred.push.bits |= static_cast<uint8_t>(bit << pred.push.count);
    pred.push.count++;
  }

  // Mark the slots up to and including the end
  for (size_t i = 0; i < candidates.size(); i++) {
    const Candidate &candidate = candidates[i];
    if (candidate.slot < 0) continue;
    if (ending >= 0 && static_cast<int>(i) > ending) continue;
    SlotPred &slot = result.slot[candidate.slot];
    slot.valid = true;
    slot.offset = candidate.offset;
    slot.kind = candidate.kind;
    slot.rvc = candidate.rvc;
    slot.taken = static_cast<int>(i) == ending;
  }
  return result;
}

bool RefPipe::differs(const BlockPred &final_pred, const BlockPred &s1_pred) {
  uint8_t mask = static_cast<uint8_t>((1u << final_pred.push.count) - 1);
  return final_pred.end_off != s1_pred.end_off || final_pred.straddle != s1_pred.straddle ||
         final_pred.taken != s1_pred.taken || final_pred.target != s1_pred.target ||
         final_pred.push.count != s1_pred.push.count || (final_pred.push.bits & mask) != (s1_pred.push.bits & mask);
}

bool RefPipe::younger(FtqIdx idx, FtqIdx redirected, FtqIdx tail) {
  if (idx == redirected) return false;
  unsigned distance = (idx + FtqDepth - redirected) % FtqDepth;
  unsigned tail_distance = (tail + FtqDepth - redirected) % FtqDepth;
  return tail_distance == 0 || distance < tail_distance;
}

PipeOut RefPipe::evaluate(const PipeIn &in) const {
  PipeOut out;
  bool redirect = in.redirect_valid;

  // Form the S3 final prediction and override
  Final final_s3;
  bool override_s3 = false;
  if (s3_.valid) {
    final_s3 = final_prediction(s3_, in);
    override_s3 = !redirect && differs(final_s3.pred, s3_.pred);
  }
  bool goes = s3_.valid && !redirect;

  // Decide S1 fire and kills
  bool kill_front = redirect || override_s3;
  bool fire = in.ftq_alloc_ready && !kill_front;
  Va pc = s1_pc(in.boot_addr);
  const BlockPred &s1_pred = in.ubtb_rsp.pred;

  PipeCtrl &ctrl = out.ctrl;
  ctrl.s1_valid = true;
  ctrl.s1_fire = fire;
  ctrl.s1_idx = in.ftq_tail;
  ctrl.s2_valid = s2_.valid;
  ctrl.s2_fire = s2_.valid;
  ctrl.s2_idx = s2_.idx;
  ctrl.s3_valid = s3_.valid;
  ctrl.s3_fire = s3_.valid;
  ctrl.s3_idx = s3_.idx;
  ctrl.s4_valid = s4_valid_;
  ctrl.s4_idx = s4_idx_;
  ctrl.s5_valid = s5_valid_;
  ctrl.s5_idx = s5_idx_;
  ctrl.kill_s1 = kill_front;
  ctrl.kill_s2 = kill_front;
  ctrl.kill_s3 = redirect;
  ctrl.kill_s4 = redirect && s4_valid_ && younger(s4_idx_, in.redirect.ftq_idx, in.ftq_tail);
  ctrl.kill_s5 = redirect && s5_valid_ && younger(s5_idx_, in.redirect.ftq_idx, in.ftq_tail);

  // Present the S1 lookup and allocation
  out.lookup.valid = fire;
  out.lookup.pc = pc;
  out.lookup.ftq_idx = in.ftq_tail;
  out.lookup.en = read_enables(in.cfg, in.ubtb_rsp, in.tage_present);
  out.ftq_alloc_valid = fire;
  out.ftq_alloc.start_pc = pc;
  out.ftq_alloc.pred = s1_pred;
  out.ftq_alloc.hist = in.hist_ckpt;
  out.hist_s1_push_valid = fire;
  out.hist_s1_push = s1_pred.push;
  out.hist_s1_target = PathPush{s1_pred.taken, s1_pred.target};
  out.perf_lookup = fire;
  out.stall = !in.ftq_alloc_ready && !kill_front;

  // Write the S3 block
  if (s3_.valid) {
    FtqS3Write &write = out.ftq_s3_write;
    write.ftq_idx = s3_.idx;
    write.pred = final_s3.pred;
    write.slot = final_s3.slot;
    write.btb_hit = in.btb_rsp.hit;
    write.hints = in.btb_rsp.hit ? in.btb_rsp.hints : Hints{};
    write.ras = in.ras_ckpt;
    write.meta.btb = in.btb_meta;
    write.meta.tage = in.tage_meta;
    write.meta.itt = in.itt_meta;
  }
  out.ftq_s3_valid = goes;
  out.ftq_s3_override = override_s3;
  out.perf_override = override_s3;
  out.hist_override = override_s3;
  out.hist_override_push = final_s3.pred.push;
  out.hist_override_target = PathPush{final_s3.pred.taken, final_s3.pred.target};

  // Push or pop the return stack for the block that goes
  const BlockPred &fin = final_s3.pred;
  if (goes && fin.taken) {
    out.ras_s3_push = is_call(fin.cfi_kind);
    out.ras_s3_pop = fin.cfi_kind == Kind::Ret;
    out.ras_s3_push_addr = (cfi_pc(s3_.pc, fin.cfi_off) + (fin.cfi_rvc ? 2 : 4)) & VaMask;
  }

  // Train the micro-BTB, its hints and drop
  UbtbTrain &train = out.ubtb_train;
  if (goes) {
    train.valid = in.btb_rsp.hit || s3_.ubtb_hit;
    train.start_pc = s3_.pc;
    train.hit = s3_.ubtb_hit;
    train.entry = s3_.ubtb_entry;
    train.pred = fin;
    // A window that missed both BTBs reads every table until its BTB entry exists
    if (in.btb_rsp.hit) {
      train.hints = in.btb_rsp.hints;
    } else if (!s3_.ubtb_hit) {
      train.hints = unpack_hints(0xF);
    }
    train.hint_valid = in.btb_rsp.read;
  }
  if (redirect && in.redirect.src == RedirectSrc::Predecode) {
    train.drop = true;
    train.start_pc = in.redirect.start_pc;
  }

  // Hand the block to the value stages
  out.vp_s3_block.valid = goes;
  out.vp_s3_block.ftq_idx = s3_.idx;
  out.vp_s3_block.start_pc = s3_.pc;
  out.vp_s3_block.end_off = fin.end_off;
  out.vp_s3_block.taken = fin.taken;

  // Select the next S1 PC
  if (redirect) {
    out.next_pc = in.redirect.target;
  } else if (override_s3) {
    out.next_pc = fin.target;
  } else if (fire) {
    out.next_pc = s1_pred.target;
  } else {
    out.next_pc = pc;
  }
  out.next_pc &= VaMask;
  return out;
}

void RefPipe::clock(const PipeIn &in, const PipeOut &out) {
  const PipeCtrl &ctrl = out.ctrl;

  // Advance the value stages
  s5_valid_ = s4_valid_ && !ctrl.kill_s4;
  s5_idx_ = s4_idx_;
  s4_valid_ = out.ftq_s3_valid;
  s4_idx_ = s3_.idx;

  // Advance S2 to S3 and S1 to S2
  s3_ = s2_;
  s3_.valid = s2_.valid && !ctrl.kill_s2;
  s2_ = Stage{};
  if (ctrl.s1_fire) {
    s2_.valid = true;
    s2_.idx = ctrl.s1_idx;
    s2_.pc = out.lookup.pc;
    s2_.pred = in.ubtb_rsp.pred;
    s2_.ubtb_hit = in.ubtb_rsp.hit;
    s2_.ubtb_entry = in.ubtb_rsp.entry;
  }

  boot_ = false;
  pc_ = out.next_pc;
}

}  // namespace sbp::ref
