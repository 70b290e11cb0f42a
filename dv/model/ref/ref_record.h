// Update record layout

#pragma once

#include <cstdint>
#include <string>

#include "ref_pkg.h"

namespace sbp::ref {

constexpr unsigned UpdRecordBits = 482;
constexpr unsigned UpdRecordWords = (UpdRecordBits + 31) / 32;

// Visit every field of upd_record_t in packing order, first field at the top
// bits. Packed arrays are visited from their highest element down, as
// SystemVerilog packs them. The visitor takes the field name, an element
// index (-1 outside an array), a member name (null outside a slot), the width
// and the value.
template <class Visit>
void for_each_record_field(const UpdRecord &record, Visit visit) {
  auto slots = [&visit](const char *name, const std::array<SlotPred, NumSlots> &slots) {
    for (int s = NumSlots - 1; s >= 0; s--) {
      const SlotPred &slot = slots[s];
      visit(name, s, "valid", 1, slot.valid);
      visit(name, s, "offset", OffsetWidth, slot.offset);
      visit(name, s, "kind", 3, static_cast<uint64_t>(slot.kind));
      visit(name, s, "rvc", 1, slot.rvc);
      visit(name, s, "taken", 1, slot.taken);
    }
  };
  auto scalar = [&visit](const char *name, unsigned bits, uint64_t value) { visit(name, -1, nullptr, bits, value); };
  auto array = [&visit](const char *name, unsigned bits, const auto &values) {
    for (int i = static_cast<int>(values.size()) - 1; i >= 0; i--) visit(name, i, nullptr, bits, values[i]);
  };

  // Block and outcome
  scalar("ftq_idx", FtqIdxWidth, record.ftq_idx);
  scalar("start_pc", VaWidth, record.start_pc);
  slots("pred_slot", record.pred_slot);
  slots("slot", record.slot);
  array("target", VaWidth, record.target);
  scalar("mispredict", 1, record.mispredict);
  scalar("btb_hit", 1, record.btb_hit);
  scalar("hints", 4, pack_hints(record.hints));
  scalar("has_value_load", 1, record.has_value_load);
  scalar("meta_valid", 1, record.meta_valid);

  // BTB metadata
  const PredMeta &meta = record.meta;
  scalar("meta.btb.hit", 1, meta.btb.hit);
  scalar("meta.btb.way", 2, meta.btb.way);

  // TAGE metadata
  const TageMeta &tage = meta.tage;
  array("meta.tage.bim_ctr", 2, tage.bim_ctr);
  scalar("meta.tage.hit", TageTables, tage.hit);
  scalar("meta.tage.hit_way", TageTables, tage.hit_way);
  array("meta.tage.provider", TageTableIdWidth, tage.provider);
  array("meta.tage.alt", TageTableIdWidth, tage.alt);
  array("meta.tage.provider_ctr", TageCtrWidth, tage.provider_ctr);
  array("meta.tage.provider_useful", TageUsefulWidth, tage.provider_useful);
  scalar("meta.tage.provider_new", NumSlots, tage.provider_new);
  scalar("meta.tage.use_alt", NumSlots, tage.use_alt);
  scalar("meta.tage.alt_taken", NumSlots, tage.alt_taken);
  array("meta.tage.idx", TageIdxWidth, tage.idx);
  array("meta.tage.tag", TageTagWidth, tage.tag);

  // ITTAGE metadata
  const IttMeta &itt = meta.itt;
  scalar("meta.itt.provider", 2, itt.provider);
  scalar("meta.itt.alt", 2, itt.alt);
  scalar("meta.itt.hit", IttTables, itt.hit);
  scalar("meta.itt.provider_conf", 2, itt.provider_conf);
  scalar("meta.itt.provider_useful", 1, itt.provider_useful);
  array("meta.itt.idx", 8, itt.idx);
  array("meta.itt.tag", IttTagWidth, itt.tag);
}

// Pack a record as the design does, into 32-bit words, word [i] holding bits
// [32i+31:32i]. Returns the number of bits the layout used.
unsigned pack_upd_record(const UpdRecord &record, uint32_t *words);

// Name the first field in which two packed records differ, and list every
// differing field with its value on each side. The members of a slot that is
// invalid on both sides are not compared. Returns false when nothing differs.
bool diff_upd_record(const uint32_t *design, const uint32_t *model, std::string &field, std::string &design_text,
                     std::string &model_text);

// FTQ index of a packed record
int upd_record_ftq_idx(const uint32_t *words);

// Summarize the block and outcome fields of a packed record, for reports
std::string upd_record_text(const uint32_t *words);

}  // namespace sbp::ref
