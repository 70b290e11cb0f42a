// Main BTB and far-target table reference

#pragma once

#include <array>
#include <cstdint>

#include "ref_pkg.h"
#include "ref_sweep.h"

namespace sbp::ref {

// In a cycle, call evaluate_s3() for the answer of the block in S3, then
// evaluate_s1() once the S1 lookup is known. The update engine then sees the
// grants and read data through the bank calls, and clock() takes its requests
// at the rising edge. While the block is held in reset, call reset() in place
// of clock(). The sweep starts in the first cycle after reset.
class RefBtb {
 public:
  using Line = Wide<BtbLineBits>;

  RefBtb();

  void reset();
  void evaluate_s3();
  void evaluate_s1(const Cfg &cfg, const LookupReq &lookup);
  void clock(const Cfg &cfg, const LookupReq &lookup, const PipeCtrl &ctrl, const UpdFwd &fwd,
             const std::array<BtbBankReq, BtbBanks> &bank_req, const std::array<TgtBankReq, TgtBanks> &tgt_bank_req,
             bool sweep_req);

  // S3 answer, valid after evaluate_s3()
  const BtbRsp &rsp() const { return rsp_; }
  const BtbMeta &meta() const { return meta_; }

  // Lookup chip enables of this cycle, valid after evaluate_s1()
  bool lookup_reads(unsigned bank) const { return lookup_bank_valid_ && lookup_bank_ == bank; }
  bool tgt_lookup_reads() const { return lookup_tgt_; }
  uint8_t perf_sram_rd() const;

  // Bank ports of the update engine
  bool bank_gnt(unsigned bank, const BtbBankReq &req) const;
  bool tgt_bank_gnt(unsigned bank, const TgtBankReq &req) const;
  const BtbBankRsp &bank_rdata(unsigned bank) const { return rdata_[bank]; }
  const TgtEntry &tgt_bank_rdata(unsigned bank) const { return tgt_rdata_[bank]; }
  bool sweep_busy() const { return sweep_.busy(); }

  // Index, tag and target functions
  static uint16_t set_of(Va pc);
  static uint16_t tag_of(Va pc);
  static uint8_t tgt_row_of(Va pc);
  static uint16_t tgt_tag_of(Va pc);
  static Va near_target(Va pc, Offset offset, uint16_t near);

  // Macro contents
  const Line &row(unsigned bank, unsigned row) const { return rows_[bank][row]; }
  const TgtEntry &tgt_row(unsigned bank, unsigned row) const { return tgt_rows_[bank][row]; }

 private:
  struct Stage {
    bool read = false;
    bool tgt_read = false;
    Va pc = 0;
    Line line{};
    std::array<TgtEntry, TgtBanks> tgt{};
  };

  std::array<std::array<Line, BtbRows>, BtbBanks> rows_{};
  std::array<std::array<TgtEntry, TgtRows>, TgtBanks> tgt_rows_{};
  std::array<BtbBankRsp, BtbBanks> rdata_{};
  std::array<TgtEntry, TgtBanks> tgt_rdata_{};
  Stage s2_;
  Stage s3_;
  RefSweep sweep_{BtbRows};

  bool lookup_bank_valid_ = false;
  unsigned lookup_bank_ = 0;
  bool lookup_tgt_ = false;
  BtbRsp rsp_;
  BtbMeta meta_;
};

}  // namespace sbp::ref
