// APB4 master

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>

#include "sbp_port_model.h"
#include "sbp_ports.h"

namespace sbp {

class ApbMaster {
 public:
  using Done = std::function<void(uint32_t rdata, bool error)>;

  explicit ApbMaster(Log &log) : log_(log) {}

  void read(uint32_t addr, Done done) { ops_.push_back(Op{false, addr, 0, 0, std::move(done)}); }
  void write(uint32_t addr, uint32_t data, Done done = nullptr, uint32_t strb = 0xf) {
    ops_.push_back(Op{true, addr, data, strb, std::move(done)});
  }
  bool idle() const { return ops_.empty() && phase_ == Phase::Idle; }
  void reset() {
    ops_.clear();
    phase_ = Phase::Idle;
  }

  // Drive this cycle's request
  void drive(ApbReq &req) {
    if (phase_ == Phase::Idle && !ops_.empty()) {
      phase_ = Phase::Setup;
    } else if (phase_ == Phase::Setup) {
      phase_ = Phase::Access;
      waits_ = 0;
    }
    req = ApbReq{};
    if (phase_ == Phase::Idle) return;
    const Op &op = ops_.front();
    req.psel = true;
    req.penable = phase_ == Phase::Access;
    req.pwrite = op.write;
    req.paddr = op.addr;
    req.pwdata = op.data;
    req.pstrb = op.write ? op.strb : 0;
  }

  // Sample the response at the end of the cycle
  void sample(uint64_t cycle, const ApbRsp &rsp) {
    if (phase_ != Phase::Access) return;
    if (!rsp.pready) {
      if (++waits_ > max_waits) {
        log_.error(cycle, "APB access to " + hex(ops_.front().addr) + " waited more than " +
                              std::to_string(max_waits) + " cycles");
        waits_ = -1000000;
      }
      return;
    }
    Op op = ops_.front();
    ops_.pop_front();
    phase_ = Phase::Idle;
    if (op.done) op.done(rsp.prdata, rsp.pslverr);
  }

  int max_waits = 1;

 private:
  enum class Phase { Idle, Setup, Access };
  struct Op {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t strb;
    Done done;
  };
  Log &log_;
  std::deque<Op> ops_;
  Phase phase_ = Phase::Idle;
  int waits_ = 0;
};

}  // namespace sbp
