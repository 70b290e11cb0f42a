// Reference model of sbp_top

#pragma once

#include <cstdint>
#include <deque>
#include <string>

#include "ref_btb.h"
#include "ref_ftq.h"
#include "ref_hist.h"
#include "ref_ittage.h"
#include "ref_pipe.h"
#include "ref_pkg.h"
#include "ref_pwr.h"
#include "ref_ras.h"
#include "ref_tage.h"
#include "ref_ubtb.h"
#include "ref_upd.h"
#include "ref_vp.h"
#include "ref_vpv.h"
#include "sbp_ports.h"

namespace sbp::ref {

// Every signal between the units in one cycle
struct TopWires {
  bool in_reset = true;
  Cfg cfg;
  PwrIn pwr_in;
  PwrOut pwr;
  UbtbRsp ubtb_rsp;
  PipeIn pipe_in;
  PipeOut pipe;
  FtqIn ftq_in;
  FtqState ftq;
  FtqRedirectOut redirect;
  FtqFetchOut fetch;
  UpdIn upd_in;
  UpdOut upd;
  VpIn vp_in;
  VpOut vp;
  VpvIn vpv_in;
  VpvOut vpv;
  PerfEvt perf;
  uint8_t tage_present = 0;
};

class RefTop : public Dut {
 public:
  RefTop() = default;

  void drive(const PortsIn &in, PortsOut &out) override;
  void clock() override;
  bool failed() const override { return !error_.empty(); }

  // First invariant breach, empty when none
  const std::string &error() const { return error_; }
  const TopWires &wires() const { return wires_; }
  const RefFtq &ftq() const { return ftq_; }
  const RefUpd &upd() const { return upd_; }
  const RefTage &tage() const { return tage_; }
  const RefVp &vp() const { return vp_; }
  uint64_t cycle() const { return cycle_; }

 private:
  void evaluate(const PortsIn &in);
  void reset_units();
  void check_retire_order();
  ClockWork clock_work(const PortsIn &in, const SweepBusy &busy) const;
  void fail(const std::string &text);

  // Units
  RefPwr pwr_;
  RefPipe pipe_;
  RefFtq ftq_;
  RefUbtb ubtb_;
  RefHist hist_;
  RefRas ras_;
  RefBtb btb_;
  RefTage tage_;
  RefPresenceFilter filter_;
  RefIttage ittage_;
  RefUpd upd_;
  RefVp vp_;
  RefVpv vpv_;

  // Two-stage reset synchronizer
  bool sync_first_ = false;
  bool sync_second_ = false;

  PortsIn in_;
  TopWires wires_;
  uint64_t cycle_ = 0;

  // Allocation order of the live FTQ entries, for the retire invariant
  struct Live {
    uint64_t serial = 0;
    FtqIdx idx = 0;
  };
  std::deque<Live> live_;
  uint64_t serial_ = 0;
  std::string error_;
};

}  // namespace sbp::ref
