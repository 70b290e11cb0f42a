// Lockstep comparison of the design with the reference model

#include "ref_compare.h"

#include <cinttypes>
#include <cstdio>

#include "ref_record.h"

namespace sbp::ref {

static_assert(UpdRecordWords == static_cast<unsigned>(kUpdRecordWords), "update record words");

namespace {

constexpr size_t RecentBlocks = 8;

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "%#" PRIx64, value);
  return text;
}

std::string block_text(const sbp::FetchBlock &block) {
  char text[120];
  snprintf(text, sizeof text, "idx %d start %#" PRIx64 " end %d%s%s cfi %d kind %u", block.ftq_idx, block.start_pc,
           block.end_off, block.straddle ? " straddle" : "", block.taken ? " taken" : "", block.cfi_off,
           static_cast<unsigned>(block.cfi_kind));
  return text;
}

}  // namespace

void RefCompare::mismatch(const std::string &field, int ftq_idx, const std::string &design,
                          const std::string &model) {
  if (!report_.empty()) return;
  char head[160];
  snprintf(head, sizeof head, "lockstep mismatch at cycle %" PRIu64 ", FTQ index %d, field %s\n", cycle_, ftq_idx,
           field.c_str());
  report_ = head;
  report_ += "  design: " + design + "\n  model:  " + model + "\n  last blocks taken by fetch:\n";
  for (const Transfer &transfer : recent_) {
    report_ += "    cycle " + std::to_string(transfer.cycle) + ": " + block_text(transfer.block) + "\n";
  }
  printf("%s", report_.c_str());
  fflush(stdout);
}

void RefCompare::compare(const PortsIn &in, const PortsOut &design, const PortsOut &model) {
  // Compare the fetch port
  if (design.fetch_valid != model.fetch_valid) {
    int idx = design.fetch_valid ? design.fetch.ftq_idx : model.fetch.ftq_idx;
    mismatch("fetch_valid", idx, design.fetch_valid ? "valid, " + block_text(design.fetch) : "not valid",
             model.fetch_valid ? "valid, " + block_text(model.fetch) : "not valid");
    return;
  }
  if (design.fetch_valid) {
    const sbp::FetchBlock &d = design.fetch;
    const sbp::FetchBlock &m = model.fetch;
    bool same = d.ftq_idx == m.ftq_idx && d.start_pc == m.start_pc && d.end_off == m.end_off &&
                d.straddle == m.straddle && d.taken == m.taken && d.cfi_off == m.cfi_off && d.cfi_kind == m.cfi_kind;
    if (!same) {
      mismatch("fetch_block", d.ftq_idx, block_text(d), block_text(m));
      return;
    }
  }
  if (design.flush_valid != model.flush_valid || (design.flush_valid && design.flush_idx != model.flush_idx)) {
    mismatch("fetch_flush", design.flush_valid ? design.flush_idx : model.flush_idx,
             design.flush_valid ? "flush from " + std::to_string(design.flush_idx) : "no flush",
             model.flush_valid ? "flush from " + std::to_string(model.flush_idx) : "no flush");
    return;
  }

  // Compare the rename answers
  for (int lane = 0; lane < kRenameLanes; lane++) {
    const sbp::RenameRsp &d = design.rename[lane];
    const sbp::RenameRsp &m = model.rename[lane];
    if (d.hit != m.hit || (d.hit && (d.value != m.value || d.tag != m.tag))) {
      auto text = [](const sbp::RenameRsp &rsp) {
        return rsp.hit ? "hit value " + hex(rsp.value) + " tag " + std::to_string(rsp.tag) : std::string("miss");
      };
      mismatch("rename[" + std::to_string(lane) + "]", -1, text(d), text(m));
      return;
    }
  }

  // Compare the value flush request
  if (design.vflush_valid != model.vflush_valid ||
      (design.vflush_valid && (design.vflush.ftq_idx != model.vflush.ftq_idx ||
                               design.vflush.offset != model.vflush.offset ||
                               design.vflush.value != model.vflush.value))) {
    auto text = [](const PortsOut &out) {
      return out.vflush_valid ? "offset " + std::to_string(out.vflush.offset) + " value " + hex(out.vflush.value)
                              : std::string("none");
    };
    mismatch("vflush", design.vflush_valid ? design.vflush.ftq_idx : model.vflush.ftq_idx, text(design),
             text(model));
    return;
  }

  // Compare the APB answer, with read data only when a transfer completes
  const sbp::ApbRsp &d = design.apb;
  const sbp::ApbRsp &m = model.apb;
  if (d.pready != m.pready || (d.pready && (d.pslverr != m.pslverr || d.prdata != m.prdata))) {
    auto text = [&in](const sbp::ApbRsp &rsp) {
      return std::string(rsp.pready ? "ready" : "not ready") + (rsp.pslverr ? " error" : "") + " data " +
             hex(rsp.prdata) + " (" + (in.apb.pwrite ? "write " : "read ") + hex(in.apb.paddr) + ")";
    };
    mismatch("apb", -1, text(d), text(m));
    return;
  }

  // Compare the update record, every field while it is valid
  if (design.upd_valid != model.upd_valid) {
    auto text = [](const PortsOut &out) {
      return out.upd_valid ? "valid, " + upd_record_text(out.upd_record) : std::string("not valid");
    };
    const PortsOut &valid = design.upd_valid ? design : model;
    mismatch("upd_valid", upd_record_ftq_idx(valid.upd_record), text(design), text(model));
    return;
  }
  std::string field, design_value, model_value;
  records_ += design.upd_valid;
  if (design.upd_valid && diff_upd_record(design.upd_record, model.upd_record, field, design_value, model_value)) {
    mismatch("upd_record." + field, upd_record_ftq_idx(design.upd_record),
             design_value + "\n    record " + upd_record_text(design.upd_record),
             model_value + "\n    record " + upd_record_text(model.upd_record));
  }
}

RefCompare::RefCompare(Dut &design) : design_(design) {
  uint32_t words[UpdRecordWords];
  unsigned bits = pack_upd_record(UpdRecord{}, words);
  if (bits != UpdRecordBits) {
    report_ = "reference model: the update record layout holds " + std::to_string(bits) + " bits, not " +
              std::to_string(UpdRecordBits) + "\n";
    printf("%s", report_.c_str());
  }
}

void RefCompare::drive(const PortsIn &in, PortsOut &out) {
  design_.drive(in, out);
  PortsOut model_out;
  model_.drive(in, model_out);
  if (report_.empty()) compare(in, out, model_out);
  if (report_.empty() && !model_.error().empty()) {
    report_ = "reference model invariant: " + model_.error() + "\n";
    printf("%s", report_.c_str());
  }

  // Keep the transfer of the last drive of the cycle
  taken_ = out.fetch_valid && in.fetch_ready;
  block_ = out.fetch;
}

void RefCompare::clock() {
  if (taken_) {
    recent_.push_back(Transfer{cycle_, block_});
    if (recent_.size() > RecentBlocks) recent_.pop_front();
  }
  taken_ = false;
  if (report_.empty()) compared_++;
  design_.clock();
  model_.clock();
  cycle_++;
}

}  // namespace sbp::ref
