// Micro-BTB reference

#pragma once

#include <array>
#include <cstdint>

#include "ref_pkg.h"

namespace sbp::ref {

// In a cycle, call evaluate() with the S1 PC, then clock() at the rising edge.
// While the block is held in reset, call reset() in place of clock(). The unit
// has no tagged-table mask, so tage_mask of the answer and the training is not
// used.
class RefUbtb {
 public:
  struct Entry {
    bool valid = false;
    uint16_t tag = 0;
    bool straddle = false;
    bool taken = false;
    Offset cfi_off = 0;
    Kind cfi_kind = Kind::None;
    bool cfi_rvc = false;
    uint32_t target_low = 0;
    uint8_t push_count = 0;
    Hints hints;
  };

  static constexpr unsigned WindowHintEntries = 1024;
  static constexpr unsigned WindowTagLsb = 15;
  static constexpr unsigned WindowTagBits = 4;

  RefUbtb();

  void reset();
  UbtbRsp evaluate(const Cfg &cfg, Va pc) const;
  void clock(const Cfg &cfg, const LookupReq &lookup, const UbtbTrain &train);

  static uint16_t tag_of(Va pc);
  const Entry &entry(unsigned index) const { return entries_[index]; }
  Hints window_hints(Va pc) const;

 private:
  int match(Va pc) const;
  unsigned victim() const;
  void touch(unsigned index);
  Entry trained_entry(const UbtbTrain &train) const;

  std::array<Entry, UbtbEntries> entries_{};
  std::array<bool, UbtbEntries - 1> plru_{};
  std::array<uint8_t, WindowHintEntries> window_hints_{};
  std::array<uint8_t, WindowHintEntries> window_tags_{};
};

}  // namespace sbp::ref
