// Micro-BTB reference

#include "ref_ubtb.h"

namespace sbp::ref {

namespace {

constexpr unsigned TreeLevels = UbtbIdxWidth;
constexpr uint8_t AllHints = 0xF;

// Region of a taken target that an entry can hold
constexpr Va RegionMask = VaMask & ~((Va{1} << 20) - 1);

uint8_t window_tag_of(Va pc) {
  return static_cast<uint8_t>((pc >> RefUbtb::WindowTagLsb) & ((1u << RefUbtb::WindowTagBits) - 1));
}

Offset end_offset(const RefUbtb::Entry &entry) {
  if (!entry.taken) return 15;
  if (entry.cfi_rvc || entry.cfi_off == 15) return entry.cfi_off;
  return static_cast<Offset>(entry.cfi_off + 1);
}

}  // namespace

RefUbtb::RefUbtb() { reset(); }

void RefUbtb::reset() {
  for (Entry &entry : entries_) entry.valid = false;
  plru_.fill(false);
  window_hints_.fill(AllHints);
  window_tags_.fill(0);
}

uint16_t RefUbtb::tag_of(Va pc) {
  pc &= VaMask;
  uint64_t fold = (pc >> 5) ^ (pc >> 13) ^ (pc >> 21) ^ (pc >> 29) ^ (pc >> 37);
  fold = (fold & 0xFF) ^ ((pc >> 45) & 0x7);
  return static_cast<uint16_t>(fold << 4 | offset_of(pc));
}

// A window that did not write its entry reads every table
Hints RefUbtb::window_hints(Va pc) const {
  unsigned index = (pc >> WindowLsb) % WindowHintEntries;
  if (window_tags_[index] != window_tag_of(pc)) return unpack_hints(AllHints);
  return unpack_hints(window_hints_[index]);
}

int RefUbtb::match(Va pc) const {
  uint16_t tag = tag_of(pc);
  for (unsigned index = 0; index < UbtbEntries; ++index) {
    if (entries_[index].valid && entries_[index].tag == tag) return static_cast<int>(index);
  }
  return -1;
}

UbtbRsp RefUbtb::evaluate(const Cfg &cfg, Va pc) const {
  UbtbRsp rsp;
  int index = cfg.en_ubtb ? match(pc) : -1;

  // Miss: next window, not taken
  if (index < 0) {
    rsp.pred.end_off = 15;
    rsp.pred.target = next_window(pc);
    rsp.hints = window_hints(pc);
    return rsp;
  }

  // Hit: rebuild the prediction from the entry
  const Entry &entry = entries_[index];
  rsp.hit = true;
  rsp.entry = static_cast<uint8_t>(index);
  rsp.pred.end_off = end_offset(entry);
  rsp.pred.straddle = entry.straddle;
  rsp.pred.taken = entry.taken;
  rsp.pred.cfi_off = entry.cfi_off;
  rsp.pred.cfi_kind = entry.cfi_kind;
  rsp.pred.cfi_rvc = entry.cfi_rvc;
  if (entry.taken) {
    rsp.pred.target = (pc & RegionMask) | Va{entry.target_low} << 1;
  } else {
    rsp.pred.target = next_window(pc) + (entry.straddle ? 2 : 0);
  }
  rsp.pred.push.count = entry.push_count;
  if (entry.push_count > 0 && entry.taken && entry.cfi_kind == Kind::Cond) {
    rsp.pred.push.bits = static_cast<uint8_t>(1u << (entry.push_count - 1));
  }
  rsp.hints = entry.hints;
  return rsp;
}

unsigned RefUbtb::victim() const {
  unsigned node = 0;
  for (unsigned level = 0; level < TreeLevels; ++level) node = 2 * node + (plru_[node] ? 2 : 1);
  return node - (UbtbEntries - 1);
}

void RefUbtb::touch(unsigned index) {
  unsigned node = 0;
  for (unsigned level = 0; level < TreeLevels; ++level) {
    bool right = (index >> (TreeLevels - 1 - level)) & 1;
    plru_[node] = !right;
    node = 2 * node + (right ? 2 : 1);
  }
}

RefUbtb::Entry RefUbtb::trained_entry(const UbtbTrain &train) const {
  Entry entry;
  entry.valid = true;
  entry.tag = tag_of(train.start_pc);
  entry.straddle = train.pred.straddle;
  entry.taken = train.pred.taken;
  entry.cfi_off = train.pred.cfi_off;
  entry.cfi_kind = train.pred.cfi_kind;
  entry.cfi_rvc = train.pred.cfi_rvc;
  entry.target_low = static_cast<uint32_t>((train.pred.target >> 1) & 0x7FFFF);
  entry.push_count = train.pred.push.count;
  entry.hints = train.hints;
  return entry;
}

void RefUbtb::clock(const Cfg &cfg, const LookupReq &lookup, const UbtbTrain &train) {
  // Match against the entries at the start of the cycle
  int lookup_index = (lookup.valid && cfg.en_ubtb) ? match(lookup.pc) : -1;
  int train_index = (train.valid || train.drop) ? match(train.start_pc) : -1;
  unsigned free_victim = victim();

  // Touch the lookup hit first
  if (lookup_index >= 0) touch(static_cast<unsigned>(lookup_index));

  // Apply the training or the drop
  if (train.drop) {
    if (train_index >= 0) entries_[train_index].valid = false;
  } else if (train.valid) {
    bool far = train.pred.taken && (train.pred.target & RegionMask) != (train.start_pc & RegionMask);
    if (far) {
      if (train_index >= 0) entries_[train_index].valid = false;
    } else if (train_index >= 0) {
      // A rewrite keeps every hint the entry has seen
      Entry entry = trained_entry(train);
      entry.hints = unpack_hints(pack_hints(entries_[train_index].hints) | pack_hints(train.hints));
      entries_[train_index] = entry;
      touch(static_cast<unsigned>(train_index));
    } else {
      unsigned index = free_victim;
      for (unsigned candidate = 0; candidate < UbtbEntries; ++candidate) {
        if (!entries_[candidate].valid) {
          index = candidate;
          break;
        }
      }
      entries_[index] = trained_entry(train);
      touch(index);
    }
  }

  // Write the window hints and tag from an S3 BTB answer
  if (train.hint_valid) {
    unsigned index = (train.start_pc >> WindowLsb) % WindowHintEntries;
    window_hints_[index] = pack_hints(train.hints);
    window_tags_[index] = window_tag_of(train.start_pc);
  }
}

}  // namespace sbp::ref
