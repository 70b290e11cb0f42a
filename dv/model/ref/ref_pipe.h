// Prediction pipeline

#pragma once

#include <cstdint>

#include "ref_pkg.h"

namespace sbp::ref {

struct PipeIn {
  Va boot_addr = 0;
  Cfg cfg;
  UbtbRsp ubtb_rsp;
  uint8_t tage_present = 0;
  BtbRsp btb_rsp;
  BtbMeta btb_meta;
  TageRsp tage_rsp;
  TageMeta tage_meta;
  IttRsp itt_rsp;
  IttMeta itt_meta;
  bool ras_top_valid = false;
  Va ras_top = 0;
  RasCkpt ras_ckpt;
  HistCkpt hist_ckpt;
  bool redirect_valid = false;
  Redirect redirect;
  bool ftq_alloc_ready = false;
  FtqIdx ftq_tail = 0;
};

struct PipeOut {
  LookupReq lookup;
  PipeCtrl ctrl;
  bool ftq_alloc_valid = false;
  FtqAlloc ftq_alloc;
  bool ftq_s3_valid = false;
  bool ftq_s3_override = false;
  FtqS3Write ftq_s3_write;
  UbtbTrain ubtb_train;
  bool hist_s1_push_valid = false;
  HistPush hist_s1_push;
  PathPush hist_s1_target;
  bool hist_override = false;
  HistPush hist_override_push;
  PathPush hist_override_target;
  bool ras_s3_push = false;
  bool ras_s3_pop = false;
  Va ras_s3_push_addr = 0;
  VpStage vp_s3_block;
  bool stall = false;
  bool perf_lookup = false;
  bool perf_override = false;
  Va next_pc = 0;
};

class RefPipe {
 public:
  RefPipe() { reset(); }

  void reset();

  // S1 PC before the micro-BTB answer
  Va s1_pc(Va boot_addr) const { return boot_ ? boot_addr & VaMask : pc_; }

  PipeOut evaluate(const PipeIn &in) const;
  void clock(const PipeIn &in, const PipeOut &out);

 private:
  struct Stage {
    bool valid = false;
    FtqIdx idx = 0;
    Va pc = 0;
    BlockPred pred;
    bool ubtb_hit = false;
    uint8_t ubtb_entry = 0;
  };

  struct Final {
    BlockPred pred;
    std::array<SlotPred, NumSlots> slot{};
  };

  static LookupEn read_enables(const Cfg &cfg, const UbtbRsp &rsp, uint8_t tage_present);
  static Final final_prediction(const Stage &stage, const PipeIn &in);
  static bool differs(const BlockPred &final_pred, const BlockPred &s1_pred);
  static bool younger(FtqIdx idx, FtqIdx redirected, FtqIdx tail);

  bool boot_ = true;
  Va pc_ = 0;
  Stage s2_;
  Stage s3_;
  bool s4_valid_ = false;
  FtqIdx s4_idx_ = 0;
  bool s5_valid_ = false;
  FtqIdx s5_idx_ = 0;
};

}  // namespace sbp::ref
