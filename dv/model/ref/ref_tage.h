// Bimodal base and tagged TAGE tables reference

#pragma once

#include <array>
#include <cstdint>

#include "ref_pkg.h"
#include "ref_sweep.h"

namespace sbp::ref {

// In a cycle, call evaluate_s3() with the BTB answer of the block in S3, then
// evaluate_s1() once the S1 lookup and its folds are known. The update engine
// then sees the grants and read data through the bank calls, and clock() takes
// its requests at the rising edge. While the block is held in reset, call
// reset() in place of clock(). The sweep starts in the first cycle after reset.
class RefTage {
 public:
  static constexpr uint32_t BimSweepRow = 0x55555555u;

  RefTage();

  void reset();
  void evaluate_s3(const BtbRsp &btb_rsp);
  void evaluate_s1(const Cfg &cfg, const LookupReq &lookup, const TageFolds &folds);
  void clock(const Cfg &cfg, const LookupReq &lookup, const TageFolds &folds, const PipeCtrl &ctrl,
             const UpdFwd &fwd, const std::array<BimBankReq, BimBanks> &bim_bank_req,
             const std::array<std::array<TageBankReq, TageBanks>, TageTables> &tage_bank_req, bool sweep_req);

  // S3 answer, valid after evaluate_s3()
  const TageRsp &rsp() const { return rsp_; }
  const TageMeta &meta() const { return meta_; }

  // Lookup chip enables of this cycle, valid after evaluate_s1()
  bool bim_lookup_reads(unsigned bank) const { return lookup_bim_valid_ && lookup_bim_bank_ == bank; }
  bool tage_lookup_reads(unsigned table, unsigned bank) const;
  uint8_t perf_sram_rd_bim() const { return lookup_bim_valid_ ? 1 : 0; }
  uint8_t perf_sram_rd_tage() const;

  // Bank ports of the update engine
  bool bim_bank_gnt(unsigned bank, const BimBankReq &req) const;
  bool tage_bank_gnt(unsigned table, unsigned bank, const TageBankReq &req) const;
  const BimBankRsp &bim_bank_rdata(unsigned bank) const { return bim_rdata_[bank]; }
  const TageBankRsp &tage_bank_rdata(unsigned table, unsigned bank) const { return tage_rdata_[table][bank]; }
  bool bim_sweep_busy() const { return sweep_.busy(); }
  bool tage_sweep_busy() const { return sweep_.busy(); }

  // Index and tag functions
  static uint16_t bim_key_of(Va pc);
  static uint16_t idx_of(Va pc, const TageFolds &folds, unsigned table);
  static uint16_t tag_of(Va pc, const TageFolds &folds, unsigned table);

  // Macro contents
  uint32_t bim_row(unsigned bank, unsigned row) const { return bim_rows_[bank][row]; }
  uint64_t tage_row(unsigned table, unsigned bank, unsigned row) const { return tage_rows_[table][bank][row]; }

 private:
  struct Stage {
    Va pc = 0;
    bool bim_read = false;
    uint32_t bim_line = 0;
    uint8_t tage_read = 0;
    std::array<uint16_t, TageTables> idx{};
    std::array<uint16_t, TageTables> tag{};
    std::array<uint64_t, TageTables> tage_line{};
  };

  std::array<std::array<uint32_t, BimRows>, BimBanks> bim_rows_{};
  std::array<std::array<std::array<uint64_t, TageRows>, TageBanks>, TageTables> tage_rows_{};
  std::array<BimBankRsp, BimBanks> bim_rdata_{};
  std::array<std::array<TageBankRsp, TageBanks>, TageTables> tage_rdata_{};
  Stage s2_;
  Stage s3_;
  RefSweep sweep_{TageRows};

  bool lookup_bim_valid_ = false;
  unsigned lookup_bim_bank_ = 0;
  uint8_t lookup_tage_ = 0;
  std::array<unsigned, TageTables> lookup_tage_bank_{};
  TageRsp rsp_;
  TageMeta meta_;
};

// Presence filter of the tagged tables (sbp_pwr_filter). Call present() in
// S1 with the lookup PC, the folds, the update engine's fwd and install pulse of
// the cycle, and AND it into the read enables of the tagged tables when gating is
// on. Call clock() at the edge with the sweep request and the update engine's
// tagged-table requests and grants of the cycle, and reset() while in reset.
class RefPresenceFilter {
 public:
  static constexpr unsigned TagBits = 1;

  RefPresenceFilter();

  void reset();
  uint8_t present(Va pc, const TageFolds &folds, const UpdFwd &fwd, const TageInstall &install) const;
  void clock(bool sweep_req, const std::array<std::array<TageBankReq, TageBanks>, TageTables> &tage_bank_req,
             const std::array<std::array<bool, TageBanks>, TageTables> &tage_bank_gnt);

 private:
  struct Way {
    bool valid = false;
    uint8_t tag = 0;
  };

  std::array<std::array<std::array<Way, TageWays>, TageSets>, TageTables> ways_{};
};

}  // namespace sbp::ref
