// Main BTB and far-target table reference

#include "ref_btb.h"

namespace sbp::ref {

namespace {

// Bit j of the result is the XOR of value[lsb + i] for every i below count with i mod width = j
uint32_t fold_bits(uint64_t value, unsigned lsb, unsigned count, unsigned width) {
  uint32_t fold = 0;
  for (unsigned i = 0; i < count; ++i) {
    if ((value >> (lsb + i)) & 1) fold ^= 1u << (i % width);
  }
  return fold;
}

}  // namespace

RefBtb::RefBtb() { reset(); }

void RefBtb::reset() {
  for (BtbBankRsp &rdata : rdata_) rdata.lookup = false;
  s2_ = Stage{};
  s3_ = Stage{};
  sweep_.reset();
  lookup_bank_valid_ = false;
  lookup_tgt_ = false;
  rsp_ = BtbRsp{};
  meta_ = BtbMeta{};
}

uint16_t RefBtb::set_of(Va pc) { return static_cast<uint16_t>(window_of(pc) & (BtbSets - 1)); }

uint16_t RefBtb::tag_of(Va pc) { return static_cast<uint16_t>(fold_bits(window_of(pc), 10, 33, BtbTagWidth)); }

uint8_t RefBtb::tgt_row_of(Va pc) { return static_cast<uint8_t>(fold_bits(window_of(pc), 0, 43, TgtRowWidth)); }

uint16_t RefBtb::tgt_tag_of(Va pc) { return static_cast<uint16_t>(fold_bits(window_of(pc), 0, 43, TgtTagWidth)); }

Va RefBtb::near_target(Va pc, Offset offset, uint16_t near) {
  Va branch = (pc & VaMask & ~Va{31}) | Va{offset} << 1;
  int64_t distance = static_cast<int64_t>(near & 0x7FF) - static_cast<int64_t>(near & 0x800);
  return (branch + static_cast<Va>(2 * distance)) & VaMask;
}

uint8_t RefBtb::perf_sram_rd() const { return static_cast<uint8_t>((lookup_bank_valid_ ? 1 : 0) + (lookup_tgt_ ? 2 : 0)); }

bool RefBtb::bank_gnt(unsigned bank, const BtbBankReq &req) const {
  return req.valid && !lookup_reads(bank) && !sweep_.busy();
}

bool RefBtb::tgt_bank_gnt(unsigned /*bank*/, const TgtBankReq &req) const {
  return req.valid && !lookup_tgt_ && !sweep_.busy();
}

void RefBtb::evaluate_s1(const Cfg &cfg, const LookupReq &lookup) {
  bool enabled = lookup.valid && cfg.en_btb && !sweep_.busy();
  lookup_bank_valid_ = enabled && lookup.en.btb;
  lookup_bank_ = set_of(lookup.pc) % BtbBanks;
  lookup_tgt_ = enabled && lookup.en.tgt;
}

void RefBtb::evaluate_s3() {
  rsp_ = BtbRsp{};
  meta_ = BtbMeta{};
  if (!s3_.read || sweep_.busy()) return;
  rsp_.read = true;

  // Tag match, lowest way first
  uint16_t tag = tag_of(s3_.pc);
  int hit_way = -1;
  BtbWay way;
  for (unsigned index = 0; index < BtbWays; ++index) {
    BtbWay candidate = unpack_btb_way(s3_.line[index]);
    if (candidate.valid && candidate.tag == tag) {
      hit_way = static_cast<int>(index);
      way = candidate;
      break;
    }
  }
  if (hit_way < 0) return;

  rsp_.hit = true;
  rsp_.way = static_cast<uint8_t>(hit_way);
  rsp_.hints = way.hints;
  meta_.hit = true;
  meta_.way = rsp_.way;

  // Slots in their own positions, with targets
  Offset start = offset_of(s3_.pc);
  uint16_t tgt_tag = tgt_tag_of(s3_.pc);
  for (unsigned slot = 0; slot < NumSlots; ++slot) {
    BtbSlot entry = way.slot[slot];
    if (entry.offset < start) entry.valid = false;
    rsp_.slot[slot] = entry;
    bool has_target = false;
    if (entry.far) {
      const TgtEntry &far = s3_.tgt[slot];
      has_target = s3_.tgt_read && far.valid && far.tag == tgt_tag;
      rsp_.target[slot] = (far.target << 1) & VaMask;
    } else {
      // A zero distance marks a CFI with no target yet, such as a return
      has_target = entry.near != 0;
      rsp_.target[slot] = near_target(s3_.pc, entry.offset, entry.near);
    }
    if (entry.valid && has_target) rsp_.target_valid |= static_cast<uint8_t>(1u << slot);
  }
}

void RefBtb::clock(const Cfg &cfg, const LookupReq &lookup, const PipeCtrl &ctrl, const UpdFwd &fwd,
                   const std::array<BtbBankReq, BtbBanks> &bank_req,
                   const std::array<TgtBankReq, TgtBanks> &tgt_bank_req, bool sweep_req) {
  evaluate_s1(cfg, lookup);

  // S2 to S3: take the buffered row when the update engine offers the set
  Stage s3_next = s2_;
  s3_next.read = s2_.read && !ctrl.kill_s2;
  if (s2_.read) {
    unsigned bank = set_of(s2_.pc) % BtbBanks;
    s3_next.line = rdata_[bank].data;
    for (const BtbFwd &entry : fwd.btb) {
      if (entry.valid && entry.set == set_of(s2_.pc)) {
        s3_next.line = entry.line;
        break;
      }
    }
  }
  if (s2_.tgt_read) {
    for (unsigned bank = 0; bank < TgtBanks; ++bank) s3_next.tgt[bank] = tgt_rdata_[bank];
  }

  // S1 to S2
  Stage s2_next;
  s2_next.read = lookup_bank_valid_ && !ctrl.kill_s1;
  s2_next.tgt_read = lookup_tgt_ && !ctrl.kill_s1;
  s2_next.pc = lookup.pc & VaMask;

  // Macro reads of this cycle, lookups first
  for (unsigned bank = 0; bank < BtbBanks; ++bank) rdata_[bank].lookup = false;
  if (lookup_bank_valid_) {
    unsigned row = set_of(lookup.pc) / BtbBanks;
    rdata_[lookup_bank_].lookup = true;
    rdata_[lookup_bank_].row = static_cast<uint8_t>(row);
    rdata_[lookup_bank_].data = rows_[lookup_bank_][row];
  }
  if (lookup_tgt_) {
    unsigned row = tgt_row_of(lookup.pc);
    for (unsigned bank = 0; bank < TgtBanks; ++bank) tgt_rdata_[bank] = tgt_rows_[bank][row];
  }
  for (unsigned bank = 0; bank < BtbBanks; ++bank) {
    const BtbBankReq &req = bank_req[bank];
    if (!bank_gnt(bank, req)) continue;
    if (req.write) {
      rows_[bank][req.row] = req.wdata;
    } else {
      rdata_[bank].data = rows_[bank][req.row];
    }
  }
  for (unsigned bank = 0; bank < TgtBanks; ++bank) {
    const TgtBankReq &req = tgt_bank_req[bank];
    if (!tgt_bank_gnt(bank, req)) continue;
    if (req.write) {
      tgt_rows_[bank][req.row % TgtRows] = req.wdata;
    } else {
      tgt_rdata_[bank] = tgt_rows_[bank][req.row % TgtRows];
    }
  }

  // Sweep one row of every macro
  if (sweep_.busy()) {
    for (unsigned bank = 0; bank < BtbBanks; ++bank) rows_[bank][sweep_.row()] = Line{};
    if (sweep_.row() < TgtRows) {
      for (unsigned bank = 0; bank < TgtBanks; ++bank) tgt_rows_[bank][sweep_.row()] = TgtEntry{};
    }
  }
  sweep_.clock(sweep_req);

  s2_ = s2_next;
  s3_ = s3_next;
}

}  // namespace sbp::ref
