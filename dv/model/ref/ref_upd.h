// Reference update engine

#pragma once

#include <array>
#include <cstdint>

#include "ref_btb.h"
#include "ref_ittage.h"
#include "ref_pkg.h"
#include "ref_tage.h"

// Use from RefTop, once per cycle:
//
//   1. Fill UpdIn with cfg, sweep_busy (the table units' flops) and the FTQ's
//      update record (upd_valid_o, upd_record_o) of this cycle.
//   2. upd.evaluate(in, out). It reads only cfg, sweep_busy and the record, and
//      gives the bank requests, fwd, the install pulse and the drop and
//      discard pulses. out.fwd is also available from fwd() at any time before
//      clock(), because it depends on state only.
//   3. After the table units' evaluate_s1(), bank_answers(out, btb, tage,
//      ittage, in) fills in.*_gnt and in.*_rdata from their bank calls.
//   4. upd.clock(in) before, or independent of, the table units' clock. The
//      units must take fwd for their S2 compare from this cycle's out.fwd, and
//      land the granted writes and reads of out.*_bank_req in their own clock.
//
// Send out.tage_install and out.fwd to the presence filter of the tagged
// tables, and out.perf_drop and out.perf_discard to the counters (update_drop,
// update_discard). Call reset() in every cycle with reset asserted.

namespace sbp::ref {

struct UpdIn {
  Cfg cfg;
  SweepBusy sweep_busy;
  bool record_valid = false;
  UpdRecord record;

  std::array<bool, BtbBanks> btb_bank_gnt{};
  std::array<BtbBankRsp, BtbBanks> btb_bank_rdata{};
  std::array<bool, TgtBanks> tgt_bank_gnt{};
  std::array<bool, BimBanks> bim_bank_gnt{};
  std::array<BimBankRsp, BimBanks> bim_bank_rdata{};
  std::array<std::array<bool, TageBanks>, TageTables> tage_bank_gnt{};
  std::array<std::array<TageBankRsp, TageBanks>, TageTables> tage_bank_rdata{};
  std::array<bool, IttTables> itt_bank_gnt{};
  std::array<IttBankRsp, IttTables> itt_bank_rdata{};
};

struct UpdOut {
  std::array<BtbBankReq, BtbBanks> btb_bank_req{};
  std::array<TgtBankReq, TgtBanks> tgt_bank_req{};
  std::array<BimBankReq, BimBanks> bim_bank_req{};
  std::array<std::array<TageBankReq, TageBanks>, TageTables> tage_bank_req{};
  std::array<IttBankReq, IttTables> itt_bank_req{};
  UpdFwd fwd;
  TageInstall tage_install;
  bool perf_drop = false;
  bool perf_discard = false;
};

// Running totals, for test reports
struct UpdStats {
  uint64_t records = 0;
  uint64_t queued = 0;
  uint64_t drops = 0;
  uint64_t discards = 0;
  uint64_t applies = 0;
  uint64_t fills_read = 0;
  uint64_t fills_lookup = 0;
  uint64_t write_backs = 0;
  uint64_t failed_allocs = 0;
  uint64_t ageing_starts = 0;
};

constexpr unsigned AgeThreshold = 256;
constexpr unsigned UseAltWidth = 4;
constexpr unsigned TgtFifoDepth = 4;

class RefUpd {
 public:
  // Lanes: BTB, bimodal, tagged tables, ITTAGE tables
  static constexpr unsigned LaneBtb = 0;
  static constexpr unsigned LaneBim = 1;
  static constexpr unsigned LaneTage = 2;
  static constexpr unsigned LaneItt = LaneTage + TageTables;
  static constexpr unsigned NumLanes = LaneItt + IttTables;

  // Every buffered row is held as a BTB-wide line in its documented layout
  using Line = Wide<BtbLineBits>;

  RefUpd();

  void reset();
  void evaluate(const UpdIn &in, UpdOut &out) const;
  void clock(const UpdIn &in);

  UpdFwd fwd() const;
  const UpdStats &stats() const { return stats_; }
  unsigned occupancy() const { return occupancy_; }
  // Queued records, a fill or eviction in a buffer, far-target writes or ageing
  bool busy() const;
  bool ageing(unsigned table) const { return ageing_[table]; }
  unsigned age_count() const { return age_count_; }

  // Granted read requests on the BTB, bimodal, TAGE and ITTAGE banks, after bank_answers()
  static uint8_t granted_reads(const UpdOut &out, const UpdIn &in);

  // Grants and read data of the table units' bank ports, after their evaluate_s1()
  static void bank_answers(const UpdOut &out, const RefBtb &btb, const RefTage &tage, const RefIttage &ittage,
                           UpdIn &in);

 private:
  enum class RowState : uint8_t { Empty, Reading, Waiting, Valid };

  struct BufferRow {
    RowState state = RowState::Empty;
    uint16_t key = 0;
    Line line{};
    bool dirty = false;
    bool evict = false;
  };

  struct Lane {
    std::array<BufferRow, UpdWbbEntries> rows{};
    // Replacement rank of each row, 0 most recent
    std::array<uint8_t, UpdWbbEntries> rank{};
  };

  // Committed CFI as the BTB operation sees it
  struct BtbCfi {
    Offset offset = 0;
    Kind kind = Kind::None;
    bool rvc = false;
    bool has_target = false;
    Va target = 0;
  };

  struct BtbOp {
    Window window = 0;
    uint16_t set = 0;
    uint16_t tag = 0;
    bool may_alloc = false;
    uint16_t stale = 0;
    uint8_t num_cfis = 0;
    std::array<BtbCfi, NumSlots> cfi{};
    bool has_value_load = false;
    uint8_t far_row = 0;
    uint16_t far_tag = 0;
  };

  struct BimStep {
    Offset offset = 0;
    bool taken = false;
  };

  struct BimOp {
    uint16_t key = 0;
    uint8_t num_steps = 0;
    std::array<BimStep, NumSlots> step{};
  };

  // Counter or usefulness step on the hit way
  struct TageStep {
    bool useful = false;
    uint8_t slot = 0;
    bool up = false;
  };

  struct TageOp {
    uint16_t idx = 0;
    uint16_t tag = 0;
    uint8_t way = 0;
    uint8_t num_steps = 0;
    std::array<TageStep, 2 * NumSlots> step{};
    bool use_alt = false;
    bool use_alt_up = false;
    bool alloc = false;
    std::array<uint8_t, NumSlots> alloc_ctr{};
    bool ageing = false;
  };

  struct IttOp {
    uint8_t row = 0;
    uint16_t tag = 0;
    bool alloc = false;
    uint64_t target = 0;
  };

  struct Slot {
    uint16_t pending = 0;
    BtbOp btb;
    BimOp bim;
    std::array<TageOp, TageTables> tage{};
    std::array<IttOp, IttTables> itt{};
  };

  struct Decoded {
    uint16_t work = 0;
    bool discard = false;
    Slot slot;
  };

  struct FarWrite {
    uint8_t bank = 0;
    uint8_t row = 0;
    TgtEntry entry;
  };

  struct FarQueue {
    std::array<FarWrite, TgtFifoDepth> entry{};
    uint8_t head = 0;
    uint8_t count = 0;
  };

  // What each lane does in this cycle, from the state at its start
  struct LanePlan {
    bool sweeping = false;
    int current = -1;  // queue slot, or -1
    bool ageing = false;
    int next = -1;
    int apply_row = -1;
    int fill_row = -1;
    uint16_t fill_key = 0;
    int mark_row = -1;
    std::array<int, BtbBanks> request_row{};  // per bank, -1 for none
  };

  struct Plan {
    std::array<LanePlan, NumLanes> lane{};
    uint8_t install = 0;
  };

  Decoded decode(const UpdIn &in) const;
  Plan plan(const UpdIn &in) const;
  void plan_lane(unsigned lane, const UpdIn &in, LanePlan &lane_plan) const;
  uint16_t op_key(unsigned lane, int slot) const;
  bool sweeping(unsigned lane, const SweepBusy &busy) const;
  unsigned bank_bits(unsigned lane) const;

  bool apply_btb(const BtbOp &op, Line &line, std::array<FarWrite, NumSlots> &far, uint8_t &num_far) const;
  void apply_bim(const BimOp &op, Line &line) const;
  // Returns 1 for an allocation that counts, -1 for a failed one, 0 otherwise
  int apply_tage(const TageOp &op, Line &line) const;
  void apply_itt(const IttOp &op, Line &line) const;

  std::array<Lane, NumLanes> lanes_{};
  std::array<Slot, UpdQueueDepth> queue_{};
  unsigned head_ = 0;
  unsigned occupancy_ = 0;

  std::array<FarQueue, TgtBanks> far_{};

  unsigned age_count_ = 0;
  std::array<bool, TageTables> ageing_{};
  std::array<uint16_t, TageTables> age_set_{};

  UpdStats stats_;
};

}  // namespace sbp::ref
