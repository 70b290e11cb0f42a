// Update record layout

#include "ref_record.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>

namespace sbp::ref {

namespace {

uint64_t get_bits(const uint32_t *words, unsigned lsb, unsigned bits) {
  uint64_t value = 0;
  for (unsigned i = 0; i < bits; i++) {
    unsigned pos = lsb + i;
    if (words[pos / 32] >> (pos % 32) & 1) value |= uint64_t{1} << i;
  }
  return value;
}

std::string field_name(const char *name, int index, const char *member) {
  std::string text = name;
  if (index >= 0) text += "[" + std::to_string(index) + "]";
  if (member) text += std::string(".") + member;
  return text;
}

// Walk the layout with the bit position of each field
void for_each_position(const std::function<void(const char *, int, const char *, unsigned, unsigned)> &visit) {
  unsigned top = UpdRecordBits;
  for_each_record_field(UpdRecord{}, [&](const char *name, int index, const char *member, unsigned bits, uint64_t) {
    top -= bits;
    visit(name, index, member, top, bits);
  });
}

}  // namespace

unsigned pack_upd_record(const UpdRecord &record, uint32_t *words) {
  for (unsigned i = 0; i < UpdRecordWords; i++) words[i] = 0;
  unsigned used = 0;
  for_each_record_field(record, [&](const char *, int, const char *, unsigned bits, uint64_t value) {
    used += bits;
    if (used > UpdRecordBits) return;
    unsigned lsb = UpdRecordBits - used;
    for (unsigned i = 0; i < bits; i++) {
      if (value >> i & 1) words[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
    }
  });
  return used;
}

bool diff_upd_record(const uint32_t *design, const uint32_t *model, std::string &field, std::string &design_text,
                     std::string &model_text) {
  field.clear();
  design_text.clear();
  model_text.clear();
  if (std::equal(design, design + UpdRecordWords, model)) return false;

  // Skip the members of a slot that is invalid on both sides
  bool slot_valid = true;
  for_each_position([&](const char *name, int index, const char *member, unsigned lsb, unsigned bits) {
    uint64_t d = get_bits(design, lsb, bits);
    uint64_t m = get_bits(model, lsb, bits);
    if (member && std::string(member) == "valid") slot_valid = d || m;
    if (d == m || (member && !slot_valid)) return;
    std::string text = field_name(name, index, member);
    if (field.empty()) field = text;
    char value[24];
    snprintf(value, sizeof value, " %#" PRIx64, d);
    design_text += (design_text.empty() ? "" : ", ") + text + value;
    snprintf(value, sizeof value, " %#" PRIx64, m);
    model_text += (model_text.empty() ? "" : ", ") + text + value;
  });
  return !field.empty();
}

int upd_record_ftq_idx(const uint32_t *words) {
  return static_cast<int>(get_bits(words, UpdRecordBits - FtqIdxWidth, FtqIdxWidth));
}

std::string upd_record_text(const uint32_t *words) {
  std::map<std::string, uint64_t> fields;
  for_each_position([&](const char *name, int index, const char *member, unsigned lsb, unsigned bits) {
    fields[field_name(name, index, member)] = get_bits(words, lsb, bits);
  });

  // Print the block, its committed slots and flags
  char text[160];
  snprintf(text, sizeof text, "idx %" PRIu64 " start %#" PRIx64, fields["ftq_idx"], fields["start_pc"]);
  std::string out = text;
  for (unsigned s = 0; s < NumSlots; s++) {
    std::string slot = "slot[" + std::to_string(s) + "].";
    if (!fields[slot + "valid"]) continue;
    snprintf(text, sizeof text, " slot%u off %" PRIu64 " kind %" PRIu64 "%s%s target %#" PRIx64, s,
             fields[slot + "offset"], fields[slot + "kind"], fields[slot + "rvc"] ? " rvc" : "",
             fields[slot + "taken"] ? " taken" : "", fields["target[" + std::to_string(s) + "]"]);
    out += text;
  }
  if (fields["mispredict"]) out += " mispredict";
  if (fields["has_value_load"]) out += " load";
  if (fields["meta_valid"]) out += " meta";
  return out;
}

}  // namespace sbp::ref
