// ITTAGE indirect target predictor reference

#pragma once

#include <array>
#include <cstdint>

#include "ref_pkg.h"
#include "ref_sweep.h"

namespace sbp::ref {

// In a cycle, call evaluate_s3() for the answer of the block in S3, then
// evaluate_s1() once the S1 lookup and the path history are known. The update
// engine then sees the grants and read data through the bank calls, and
// clock() takes its requests at the rising edge. While the block is held in
// reset, call reset() in place of clock(). The sweep starts in the first cycle
// after reset.
class RefIttage {
 public:
  static constexpr std::array<unsigned, IttTables> RowWidth = {7, 7, 8};
  static constexpr unsigned MaxRows = 256;

  RefIttage();

  void reset();
  void evaluate_s3();
  void evaluate_s1(const Cfg &cfg, const LookupReq &lookup);
  void clock(const Cfg &cfg, const LookupReq &lookup, PathHist path_hist, const PipeCtrl &ctrl, const UpdFwd &fwd,
             const std::array<IttBankReq, IttTables> &bank_req, bool sweep_req);

  // S3 answer, valid after evaluate_s3()
  const IttRsp &rsp() const { return rsp_; }
  const IttMeta &meta() const { return meta_; }

  // Lookup chip enables of this cycle, valid after evaluate_s1()
  bool lookup_reads() const { return lookup_read_; }
  uint8_t perf_sram_rd() const { return lookup_read_ ? IttTables : 0; }

  // Bank ports of the update engine
  bool bank_gnt(unsigned table, const IttBankReq &req) const;
  const IttBankRsp &bank_rdata(unsigned table) const { return rdata_[table]; }
  bool sweep_busy() const { return sweep_.busy(); }

  // Index and tag functions
  static uint8_t idx_of(Va pc, PathHist path_hist, unsigned table);
  static uint16_t tag_of(Va pc, PathHist path_hist, unsigned table);

  // Macro contents
  const IttEntry &entry(unsigned table, unsigned row) const { return rows_[table][row]; }

 private:
  struct Stage {
    bool read = false;
    std::array<uint8_t, IttTables> idx{};
    std::array<uint16_t, IttTables> tag{};
    std::array<IttEntry, IttTables> entry{};
  };

  std::array<std::array<IttEntry, MaxRows>, IttTables> rows_{};
  std::array<IttBankRsp, IttTables> rdata_{};
  Stage s2_;
  Stage s3_;
  RefSweep sweep_{MaxRows};

  bool lookup_read_ = false;
  IttRsp rsp_;
  IttMeta meta_;
};

}  // namespace sbp::ref
