// ITTAGE indirect target predictor reference

#include "ref_ittage.h"

namespace sbp::ref {

namespace {

// Bit j of the result is the XOR of value[i] for every i below length with i mod width = j
uint32_t fold(uint64_t value, unsigned length, unsigned width) {
  uint32_t result = 0;
  for (unsigned i = 0; i < length; ++i) {
    if ((value >> i) & 1) result ^= 1u << (i % width);
  }
  return result;
}

}  // namespace

RefIttage::RefIttage() { reset(); }

void RefIttage::reset() {
  for (IttBankRsp &rdata : rdata_) rdata.lookup = false;
  s2_ = Stage{};
  s3_ = Stage{};
  sweep_.reset();
  lookup_read_ = false;
  rsp_ = IttRsp{};
  meta_ = IttMeta{};
}

uint8_t RefIttage::idx_of(Va pc, PathHist path_hist, unsigned table) {
  unsigned width = RowWidth[table];
  uint32_t idx = fold(window_of(pc), 2 * width, width) ^ fold(path_hist, IttPathLen[table], width);
  return static_cast<uint8_t>(idx);
}

uint16_t RefIttage::tag_of(Va pc, PathHist path_hist, unsigned table) {
  unsigned length = IttPathLen[table];
  uint32_t tag = (window_of(pc) >> 8) ^ fold(path_hist, length, 9) ^ (fold(path_hist, length, 8) << 1);
  return static_cast<uint16_t>(tag & ((1u << IttTagWidth) - 1));
}

bool RefIttage::bank_gnt(unsigned /*table*/, const IttBankReq &req) const {
  return req.valid && !lookup_read_ && !sweep_.busy();
}

void RefIttage::evaluate_s1(const Cfg &cfg, const LookupReq &lookup) {
  lookup_read_ = lookup.valid && lookup.en.ittage && cfg.en_ittage && !sweep_.busy();
}

void RefIttage::evaluate_s3() {
  rsp_ = IttRsp{};
  meta_ = IttMeta{};
  meta_.idx = s3_.idx;
  meta_.tag = s3_.tag;
  if (!s3_.read || sweep_.busy()) return;

  int provider = -1;
  int alternate = -1;
  for (int table = IttTables - 1; table >= 0; --table) {
    const IttEntry &entry = s3_.entry[table];
    if (!entry.valid || entry.tag != s3_.tag[table]) continue;
    meta_.hit |= static_cast<uint8_t>(1u << table);
    if (provider < 0) {
      provider = table;
    } else if (alternate < 0) {
      alternate = table;
    }
  }
  meta_.provider = static_cast<uint8_t>(provider + 1);
  meta_.alt = static_cast<uint8_t>(alternate + 1);
  if (provider < 0) return;

  const IttEntry &chosen = s3_.entry[provider];
  meta_.provider_conf = chosen.conf;
  meta_.provider_useful = chosen.useful;
  const IttEntry &source = (chosen.conf == 0 && alternate >= 0) ? s3_.entry[alternate] : chosen;
  rsp_.hit = true;
  rsp_.target = (source.target << 1) & VaMask;
}

void RefIttage::clock(const Cfg &cfg, const LookupReq &lookup, PathHist path_hist, const PipeCtrl &ctrl,
                      const UpdFwd &fwd, const std::array<IttBankReq, IttTables> &bank_req, bool sweep_req) {
  evaluate_s1(cfg, lookup);

  // S2 to S3: take the buffered entries that the update engine offers
  Stage s3_next = s2_;
  s3_next.read = s2_.read && !ctrl.kill_s2;
  if (s2_.read) {
    for (unsigned table = 0; table < IttTables; ++table) {
      s3_next.entry[table] = rdata_[table].data;
      for (const IttFwd &entry : fwd.itt[table]) {
        if (entry.valid && entry.idx == s2_.idx[table]) {
          s3_next.entry[table] = entry.entry;
          break;
        }
      }
    }
  }

  // S1 to S2
  Stage s2_next;
  s2_next.read = lookup_read_ && !ctrl.kill_s1;
  for (unsigned table = 0; table < IttTables; ++table) {
    s2_next.idx[table] = idx_of(lookup.pc, path_hist, table);
    s2_next.tag[table] = tag_of(lookup.pc, path_hist, table);
  }

  // Macro reads of this cycle, lookups first
  for (unsigned table = 0; table < IttTables; ++table) {
    IttBankRsp &rdata = rdata_[table];
    rdata.lookup = lookup_read_;
    if (lookup_read_) {
      unsigned row = s2_next.idx[table] & ((1u << RowWidth[table]) - 1);
      rdata.row = static_cast<uint8_t>(row);
      rdata.data = rows_[table][row];
    }
    const IttBankReq &req = bank_req[table];
    if (!bank_gnt(table, req)) continue;
    unsigned row = req.row & ((1u << RowWidth[table]) - 1);
    if (req.write) {
      rows_[table][row] = req.wdata;
    } else {
      rdata.data = rows_[table][row];
    }
  }

  // Sweep one row of every table
  if (sweep_.busy()) {
    for (unsigned table = 0; table < IttTables; ++table) {
      if (sweep_.row() < (1u << RowWidth[table])) rows_[table][sweep_.row()] = IttEntry{};
    }
  }
  sweep_.clock(sweep_req);

  s2_ = s2_next;
  s3_ = s3_next;
}

}  // namespace sbp::ref
