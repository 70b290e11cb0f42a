// Lockstep comparison of the design with the reference model

#pragma once

#include <cstdint>
#include <deque>
#include <string>

#include "ref_top.h"
#include "sbp_ports.h"

namespace sbp::ref {

// Drives the design and the model with the same inputs and stops at the first
// output that differs
class RefCompare : public Dut {
 public:
  explicit RefCompare(Dut &design);

  void drive(const PortsIn &in, PortsOut &out) override;
  void clock() override;
  bool failed() const override { return design_.failed() || !report_.empty(); }

  const std::string &report() const { return report_; }
  uint64_t cycles_compared() const { return compared_; }
  uint64_t records_compared() const { return records_; }
  const RefTop &model() const { return model_; }

 private:
  struct Transfer {
    uint64_t cycle = 0;
    sbp::FetchBlock block;
  };

  void compare(const PortsIn &in, const PortsOut &design, const PortsOut &model);
  void mismatch(const std::string &field, int ftq_idx, const std::string &design, const std::string &model);

  Dut &design_;
  RefTop model_;
  uint64_t cycle_ = 0;
  uint64_t compared_ = 0;
  uint64_t records_ = 0;
  std::deque<Transfer> recent_;
  bool taken_ = false;
  sbp::FetchBlock block_;
  std::string report_;
};

}  // namespace sbp::ref
