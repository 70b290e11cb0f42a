// Bimodal base and tagged TAGE tables reference

#include "ref_tage.h"

namespace sbp::ref {

namespace {

constexpr uint16_t IdxMask = (1u << TageIdxWidth) - 1;
constexpr uint16_t TagMask = (1u << TageTagWidth) - 1;
constexpr uint8_t WeakNotTaken = 1;

uint16_t rotate_right(uint16_t value, unsigned places, unsigned width) {
  places %= width;
  uint16_t mask = static_cast<uint16_t>((1u << width) - 1);
  value &= mask;
  if (places == 0) return value;
  return static_cast<uint16_t>(((value >> places) | (value << (width - places))) & mask);
}

TageEntry way_of(uint64_t line, unsigned way) { return unpack_tage_entry(line >> (TageEntryBits * way)); }

}  // namespace

RefTage::RefTage() { reset(); }

void RefTage::reset() {
  for (BimBankRsp &rdata : bim_rdata_) rdata.lookup = false;
  for (auto &table : tage_rdata_) {
    for (TageBankRsp &rdata : table) rdata.lookup = false;
  }
  s2_ = Stage{};
  s3_ = Stage{};
  sweep_.reset();
  lookup_bim_valid_ = false;
  lookup_tage_ = 0;
  rsp_ = TageRsp{};
  meta_ = TageMeta{};
}

uint16_t RefTage::bim_key_of(Va pc) { return static_cast<uint16_t>(window_of(pc) & ((1u << BimKeyWidth) - 1)); }

uint16_t RefTage::idx_of(Va pc, const TageFolds &folds, unsigned table) {
  Window window = window_of(pc);
  uint16_t low = static_cast<uint16_t>(window & IdxMask);
  uint16_t high = static_cast<uint16_t>((window >> 9) & IdxMask);
  return static_cast<uint16_t>((low ^ rotate_right(high, table, TageIdxWidth) ^ folds.idx[table]) & IdxMask);
}

uint16_t RefTage::tag_of(Va pc, const TageFolds &folds, unsigned table) {
  Window window = window_of(pc);
  return static_cast<uint16_t>(((window >> 9) ^ (window >> 21) ^ folds.tag[table]) & TagMask);
}

bool RefTage::tage_lookup_reads(unsigned table, unsigned bank) const {
  return ((lookup_tage_ >> table) & 1) && lookup_tage_bank_[table] == bank;
}

uint8_t RefTage::perf_sram_rd_tage() const {
  uint8_t count = 0;
  for (unsigned table = 0; table < TageTables; ++table) count += (lookup_tage_ >> table) & 1;
  return count;
}

bool RefTage::bim_bank_gnt(unsigned bank, const BimBankReq &req) const {
  return req.valid && !bim_lookup_reads(bank) && !sweep_.busy();
}

bool RefTage::tage_bank_gnt(unsigned table, unsigned bank, const TageBankReq &req) const {
  return req.valid && !tage_lookup_reads(table, bank) && !sweep_.busy();
}

void RefTage::evaluate_s1(const Cfg &cfg, const LookupReq &lookup, const TageFolds &folds) {
  bool enabled = lookup.valid && !sweep_.busy();
  lookup_bim_valid_ = enabled && lookup.en.bim;
  lookup_bim_bank_ = bim_key_of(lookup.pc) % BimBanks;
  lookup_tage_ = (enabled && cfg.en_tage) ? lookup.en.tage : 0;
  for (unsigned table = 0; table < TageTables; ++table) {
    lookup_tage_bank_[table] = idx_of(lookup.pc, folds, table) % TageBanks;
  }
}

void RefTage::evaluate_s3(const BtbRsp &btb_rsp) {
  rsp_ = TageRsp{};
  meta_ = TageMeta{};
  meta_.idx = s3_.idx;
  meta_.tag = s3_.tag;

  // Bimodal counters at the slot offsets
  std::array<uint8_t, NumSlots> bim{};
  for (unsigned slot = 0; slot < NumSlots; ++slot) {
    unsigned offset = btb_rsp.slot[slot].offset & 0xF;
    bool read = s3_.bim_read && !sweep_.busy();
    bim[slot] = read ? static_cast<uint8_t>((s3_.bim_line >> (2 * offset)) & 3) : WeakNotTaken;
    meta_.bim_ctr[slot] = bim[slot];
  }

  // Tag match in every table read for the block, way 0 first
  std::array<int, TageTables> way{};
  for (unsigned table = 0; table < TageTables; ++table) {
    way[table] = -1;
    if (!((s3_.tage_read >> table) & 1) || sweep_.busy()) continue;
    for (unsigned index = 0; index < TageWays; ++index) {
      TageEntry entry = way_of(s3_.tage_line[table], index);
      if (entry.valid && entry.tag == s3_.tag[table]) {
        way[table] = static_cast<int>(index);
        break;
      }
    }
    if (way[table] >= 0) {
      meta_.hit |= static_cast<uint8_t>(1u << table);
      if (way[table] == 1) meta_.hit_way |= static_cast<uint8_t>(1u << table);
    }
  }

  // Provider and alternate: the two longest tables that hit
  int provider = -1;
  int alternate = -1;
  for (int table = TageTables - 1; table >= 0; --table) {
    if (way[table] < 0) continue;
    if (provider < 0) {
      provider = table;
    } else if (alternate < 0) {
      alternate = table;
    }
  }

  for (unsigned slot = 0; slot < NumSlots; ++slot) {
    bool bim_taken = (bim[slot] >> 1) & 1;
    meta_.provider[slot] = static_cast<uint8_t>(provider + 1);
    meta_.alt[slot] = static_cast<uint8_t>(alternate + 1);

    bool alt_taken = bim_taken;
    if (alternate >= 0) alt_taken = (way_of(s3_.tage_line[alternate], way[alternate]).ctr[slot] >> 2) & 1;
    if (alt_taken) meta_.alt_taken |= static_cast<uint8_t>(1u << slot);

    if (provider < 0) {
      if (bim_taken) rsp_.taken |= static_cast<uint8_t>(1u << slot);
      continue;
    }

    TageEntry entry = way_of(s3_.tage_line[provider], way[provider]);
    uint8_t counter = entry.ctr[slot];
    bool fresh = entry.useful == 0 && (counter == 3 || counter == 4);
    unsigned use_alt_counter = way_of(s3_.tage_line[provider], 0).pad & 0xF;
    bool use_alt = fresh && use_alt_counter >= 8;
    meta_.provider_ctr[slot] = counter;
    meta_.provider_useful[slot] = entry.useful;
    if (fresh) meta_.provider_new |= static_cast<uint8_t>(1u << slot);
    if (use_alt) meta_.use_alt |= static_cast<uint8_t>(1u << slot);

    bool taken = use_alt ? alt_taken : ((counter >> 2) & 1);
    if (taken) rsp_.taken |= static_cast<uint8_t>(1u << slot);
    if (!use_alt || alternate >= 0) rsp_.from_tagged |= static_cast<uint8_t>(1u << slot);
  }
}

void RefTage::clock(const Cfg &cfg, const LookupReq &lookup, const TageFolds &folds, const PipeCtrl &ctrl,
                    const UpdFwd &fwd, const std::array<BimBankReq, BimBanks> &bim_bank_req,
                    const std::array<std::array<TageBankReq, TageBanks>, TageTables> &tage_bank_req, bool sweep_req) {
  evaluate_s1(cfg, lookup, folds);

  // S2 to S3: take the buffered rows that the update engine offers
  Stage s3_next = s2_;
  if (ctrl.kill_s2) {
    s3_next.bim_read = false;
    s3_next.tage_read = 0;
  }
  if (s2_.bim_read) {
    uint16_t key = bim_key_of(s2_.pc);
    s3_next.bim_line = bim_rdata_[key % BimBanks].data;
    for (const BimFwd &entry : fwd.bim) {
      if (entry.valid && entry.key == key) {
        s3_next.bim_line = entry.line;
        break;
      }
    }
  }
  for (unsigned table = 0; table < TageTables; ++table) {
    if (!((s2_.tage_read >> table) & 1)) continue;
    uint16_t idx = s2_.idx[table];
    s3_next.tage_line[table] = tage_rdata_[table][idx % TageBanks].data;
    for (const TageFwd &entry : fwd.tage[table]) {
      if (entry.valid && entry.idx == idx) {
        s3_next.tage_line[table] = entry.line;
        break;
      }
    }
  }

  // S1 to S2
  Stage s2_next;
  s2_next.pc = lookup.pc & VaMask;
  s2_next.bim_read = lookup_bim_valid_ && !ctrl.kill_s1;
  s2_next.tage_read = ctrl.kill_s1 ? 0 : lookup_tage_;
  for (unsigned table = 0; table < TageTables; ++table) {
    s2_next.idx[table] = idx_of(lookup.pc, folds, table);
    s2_next.tag[table] = tag_of(lookup.pc, folds, table);
  }

  // Macro reads of this cycle, lookups first
  for (BimBankRsp &rdata : bim_rdata_) rdata.lookup = false;
  for (auto &table : tage_rdata_) {
    for (TageBankRsp &rdata : table) rdata.lookup = false;
  }
  if (lookup_bim_valid_) {
    unsigned row = bim_key_of(lookup.pc) / BimBanks;
    BimBankRsp &rdata = bim_rdata_[lookup_bim_bank_];
    rdata.lookup = true;
    rdata.row = static_cast<uint8_t>(row);
    rdata.data = bim_rows_[lookup_bim_bank_][row];
  }
  for (unsigned table = 0; table < TageTables; ++table) {
    if (!((lookup_tage_ >> table) & 1)) continue;
    unsigned bank = lookup_tage_bank_[table];
    unsigned row = s2_next.idx[table] / TageBanks;
    TageBankRsp &rdata = tage_rdata_[table][bank];
    rdata.lookup = true;
    rdata.row = static_cast<uint8_t>(row);
    rdata.data = tage_rows_[table][bank][row];
  }
  for (unsigned bank = 0; bank < BimBanks; ++bank) {
    const BimBankReq &req = bim_bank_req[bank];
    if (!bim_bank_gnt(bank, req)) continue;
    if (req.write) {
      bim_rows_[bank][req.row] = req.wdata;
    } else {
      bim_rdata_[bank].data = bim_rows_[bank][req.row];
    }
  }
  for (unsigned table = 0; table < TageTables; ++table) {
    for (unsigned bank = 0; bank < TageBanks; ++bank) {
      const TageBankReq &req = tage_bank_req[table][bank];
      if (!tage_bank_gnt(table, bank, req)) continue;
      if (req.write) {
        tage_rows_[table][bank][req.row] = req.wdata;
      } else {
        tage_rdata_[table][bank].data = tage_rows_[table][bank][req.row];
      }
    }
  }

  // Sweep one row of every macro
  if (sweep_.busy()) {
    for (unsigned bank = 0; bank < BimBanks; ++bank) bim_rows_[bank][sweep_.row()] = BimSweepRow;
    for (auto &table : tage_rows_) {
      for (auto &bank : table) bank[sweep_.row()] = 0;
    }
  }
  sweep_.clock(sweep_req);

  s2_ = s2_next;
  s3_ = s3_next;
}

RefPresenceFilter::RefPresenceFilter() { reset(); }

void RefPresenceFilter::reset() {
  for (auto &table : ways_) {
    for (auto &set : table) set.fill(Way{});
  }
}

uint8_t RefPresenceFilter::present(Va pc, const TageFolds &folds, const UpdFwd &fwd,
                                   const TageInstall &install) const {
  uint8_t result = 0;
  for (unsigned table = 0; table < TageTables; ++table) {
    uint16_t idx = RefTage::idx_of(pc, folds, table);
    uint16_t tag = RefTage::tag_of(pc, folds, table);
    bool hit = false;

    // Filter copy of the macro
    for (const Way &way : ways_[table][idx]) hit |= way.valid && way.tag == (tag & ((1u << TagBits) - 1));

    // Rows held in the update engine's buffer, with the full tag
    for (const TageFwd &entry : fwd.tage[table]) {
      if (!entry.valid || entry.idx != idx) continue;
      for (unsigned index = 0; index < TageWays; ++index) {
        TageEntry way = way_of(entry.line, index);
        hit |= way.valid && way.tag == tag;
      }
    }

    // An install of this cycle, which S2 takes from the buffer
    hit |= install.valid && ((install.set_mask >> table) & 1);
    if (hit) result |= static_cast<uint8_t>(1u << table);
  }
  return result;
}

void RefPresenceFilter::clock(bool sweep_req,
                              const std::array<std::array<TageBankReq, TageBanks>, TageTables> &tage_bank_req,
                              const std::array<std::array<bool, TageBanks>, TageTables> &tage_bank_gnt) {
  // A sweep request clears every way, and a write of the same cycle is not copied
  if (sweep_req) {
    reset();
    return;
  }

  // Copy valid and the low tag bits of every granted write
  for (unsigned table = 0; table < TageTables; ++table) {
    for (unsigned bank = 0; bank < TageBanks; ++bank) {
      const TageBankReq &req = tage_bank_req[table][bank];
      if (!req.valid || !req.write || !tage_bank_gnt[table][bank]) continue;
      unsigned set = (static_cast<unsigned>(req.row) << 1) | bank;
      for (unsigned index = 0; index < TageWays; ++index) {
        TageEntry way = way_of(req.wdata, index);
        ways_[table][set][index].valid = way.valid;
        ways_[table][set][index].tag = static_cast<uint8_t>(way.tag & ((1u << TagBits) - 1));
      }
    }
  }
}

}  // namespace sbp::ref
