// Reference update engine

#include "ref_upd.h"

namespace sbp::ref {

namespace {

uint8_t saturate_step(uint8_t value, bool up, uint8_t max) {
  if (up) return value < max ? value + 1 : max;
  return value > 0 ? value - 1 : 0;
}

// Pseudo-LRU of a BTB set, held in pad of way 0
unsigned plru_victim(uint8_t plru) {
  if ((plru & 1) == 0) return (plru & 2) ? 1 : 0;
  return (plru & 4) ? 3 : 2;
}

uint8_t plru_touch(uint8_t plru, unsigned way) {
  if (way < 2) {
    plru = static_cast<uint8_t>((plru & ~3u) | 1u);
    if (way == 0) plru |= 2;
  } else {
    plru = static_cast<uint8_t>(plru & ~5u);
    if (way == 2) plru |= 4;
  }
  return plru;
}

// Halfword distance from a branch to its target, when it fits in near
bool near_distance(Va branch, Va target, uint16_t &near) {
  uint64_t diff = (target - branch) & VaMask;
  int64_t bytes = static_cast<int64_t>(diff << 16) >> 16;
  int64_t halfwords = bytes >> 1;
  if (halfwords < -(1 << (BtbNearWidth - 1)) || halfwords >= (1 << (BtbNearWidth - 1))) return false;
  near = static_cast<uint16_t>(halfwords & ((1 << BtbNearWidth) - 1));
  return true;
}

}  // namespace

// State

RefUpd::RefUpd() { reset(); }

void RefUpd::reset() {
  for (Lane &lane : lanes_) {
    lane = Lane{};
    for (unsigned row = 0; row < UpdWbbEntries; ++row) lane.rank[row] = static_cast<uint8_t>(row);
  }
  queue_ = {};
  head_ = 0;
  occupancy_ = 0;
  far_ = {};
  age_count_ = 0;
  ageing_ = {};
  age_set_ = {};
}

unsigned RefUpd::bank_bits(unsigned lane) const {
  if (lane == LaneBtb || lane == LaneBim) return 2;
  if (lane < LaneItt) return 1;
  return 0;
}

bool RefUpd::sweeping(unsigned lane, const SweepBusy &busy) const {
  if (lane == LaneBtb) return busy.btb;
  if (lane == LaneBim) return busy.bim;
  if (lane < LaneItt) return busy.tage;
  return busy.ittage;
}

uint16_t RefUpd::op_key(unsigned lane, int slot) const {
  const Slot &entry = queue_[slot];
  if (lane == LaneBtb) return entry.btb.set;
  if (lane == LaneBim) return entry.bim.key;
  if (lane < LaneItt) return entry.tage[lane - LaneTage].idx;
  return entry.itt[lane - LaneItt].row;
}

// Record intake

RefUpd::Decoded RefUpd::decode(const UpdIn &in) const {
  Decoded decoded;
  if (!in.record_valid) return decoded;
  const UpdRecord &record = in.record;
  const TageMeta &tage = record.meta.tage;
  const IttMeta &itt = record.meta.itt;
  Slot &slot = decoded.slot;
  uint16_t ops = 0;

  // Committed CFIs and their metadata slots
  std::array<bool, NumSlots> committed{};
  std::array<int, NumSlots> meta_slot{-1, -1};
  for (unsigned i = 0; i < NumSlots; ++i) {
    const SlotPred &cfi = record.slot[i];
    committed[i] = cfi.valid && cfi.kind != Kind::None;
    if (!committed[i] || cfi.kind != Kind::Cond || !record.meta_valid) continue;
    for (unsigned j = 0; j < NumSlots; ++j) {
      const SlotPred &pred = record.pred_slot[j];
      if (pred.valid && pred.kind == Kind::Cond && pred.offset == cfi.offset) {
        meta_slot[i] = static_cast<int>(j);
        break;
      }
    }
  }
  bool any_cfi = committed[0] || committed[1];

  // BTB: stale slots and the silent check
  uint16_t stale = 0;
  if (record.btb_hit) {
    for (const SlotPred &pred : record.pred_slot) {
      if (!pred.valid) continue;
      bool named = false;
      bool passed = false;
      for (unsigned i = 0; i < NumSlots; ++i) {
        if (!committed[i]) continue;
        if (record.slot[i].offset == pred.offset) named = true;
        if (record.slot[i].taken && record.slot[i].offset < pred.offset) passed = true;
      }
      if (!named && !passed) stale |= static_cast<uint16_t>(1u << pred.offset);
    }
  }
  bool all_match = true;
  for (unsigned i = 0; i < NumSlots; ++i) {
    if (!committed[i]) continue;
    bool match = false;
    for (const SlotPred &pred : record.pred_slot) {
      match |= pred.valid && pred.offset == record.slot[i].offset && pred.kind == record.slot[i].kind &&
               pred.rvc == record.slot[i].rvc;
    }
    all_match &= match;
  }
  bool btb_silent = record.meta_valid && record.btb_hit && !record.mispredict && stale == 0 && all_match &&
                    (!record.has_value_load || record.hints.has_load);
  if (!btb_silent && (any_cfi || record.has_value_load || stale != 0)) {
    BtbOp &op = slot.btb;
    op.window = window_of(record.start_pc);
    op.set = RefBtb::set_of(record.start_pc);
    op.tag = RefBtb::tag_of(record.start_pc);
    op.may_alloc = any_cfi || record.has_value_load;
    op.stale = stale;
    op.has_value_load = record.has_value_load;
    op.far_row = RefBtb::tgt_row_of(record.start_pc);
    op.far_tag = RefBtb::tgt_tag_of(record.start_pc);
    for (unsigned i = 0; i < NumSlots; ++i) {
      if (!committed[i]) continue;
      BtbCfi &cfi = op.cfi[op.num_cfis++];
      cfi.offset = record.slot[i].offset;
      cfi.kind = record.slot[i].kind;
      cfi.rvc = record.slot[i].rvc;
      cfi.has_target = record.slot[i].taken && record.slot[i].kind != Kind::Ret;
      cfi.target = record.target[i] & VaMask;
    }
    ops |= 1u << LaneBtb;
  }

  // Bimodal base
  {
    BimOp &op = slot.bim;
    bool silent = true;
    for (unsigned i = 0; i < NumSlots; ++i) {
      if (!committed[i] || record.slot[i].kind != Kind::Cond) continue;
      bool taken = record.slot[i].taken;
      op.step[op.num_steps++] = {record.slot[i].offset, taken};
      if (meta_slot[i] < 0) {
        silent = false;
      } else {
        uint8_t counter = tage.bim_ctr[meta_slot[i]];
        if (counter != (taken ? 3 : 0)) silent = false;
      }
    }
    if (op.num_steps > 0 && !silent) {
      op.key = RefTage::bim_key_of(record.start_pc);
      ops |= 1u << LaneBim;
    }
  }

  // Tagged tables
  {
    uint16_t tables = 0;
    bool use_alt_done = false;
    bool alloc_done = false;
    std::array<uint8_t, NumSlots> alloc_ctr{3, 3};
    auto add_step = [&](unsigned table, bool useful, unsigned j, bool up) {
      TageOp &op = slot.tage[table];
      op.step[op.num_steps++] = {useful, static_cast<uint8_t>(j), up};
      tables |= 1u << table;
    };
    for (unsigned i = 0; i < NumSlots; ++i) {
      if (meta_slot[i] < 0) continue;
      unsigned j = static_cast<unsigned>(meta_slot[i]);
      bool taken = record.slot[i].taken;
      if (taken) alloc_ctr[j] = 4;
      unsigned provider = tage.provider[j];
      unsigned alt = tage.alt[j];
      bool provider_dir = tage.provider_ctr[j] >= 4;
      bool alt_taken = (tage.alt_taken >> j) & 1;
      bool provider_new = (tage.provider_new >> j) & 1;
      bool pred;
      if ((tage.use_alt >> j) & 1) {
        pred = alt_taken;
      } else if (provider != 0) {
        pred = provider_dir;
      } else {
        pred = (tage.bim_ctr[j] >> 1) & 1;
      }

      if (provider != 0) {
        unsigned table = provider - 1;
        uint8_t counter = tage.provider_ctr[j];
        if (!(taken && counter == 7) && !(!taken && counter == 0)) add_step(table, false, j, taken);
        if (provider_new && alt != 0) add_step(alt - 1, false, j, taken);
        if (provider_dir != alt_taken) {
          bool right = provider_dir == taken;
          uint8_t useful = tage.provider_useful[j];
          if (!(right && useful == 3) && !(!right && useful == 0)) add_step(table, true, j, right);
          if (provider_new && !use_alt_done) {
            use_alt_done = true;
            slot.tage[table].use_alt = true;
            slot.tage[table].use_alt_up = alt_taken == taken;
            tables |= 1u << table;
          }
        }
      }

      if (pred != taken && !alloc_done) {
        alloc_done = true;
        unsigned count = 0;
        for (unsigned table = provider; table < TageTables && count < 2; ++table) {
          if ((tage.hit >> table) & 1) continue;
          slot.tage[table].alloc = true;
          tables |= 1u << table;
          ++count;
        }
      }
    }
    for (unsigned table = 0; table < TageTables; ++table) {
      TageOp &op = slot.tage[table];
      op.idx = tage.idx[table] & (TageSets - 1);
      op.tag = tage.tag[table] & ((1u << TageTagWidth) - 1);
      op.way = (tage.hit_way >> table) & 1;
      op.alloc_ctr = alloc_ctr;
    }
    ops |= static_cast<uint16_t>(tables << LaneTage);
  }

  // ITTAGE tables
  for (unsigned i = 0; i < NumSlots; ++i) {
    const SlotPred &cfi = record.slot[i];
    if (!committed[i] || !cfi.taken || !is_indirect(cfi.kind) || !record.meta_valid) continue;
    unsigned provider = itt.provider;
    uint64_t target = (record.target[i] & VaMask) >> 1;
    auto row_of = [&](unsigned table) {
      return static_cast<uint8_t>(itt.idx[table] & (table < 2 ? 0x7F : 0xFF));
    };
    if (provider != 0 && !(itt.provider_conf == 3 && itt.provider_useful && !record.mispredict)) {
      unsigned table = provider - 1;
      slot.itt[table] = {row_of(table), itt.tag[table], false, target};
      ops |= 1u << (LaneItt + table);
    }
    if (record.mispredict && provider < IttTables) {
      slot.itt[provider] = {row_of(provider), itt.tag[provider], true, target};
      ops |= 1u << (LaneItt + provider);
    }
    break;
  }

  // Discards
  uint16_t discard = 0;
  if (!in.cfg.en_btb || in.sweep_busy.btb) discard |= 1u << LaneBtb;
  if (in.sweep_busy.bim) discard |= 1u << LaneBim;
  if (!in.cfg.en_tage || in.sweep_busy.tage) discard |= ((1u << TageTables) - 1) << LaneTage;
  if (!in.cfg.en_ittage || in.sweep_busy.ittage) discard |= ((1u << IttTables) - 1) << LaneItt;
  decoded.discard = (ops & discard) != 0;
  decoded.work = ops & ~discard;
  slot.pending = decoded.work;
  return decoded;
}

// Per-cycle choices

void RefUpd::plan_lane(unsigned lane, const UpdIn &in, LanePlan &lane_plan) const {
  lane_plan.request_row.fill(-1);
  lane_plan.sweeping = sweeping(lane, in.sweep_busy);
  if (lane_plan.sweeping) return;
  const Lane &state = lanes_[lane];

  // Current and next operation
  for (unsigned k = 0; k < occupancy_; ++k) {
    unsigned slot = (head_ + k) % UpdQueueDepth;
    if (!((queue_[slot].pending >> lane) & 1)) continue;
    if (lane_plan.current < 0) {
      lane_plan.current = static_cast<int>(slot);
    } else {
      lane_plan.next = static_cast<int>(slot);
      break;
    }
  }
  bool has_current = lane_plan.current >= 0;
  uint16_t current_key = has_current ? op_key(lane, lane_plan.current) : 0;
  if (!has_current && lane >= LaneTage && lane < LaneItt && ageing_[lane - LaneTage]) {
    lane_plan.ageing = true;
    has_current = true;
    current_key = age_set_[lane - LaneTage];
  }

  auto holds = [&](uint16_t key) {
    for (const BufferRow &row : state.rows) {
      if (row.state != RowState::Empty && row.key == key) return true;
    }
    return false;
  };
  unsigned in_flight = 0;
  bool marked = false;
  for (const BufferRow &row : state.rows) {
    if (row.state == RowState::Reading || row.state == RowState::Waiting) ++in_flight;
    marked |= row.evict;
  }

  if (has_current) {
    // Apply candidate, ready or not
    for (unsigned row = 0; row < UpdWbbEntries; ++row) {
      if (state.rows[row].state == RowState::Valid && state.rows[row].key == current_key) {
        lane_plan.apply_row = static_cast<int>(row);
      }
    }

    // Miss of the current key, else look ahead to the next
    bool fill = false;
    if (!holds(current_key) && in_flight < 2) {
      fill = true;
      lane_plan.fill_key = current_key;
    } else if (lane_plan.next >= 0) {
      uint16_t next_key = op_key(lane, lane_plan.next);
      if (next_key != current_key && !holds(next_key) && in_flight < 2) {
        fill = true;
        lane_plan.fill_key = next_key;
      }
    }

    // Row choice
    if (fill) {
      int empty = -1;
      for (unsigned row = 0; row < UpdWbbEntries && empty < 0; ++row) {
        if (state.rows[row].state == RowState::Empty) empty = static_cast<int>(row);
      }
      if (empty >= 0) {
        lane_plan.fill_row = empty;
      } else {
        int candidate = -1;
        for (unsigned row = 0; row < UpdWbbEntries; ++row) {
          const BufferRow &entry = state.rows[row];
          if (entry.state != RowState::Valid || entry.key == current_key) continue;
          if (candidate < 0 || state.rank[row] > state.rank[candidate]) candidate = static_cast<int>(row);
        }
        if (candidate >= 0) {
          if (!state.rows[candidate].dirty) {
            lane_plan.fill_row = candidate;
          } else if (!marked) {
            lane_plan.mark_row = candidate;
          }
        }
      }
    }
  }

  // Bank requests: eviction first, then the lowest reading row
  unsigned bank_mask = (1u << bank_bits(lane)) - 1;
  for (unsigned row = 0; row < UpdWbbEntries; ++row) {
    const BufferRow &entry = state.rows[row];
    unsigned bank = entry.key & bank_mask;
    if (entry.evict) lane_plan.request_row[bank] = static_cast<int>(row);
  }
  for (unsigned row = 0; row < UpdWbbEntries; ++row) {
    const BufferRow &entry = state.rows[row];
    unsigned bank = entry.key & bank_mask;
    if (entry.state == RowState::Reading && lane_plan.request_row[bank] < 0) {
      lane_plan.request_row[bank] = static_cast<int>(row);
    }
  }
}

RefUpd::Plan RefUpd::plan(const UpdIn &in) const {
  Plan result;
  for (unsigned lane = 0; lane < NumLanes; ++lane) plan_lane(lane, in, result.lane[lane]);

  // BTB waits for room in both far-target queues
  LanePlan &btb = result.lane[LaneBtb];
  for (const FarQueue &queue : far_) {
    if (queue.count >= TgtFifoDepth) btb.apply_row = -1;
  }

  // Collect the tables whose allocation applies and counts in this cycle
  for (unsigned table = 0; table < TageTables; ++table) {
    const LanePlan &lane = result.lane[LaneTage + table];
    if (lane.apply_row < 0 || lane.ageing) continue;
    const TageOp &op = queue_[lane.current].tage[table];
    if (!op.alloc) continue;
    Line line = lanes_[LaneTage + table].rows[lane.apply_row].line;
    if (apply_tage(op, line) > 0) result.install |= static_cast<uint8_t>(1u << table);
  }
  return result;
}

// Read-modify-write of one row

bool RefUpd::apply_btb(const BtbOp &op, Line &line, std::array<FarWrite, NumSlots> &far, uint8_t &num_far) const {
  num_far = 0;
  std::array<BtbWay, BtbWays> ways;
  for (unsigned w = 0; w < BtbWays; ++w) ways[w] = unpack_btb_way(line[w]);

  // Hit way, else allocation
  int way = -1;
  for (unsigned w = 0; w < BtbWays && way < 0; ++w) {
    if (ways[w].valid && ways[w].tag == op.tag) way = static_cast<int>(w);
  }
  if (way < 0) {
    if (!op.may_alloc) return false;
    for (unsigned w = 0; w < BtbWays && way < 0; ++w) {
      if (!ways[w].valid) way = static_cast<int>(w);
    }
    if (way < 0) way = static_cast<int>(plru_victim(ways[0].pad));
    BtbWay fresh;
    fresh.pad = ways[way].pad;
    fresh.valid = true;
    fresh.tag = op.tag;
    ways[way] = fresh;
  }
  BtbWay &entry = ways[way];

  // Stale slots
  for (BtbSlot &slot : entry.slot) {
    if ((op.stale >> slot.offset) & 1) slot = BtbSlot{};
  }


  // Candidates: committed CFIs, then way slots that no committed CFI replaces
  struct Candidate {
    BtbSlot slot;
    bool far_write = false;
    Va target = 0;
  };
  std::array<Candidate, 2 * NumSlots> candidates{};
  unsigned count = 0;
  for (unsigned i = 0; i < op.num_cfis; ++i) {
    const BtbCfi &cfi = op.cfi[i];
    Candidate &candidate = candidates[count++];
    candidate.slot.valid = true;
    candidate.slot.offset = cfi.offset;
    candidate.slot.kind = cfi.kind;
    candidate.slot.rvc = cfi.rvc;
    if (cfi.has_target) {
      Va branch = (op.window << WindowLsb) | (Va{cfi.offset} << 1);
      uint16_t near = 0;
      if (near_distance(branch, cfi.target, near)) {
        candidate.slot.near = near;
      } else {
        candidate.slot.far = true;
        candidate.far_write = true;
        candidate.target = cfi.target;
      }
    } else {
      for (const BtbSlot &old : entry.slot) {
        if (old.valid && old.offset == cfi.offset) {
          candidate.slot.far = old.far;
          candidate.slot.near = old.near;
        }
      }
    }
  }
  for (const BtbSlot &old : entry.slot) {
    if (!old.valid) continue;
    bool replaced = false;
    for (unsigned i = 0; i < op.num_cfis; ++i) replaced |= op.cfi[i].offset == old.offset;
    if (!replaced) candidates[count++].slot = old;
  }
  if (count > NumSlots) count = NumSlots;
  if (count == NumSlots && candidates[1].slot.offset < candidates[0].slot.offset) {
    std::swap(candidates[0], candidates[1]);
  }

  // New slots and hints
  Hints hints;
  for (unsigned s = 0; s < NumSlots; ++s) {
    entry.slot[s] = s < count ? candidates[s].slot : BtbSlot{};
    const BtbSlot &slot = entry.slot[s];
    if (!slot.valid) continue;
    hints.has_cond |= slot.kind == Kind::Cond;
    hints.has_ind |= is_indirect(slot.kind);
    hints.has_far |= slot.far;
    if (candidates[s].far_write) {
      FarWrite &write = far[num_far++];
      write.bank = static_cast<uint8_t>(s);
      write.row = op.far_row;
      write.entry.valid = true;
      write.entry.tag = op.far_tag;
      write.entry.target = (candidates[s].target >> 1) & ((uint64_t{1} << (VaWidth - 1)) - 1);
    }
  }
  hints.has_load = entry.hints.has_load || op.has_value_load;
  entry.hints = hints;

  // Replacement moves away from the written way
  ways[0].pad = plru_touch(ways[0].pad, static_cast<unsigned>(way));
  for (unsigned w = 0; w < BtbWays; ++w) line[w] = pack_btb_way(ways[w]);
  return true;
}

void RefUpd::apply_bim(const BimOp &op, Line &line) const {
  uint32_t row = static_cast<uint32_t>(line[0]);
  for (unsigned i = 0; i < op.num_steps; ++i) {
    unsigned lsb = 2u * op.step[i].offset;
    uint8_t counter = static_cast<uint8_t>(bits_of(row, lsb, 2));
    counter = saturate_step(counter, op.step[i].taken, 3);
    row = (row & ~(3u << lsb)) | (uint32_t{counter} << lsb);
  }
  line[0] = row;
}

int RefUpd::apply_tage(const TageOp &op, Line &line) const {
  std::array<TageEntry, TageWays> ways;
  for (unsigned w = 0; w < TageWays; ++w) ways[w] = unpack_tage_entry(line[0] >> (32 * w));
  int result = 0;

  if (op.ageing) {
    for (TageEntry &way : ways) way.useful >>= 1;
  } else {
    // Counter and usefulness steps on the hit way, while it still holds the tag
    TageEntry &hit = ways[op.way];
    if (hit.valid && hit.tag == op.tag) {
      for (unsigned i = 0; i < op.num_steps; ++i) {
        const TageStep &step = op.step[i];
        if (step.useful) {
          hit.useful = saturate_step(hit.useful, step.up, 3);
        } else {
          hit.ctr[step.slot] = saturate_step(hit.ctr[step.slot], step.up, 7);
        }
      }
    }

    // Use-alt counter of the row
    if (op.use_alt) {
      uint8_t counter = static_cast<uint8_t>(ways[0].pad & 0xF);
      counter = saturate_step(counter, op.use_alt_up, (1u << UseAltWidth) - 1);
      ways[0].pad = static_cast<uint16_t>((ways[0].pad & ~0xFu) | counter);
    }

    // Allocation: an existing entry counts, else an invalid or useless victim
    if (op.alloc) {
      bool present = false;
      for (const TageEntry &way : ways) present |= way.valid && way.tag == op.tag;
      int victim = -1;
      for (unsigned w = 0; w < TageWays && victim < 0; ++w) {
        if (!ways[w].valid) victim = static_cast<int>(w);
      }
      for (unsigned w = 0; w < TageWays && victim < 0; ++w) {
        if (ways[w].useful == 0) victim = static_cast<int>(w);
      }
      if (present) {
        result = 1;
      } else if (victim >= 0) {
        TageEntry &entry = ways[victim];
        entry.valid = true;
        entry.tag = op.tag;
        entry.useful = 0;
        entry.ctr = op.alloc_ctr;
        result = 1;
      } else {
        for (TageEntry &way : ways) way.useful = saturate_step(way.useful, false, 3);
        result = -1;
      }
    }
  }

  line[0] = uint64_t{pack_tage_entry(ways[0])} | uint64_t{pack_tage_entry(ways[1])} << 32;
  return result;
}

void RefUpd::apply_itt(const IttOp &op, Line &line) const {
  IttEntry entry = unpack_itt_entry(line[0]);
  if (!op.alloc) {
    if (entry.valid && entry.tag == op.tag) {
      if (entry.target == op.target) {
        entry.conf = saturate_step(entry.conf, true, 3);
        entry.useful = true;
      } else if (entry.conf == 0) {
        entry.target = op.target;
      } else {
        entry.conf = saturate_step(entry.conf, false, 3);
      }
    }
  } else if (!entry.valid || !entry.useful || entry.tag == op.tag) {
    entry = IttEntry{};
    entry.valid = true;
    entry.tag = op.tag;
    entry.target = op.target;
  } else {
    entry.useful = false;
  }
  line[0] = pack_itt_entry(entry);
}

// Outputs

bool RefUpd::busy() const {
  bool pending = occupancy_ > 0;
  for (const FarQueue &queue : far_) pending |= queue.count > 0;
  for (bool table_ageing : ageing_) pending |= table_ageing;
  for (const Lane &lane : lanes_) {
    for (const BufferRow &row : lane.rows) {
      pending |= row.state == RowState::Reading || row.state == RowState::Waiting || row.evict;
    }
  }
  return pending;
}

UpdFwd RefUpd::fwd() const {
  UpdFwd out;
  for (unsigned lane = 0; lane < NumLanes; ++lane) {
    for (unsigned row = 0; row < UpdWbbEntries; ++row) {
      const BufferRow &entry = lanes_[lane].rows[row];
      if (entry.state != RowState::Valid) continue;
      if (lane == LaneBtb) {
        out.btb[row] = {true, entry.key, entry.line};
      } else if (lane == LaneBim) {
        out.bim[row] = {true, entry.key, static_cast<uint32_t>(entry.line[0])};
      } else if (lane < LaneItt) {
        out.tage[lane - LaneTage][row] = {true, entry.key, entry.line[0]};
      } else {
        out.itt[lane - LaneItt][row] = {true, static_cast<uint8_t>(entry.key), unpack_itt_entry(entry.line[0])};
      }
    }
  }
  return out;
}

void RefUpd::evaluate(const UpdIn &in, UpdOut &out) const {
  out = UpdOut{};
  Plan choice = plan(in);

  // Bank requests of the lanes
  for (unsigned lane = 0; lane < NumLanes; ++lane) {
    const LanePlan &lane_plan = choice.lane[lane];
    for (unsigned bank = 0; bank < (1u << bank_bits(lane)); ++bank) {
      int row = lane_plan.request_row[bank];
      if (row < 0) continue;
      const BufferRow &entry = lanes_[lane].rows[row];
      bool write = entry.evict;
      uint8_t macro_row = static_cast<uint8_t>(entry.key >> bank_bits(lane));
      if (lane == LaneBtb) {
        out.btb_bank_req[bank] = {true, write, macro_row, write ? entry.line : Line{}};
      } else if (lane == LaneBim) {
        out.bim_bank_req[bank] = {true, write, macro_row, write ? static_cast<uint32_t>(entry.line[0]) : 0u};
      } else if (lane < LaneItt) {
        out.tage_bank_req[lane - LaneTage][bank] = {true, write, macro_row, write ? entry.line[0] : 0};
      } else {
        out.itt_bank_req[lane - LaneItt] = {true, write, macro_row,
                                            write ? unpack_itt_entry(entry.line[0]) : IttEntry{}};
      }
    }
  }

  // Far-target queues
  for (unsigned bank = 0; bank < TgtBanks; ++bank) {
    const FarQueue &queue = far_[bank];
    if (queue.count == 0 || in.sweep_busy.btb) continue;
    const FarWrite &write = queue.entry[queue.head];
    out.tgt_bank_req[bank] = {true, true, write.row, write.entry};
  }

  out.fwd = fwd();
  out.tage_install = {choice.install != 0, choice.install};

  // Intake pulses
  Decoded decoded = decode(in);
  out.perf_drop = decoded.work != 0 && occupancy_ == UpdQueueDepth;
  out.perf_discard = decoded.discard && !out.perf_drop;
}

void RefUpd::clock(const UpdIn &in) {
  Plan choice = plan(in);
  Decoded decoded = decode(in);
  std::array<FarWrite, NumSlots> far_writes{};
  uint8_t num_far = 0;
  unsigned failed = 0;
  std::array<bool, TageTables> aged{};
  const std::array<Slot, UpdQueueDepth> queue = queue_;

  for (unsigned lane = 0; lane < NumLanes; ++lane) {
    const LanePlan &lane_plan = choice.lane[lane];
    Lane &state = lanes_[lane];
    const Lane before = state;

    // A sweep empties the buffer
    if (lane_plan.sweeping) {
      for (BufferRow &row : state.rows) row = BufferRow{};
      continue;
    }

    // Apply
    bool changed = false;
    if (lane_plan.apply_row >= 0) {
      BufferRow &row = state.rows[lane_plan.apply_row];
      Line line = before.rows[lane_plan.apply_row].line;
      if (lane == LaneBtb) {
        apply_btb(queue[lane_plan.current].btb, line, far_writes, num_far);
      } else if (lane == LaneBim) {
        apply_bim(queue[lane_plan.current].bim, line);
      } else if (lane < LaneItt) {
        unsigned table = lane - LaneTage;
        TageOp op;
        if (lane_plan.ageing) {
          op.ageing = true;
          aged[table] = true;
        } else {
          op = queue[lane_plan.current].tage[table];
        }
        if (apply_tage(op, line) < 0) ++failed;
      } else {
        apply_itt(queue[lane_plan.current].itt[lane - LaneItt], line);
      }
      changed = line != row.line;
      row.line = line;
      row.dirty = row.dirty || changed;
      if (!lane_plan.ageing) queue_[lane_plan.current].pending &= static_cast<uint16_t>(~(1u << lane));
      ++stats_.applies;
    }

    // Fill and eviction mark
    if (lane_plan.fill_row >= 0) {
      BufferRow &row = state.rows[lane_plan.fill_row];
      row = BufferRow{};
      row.state = RowState::Reading;
      row.key = lane_plan.fill_key;
    }
    if (lane_plan.mark_row >= 0) state.rows[lane_plan.mark_row].evict = true;

    // Read data of each bank
    unsigned shift = bank_bits(lane);
    auto read_data = [&](unsigned bank, bool &lookup, uint8_t &macro_row, Line &data) {
      data = Line{};
      if (lane == LaneBtb) {
        const BtbBankRsp &rsp = in.btb_bank_rdata[bank];
        lookup = rsp.lookup;
        macro_row = rsp.row;
        data = rsp.data;
      } else if (lane == LaneBim) {
        const BimBankRsp &rsp = in.bim_bank_rdata[bank];
        lookup = rsp.lookup;
        macro_row = rsp.row;
        data[0] = rsp.data;
      } else if (lane < LaneItt) {
        const TageBankRsp &rsp = in.tage_bank_rdata[lane - LaneTage][bank];
        lookup = rsp.lookup;
        macro_row = rsp.row;
        data[0] = rsp.data;
      } else {
        const IttBankRsp &rsp = in.itt_bank_rdata[lane - LaneItt];
        lookup = rsp.lookup;
        macro_row = rsp.row;
        data[0] = pack_itt_entry(rsp.data);
      }
    };
    auto granted = [&](unsigned bank) {
      if (lane == LaneBtb) return in.btb_bank_gnt[bank];
      if (lane == LaneBim) return in.bim_bank_gnt[bank];
      if (lane < LaneItt) return in.tage_bank_gnt[lane - LaneTage][bank];
      return in.itt_bank_gnt[lane - LaneItt];
    };

    // Installs, lowest row first, then grants of the requests
    std::array<bool, UpdWbbEntries> installs{};
    for (unsigned row = 0; row < UpdWbbEntries; ++row) {
      const BufferRow &old = before.rows[row];
      unsigned bank = old.key & ((1u << shift) - 1);
      bool lookup = false;
      uint8_t macro_row = 0;
      Line data;
      read_data(bank, lookup, macro_row, data);
      bool from_lookup = old.state == RowState::Reading && lookup && macro_row == (old.key >> shift);
      if (old.state != RowState::Waiting && !from_lookup) continue;
      installs[row] = true;
      BufferRow &entry = state.rows[row];
      entry.state = RowState::Valid;
      entry.line = data;
      entry.dirty = false;
      entry.evict = false;
      if (from_lookup) {
        ++stats_.fills_lookup;
      } else {
        ++stats_.fills_read;
      }
    }
    for (unsigned bank = 0; bank < (1u << shift); ++bank) {
      int row = lane_plan.request_row[bank];
      if (row < 0 || !granted(bank)) continue;
      BufferRow &entry = state.rows[row];
      if (before.rows[row].evict) {
        entry.evict = false;
        entry.dirty = row == lane_plan.apply_row && changed;
        ++stats_.write_backs;
      } else if (!installs[row]) {
        entry.state = RowState::Waiting;
      }
    }

    // Replacement order: installs first, then the apply
    auto to_front = [&](unsigned row) {
      for (unsigned other = 0; other < UpdWbbEntries; ++other) {
        if (state.rank[other] < state.rank[row]) ++state.rank[other];
      }
      state.rank[row] = 0;
    };
    for (unsigned row = 0; row < UpdWbbEntries; ++row) {
      if (installs[row]) to_front(row);
    }
    if (lane_plan.apply_row >= 0) to_front(static_cast<unsigned>(lane_plan.apply_row));
  }

  // Far-target queues
  for (unsigned bank = 0; bank < TgtBanks; ++bank) {
    FarQueue &queue_state = far_[bank];
    if (in.sweep_busy.btb) {
      queue_state = FarQueue{};
      continue;
    }
    if (queue_state.count > 0 && in.tgt_bank_gnt[bank]) {
      queue_state.head = static_cast<uint8_t>((queue_state.head + 1) % TgtFifoDepth);
      --queue_state.count;
    }
  }
  for (unsigned i = 0; i < num_far; ++i) {
    FarQueue &queue_state = far_[far_writes[i].bank];
    queue_state.entry[(queue_state.head + queue_state.count) % TgtFifoDepth] = far_writes[i];
    ++queue_state.count;
  }

  // Usefulness ageing
  bool any_ageing = false;
  for (bool table_ageing : ageing_) any_ageing |= table_ageing;
  for (unsigned table = 0; table < TageTables; ++table) {
    if (!aged[table]) continue;
    if (age_set_[table] == TageSets - 1) {
      ageing_[table] = false;
    } else {
      ++age_set_[table];
    }
  }
  stats_.failed_allocs += failed;
  if (!any_ageing) {
    age_count_ += failed;
    if (age_count_ >= AgeThreshold) {
      age_count_ = 0;
      ageing_.fill(true);
      age_set_.fill(0);
      ++stats_.ageing_starts;
    }
  }
  if (in.sweep_busy.tage) {
    age_count_ = 0;
    ageing_.fill(false);
  }

  // Queue head and intake
  unsigned head = head_;
  unsigned occupancy = occupancy_;
  if (occupancy > 0 && queue[head].pending == 0) {
    head_ = (head_ + 1) % UpdQueueDepth;
    --occupancy_;
  }
  if (in.record_valid) ++stats_.records;
  if (decoded.work != 0) {
    if (occupancy == UpdQueueDepth) {
      ++stats_.drops;
    } else {
      queue_[(head + occupancy) % UpdQueueDepth] = decoded.slot;
      ++occupancy_;
      ++stats_.queued;
    }
  }
  if (decoded.discard && !(decoded.work != 0 && occupancy == UpdQueueDepth)) ++stats_.discards;
}

// The target-table banks are only written, so they add no read
uint8_t RefUpd::granted_reads(const UpdOut &out, const UpdIn &in) {
  unsigned reads = 0;
  for (unsigned bank = 0; bank < BtbBanks; ++bank) {
    const BtbBankReq &req = out.btb_bank_req[bank];
    reads += req.valid && !req.write && in.btb_bank_gnt[bank];
  }
  for (unsigned bank = 0; bank < BimBanks; ++bank) {
    const BimBankReq &req = out.bim_bank_req[bank];
    reads += req.valid && !req.write && in.bim_bank_gnt[bank];
  }
  for (unsigned table = 0; table < TageTables; ++table) {
    for (unsigned bank = 0; bank < TageBanks; ++bank) {
      const TageBankReq &req = out.tage_bank_req[table][bank];
      reads += req.valid && !req.write && in.tage_bank_gnt[table][bank];
    }
  }
  for (unsigned table = 0; table < IttTables; ++table) {
    const IttBankReq &req = out.itt_bank_req[table];
    reads += req.valid && !req.write && in.itt_bank_gnt[table];
  }
  return static_cast<uint8_t>(reads);
}

void RefUpd::bank_answers(const UpdOut &out, const RefBtb &btb, const RefTage &tage, const RefIttage &ittage,
                          UpdIn &in) {
  for (unsigned bank = 0; bank < BtbBanks; ++bank) {
    in.btb_bank_gnt[bank] = btb.bank_gnt(bank, out.btb_bank_req[bank]);
    in.btb_bank_rdata[bank] = btb.bank_rdata(bank);
  }
  for (unsigned bank = 0; bank < TgtBanks; ++bank) in.tgt_bank_gnt[bank] = btb.tgt_bank_gnt(bank, out.tgt_bank_req[bank]);
  for (unsigned bank = 0; bank < BimBanks; ++bank) {
    in.bim_bank_gnt[bank] = tage.bim_bank_gnt(bank, out.bim_bank_req[bank]);
    in.bim_bank_rdata[bank] = tage.bim_bank_rdata(bank);
  }
  for (unsigned table = 0; table < TageTables; ++table) {
    for (unsigned bank = 0; bank < TageBanks; ++bank) {
      in.tage_bank_gnt[table][bank] = tage.tage_bank_gnt(table, bank, out.tage_bank_req[table][bank]);
      in.tage_bank_rdata[table][bank] = tage.tage_bank_rdata(table, bank);
    }
  }
  for (unsigned table = 0; table < IttTables; ++table) {
    in.itt_bank_gnt[table] = ittage.bank_gnt(table, out.itt_bank_req[table]);
    in.itt_bank_rdata[table] = ittage.bank_rdata(table);
  }
}

}  // namespace sbp::ref
