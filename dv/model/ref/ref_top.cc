// Reference model of sbp_top

#include "ref_top.h"

#include "ref_record.h"

namespace sbp::ref {

namespace {

Kind kind_of(Kind kind) { return static_cast<Kind>(static_cast<unsigned>(kind) & 7); }

PdRedirect convert(const sbp::PdRedirect &pd) {
  PdRedirect out;
  out.ftq_idx = static_cast<FtqIdx>(pd.ftq_idx & 63);
  out.cfi_valid = pd.cfi_valid;
  out.offset = static_cast<Offset>(pd.offset & 15);
  out.kind = kind_of(pd.kind);
  out.rvc = pd.rvc;
  out.target = pd.target & VaMask;
  return out;
}

BeRedirect convert(const sbp::BeRedirect &be) {
  BeRedirect out;
  out.ftq_idx = static_cast<FtqIdx>(be.ftq_idx & 63);
  out.offset = static_cast<Offset>(be.offset & 15);
  out.kind = kind_of(be.kind);
  out.rvc = be.rvc;
  out.taken = be.taken;
  out.replay = be.replay;
  out.target = be.target & VaMask;
  return out;
}

CommitLane convert(const sbp::CommitLane &lane) {
  CommitLane out;
  out.valid = lane.valid;
  out.ftq_idx = static_cast<FtqIdx>(lane.ftq_idx & 63);
  out.offset = static_cast<Offset>(lane.offset & 15);
  out.kind = kind_of(lane.kind);
  out.rvc = lane.rvc;
  out.taken = lane.taken;
  out.target = lane.target & VaMask;
  out.is_load = lane.is_load;
  out.value = lane.value;
  out.last = lane.last;
  return out;
}

ApbReq convert(const sbp::ApbReq &apb) {
  ApbReq out;
  out.psel = apb.psel;
  out.penable = apb.penable;
  out.pwrite = apb.pwrite;
  out.paddr = static_cast<uint16_t>(apb.paddr & 0xFFF);
  out.pwdata = apb.pwdata;
  out.pstrb = static_cast<uint8_t>(apb.pstrb & 15);
  out.pprot = static_cast<uint8_t>(apb.pprot & 7);
  return out;
}

}  // namespace

void RefTop::fail(const std::string &text) {
  if (error_.empty()) error_ = "cycle " + std::to_string(cycle_) + ": " + text;
}

void RefTop::reset_units() {
  pwr_.reset();
  pipe_.reset();
  ftq_.reset();
  ubtb_.reset();
  hist_.reset();
  ras_.reset();
  btb_.reset();
  tage_.reset();
  filter_.reset();
  ittage_.reset();
  upd_.reset();
  vp_.reset();
  vpv_.reset();
  live_.clear();
}

void RefTop::evaluate(const PortsIn &in) {
  TopWires &w = wires_;
  w = TopWires{};
  w.in_reset = !in.rst_n || !sync_second_;
  if (w.in_reset) return;

  // Read configuration and register outputs
  w.pwr_in.apb = convert(in.apb);
  w.pwr = pwr_.evaluate(w.pwr_in);
  w.cfg = w.pwr.cfg;
  const Cfg &cfg = w.cfg;
  SweepBusy busy;
  busy.btb = btb_.sweep_busy();
  busy.bim = tage_.bim_sweep_busy();
  busy.tage = tage_.tage_sweep_busy();
  busy.ittage = ittage_.sweep_busy();
  busy.vp = vp_.sweep_busy();

  // Convert the port inputs
  FtqIn &fi = w.ftq_in;
  fi.fetch_ready = in.fetch_ready;
  fi.pd_valid = in.pd_valid;
  fi.pd = convert(in.pd);
  fi.be_valid = in.be_valid;
  fi.be = convert(in.be);
  for (unsigned lane = 0; lane < CommitLanes; lane++) fi.commit[lane] = convert(in.commit[lane]);
  fi.vflush_pending = vpv_.vflush_pending();
  fi.vflush_pending_idx = vpv_.vflush_pending_idx();
  w.ftq = ftq_.state(fi);

  // Form update requests, which depend on state and the record only
  UpdIn &ui = w.upd_in;
  ui.cfg = cfg;
  ui.sweep_busy = busy;
  ui.record_valid = w.ftq.upd_valid;
  ui.record = w.ftq.upd_record;
  upd_.evaluate(ui, w.upd);

  // Answer S1 from the micro-BTB and the presence filter, S3 from the tables
  Va s1_pc = pipe_.s1_pc(in.boot_addr);
  w.ubtb_rsp = ubtb_.evaluate(cfg, s1_pc);
  w.tage_present = filter_.present(s1_pc, hist_.folds(), w.upd.fwd, w.upd.tage_install);
  btb_.evaluate_s3();
  tage_.evaluate_s3(btb_.rsp());
  ittage_.evaluate_s3();

  PipeIn &pi = w.pipe_in;
  pi.boot_addr = in.boot_addr & VaMask;
  pi.cfg = cfg;
  pi.ubtb_rsp = w.ubtb_rsp;
  pi.tage_present = w.tage_present;
  pi.btb_rsp = btb_.rsp();
  pi.btb_meta = btb_.meta();
  pi.tage_rsp = tage_.rsp();
  pi.tage_meta = tage_.meta();
  pi.itt_rsp = ittage_.rsp();
  pi.itt_meta = ittage_.meta();
  pi.ras_top_valid = ras_.top_valid(cfg);
  pi.ras_top = ras_.top();
  pi.ras_ckpt = ras_.ckpt();
  pi.hist_ckpt = hist_.ckpt();
  pi.ftq_alloc_ready = w.ftq.alloc_ready;
  pi.ftq_tail = w.ftq.tail;

  // Evaluate the pipeline once without the redirect, because the FTQ takes
  // the slots of an entry in S3 from the S3 write of the same cycle
  PipeOut early = pipe_.evaluate(pi);
  fi.ctrl = early.ctrl;
  fi.s3_write = early.ftq_s3_write;

  // Apply the redirect with the return-stack top of its checkpoint
  w.redirect = ftq_.redirect(fi);
  if (w.redirect.redirect_valid) {
    fi.ras_redirect_top_valid = ras_.redirect_top_valid(cfg, w.redirect.redirect.ras);
    fi.ras_redirect_top = ras_.redirect_top(w.redirect.redirect.ras);
    w.redirect = ftq_.redirect(fi);
  }
  pi.redirect_valid = w.redirect.redirect_valid;
  pi.redirect = w.redirect.redirect;

  // Evaluate the pipeline with the redirect, then the fetch port
  w.pipe = pipe_.evaluate(pi);
  const PipeOut &po = w.pipe;
  fi.ctrl = po.ctrl;
  fi.alloc_valid = po.ftq_alloc_valid;
  fi.alloc = po.ftq_alloc;
  fi.s3_valid = po.ftq_s3_valid;
  fi.s3_override = po.ftq_s3_override;
  fi.s3_write = po.ftq_s3_write;
  w.fetch = ftq_.fetch(fi, w.redirect);

  // Present the S1 lookup to the tables
  btb_.evaluate_s1(cfg, po.lookup);
  tage_.evaluate_s1(cfg, po.lookup, hist_.folds());
  ittage_.evaluate_s1(cfg, po.lookup);

  // Answer the update engine's bank requests
  RefUpd::bank_answers(w.upd, btb_, tage_, ittage_, ui);

  // Evaluate the value predictor and tracker
  VpIn &vi = w.vp_in;
  vi.cfg = cfg;
  vi.lookup = po.lookup;
  vi.ctrl = po.ctrl;
  vi.s3_block = po.vp_s3_block;
  vi.commit = fi.commit;
  vi.redirect_valid = w.redirect.redirect_valid;
  vi.redirect = w.redirect.redirect;
  vi.retire_valid = w.ftq.retire_valid;
  vi.retire_idx = w.ftq.retire_idx;
  vi.ftq_head = w.ftq.head;
  vi.sweep_req = w.pwr.sweep_req;
  vp_.evaluate(vi, w.vp);

  VpvIn &vvi = w.vpv_in;
  vvi.release = w.vp.release;
  for (unsigned lane = 0; lane < RenameLanes; lane++) {
    vvi.rename[lane].valid = in.rename[lane].valid;
    vvi.rename[lane].ftq_idx = static_cast<FtqIdx>(in.rename[lane].ftq_idx & 63);
    vvi.rename[lane].offset = static_cast<Offset>(in.rename[lane].offset & 15);
  }
  for (unsigned port = 0; port < WritebackPorts; port++) {
    vvi.wb[port].valid = in.wb[port].valid;
    vvi.wb[port].tag = static_cast<uint8_t>(in.wb[port].tag & 63);
    vvi.wb[port].value = in.wb[port].value;
  }
  vvi.redirect_valid = w.redirect.redirect_valid;
  vvi.redirect = w.redirect.redirect;
  vvi.retire_valid = w.ftq.retire_valid;
  vvi.retire_idx = w.ftq.retire_idx;
  vvi.ftq_head = w.ftq.head;
  vpv_.evaluate(vvi, w.vpv);
  vi.verdict = w.vpv.verdict;

  // Collect counter events
  PerfEvt &perf = w.perf;
  perf.lookup = po.perf_lookup;
  perf.override_s3 = po.perf_override;
  perf.redirect_backend = w.redirect.perf_redirect_backend;
  perf.redirect_predecode = w.redirect.perf_redirect_predecode;
  perf.redirect_ignored = w.redirect.perf_redirect_ignored;
  perf.mispredict_cond = w.redirect.perf_mispredict_cond;
  perf.mispredict_ind = w.redirect.perf_mispredict_ind;
  perf.mispredict_ret = w.redirect.perf_mispredict_ret;
  perf.sram_rd_btb = btb_.perf_sram_rd();
  perf.sram_rd_bim = tage_.perf_sram_rd_bim();
  perf.sram_rd_tage = tage_.perf_sram_rd_tage();
  perf.sram_rd_ittage = ittage_.perf_sram_rd();
  perf.sram_rd_vp = w.vp.perf_sram_rd;
  perf.sram_rd_update = RefUpd::granted_reads(w.upd, ui);
  perf.sram_rd_ftq = w.ftq.retire_valid ? RefFtq::MetaMacros : 0;
  perf.update_drop = w.upd.perf_drop;
  perf.update_discard = w.upd.perf_discard;
  perf.train_drop = w.vp.perf_train_drop;
  perf.vp_used = w.vpv.perf_used;
  perf.vp_correct = w.vpv.perf_correct;
  perf.vp_flush = w.vpv.perf_flush;
  perf.committed = static_cast<uint8_t>(in.commit_count & 15);

  // Hold register inputs for the clock edge
  w.pwr_in.perf = perf;
  w.pwr_in.sweep_busy = busy;
  w.pwr_in.stall = po.stall;
  w.pwr_in.work = clock_work(in, busy);
}

ClockWork RefTop::clock_work(const PortsIn &in, const SweepBusy &busy) const {
  const TopWires &w = wires_;
  const PipeCtrl &ctrl = w.pipe.ctrl;
  bool redirect = w.redirect.redirect_valid;
  bool retire = w.ftq.retire_valid || w.ftq.ras_retire_valid;
  bool sweeping = busy.btb || busy.bim || busy.tage || busy.ittage || busy.vp;
  bool stages = ctrl.s2_valid || ctrl.s3_valid || ctrl.s4_valid || ctrl.s5_valid;

  // Find update bank requests
  const UpdOut &upd = w.upd;
  bool bank_request = false;
  for (const BtbBankReq &req : upd.btb_bank_req) bank_request |= req.valid;
  for (const TgtBankReq &req : upd.tgt_bank_req) bank_request |= req.valid;
  for (const BimBankReq &req : upd.bim_bank_req) bank_request |= req.valid;
  for (const auto &table : upd.tage_bank_req) {
    for (const TageBankReq &req : table) bank_request |= req.valid;
  }
  for (const IttBankReq &req : upd.itt_bank_req) bank_request |= req.valid;

  // Find port traffic
  bool commit = false;
  for (const sbp::CommitLane &lane : in.commit) commit |= lane.valid;
  bool writeback = false;
  for (const sbp::LoadWb &wb : in.wb) writeback |= wb.valid;
  bool rename = false;
  for (const sbp::RenameReq &req : in.rename) rename |= req.valid;
  bool release = false;
  for (const VpRelease &item : w.vp.release) release |= item.valid;

  ClockWork work;
  work.pipe = !w.pipe.stall || stages || redirect || retire;
  work.table = w.pipe.lookup.valid || ctrl.s2_valid || ctrl.s3_valid || bank_request || sweeping || w.pwr.sweep_req;
  work.upd = w.ftq.upd_valid || bank_request || upd_.busy() || sweeping || w.pwr.sweep_req;
  work.vp = w.pipe.lookup.valid || stages || commit || redirect || retire || writeback || vp_.busy(w.cfg.en_vp) ||
            sweeping || w.pwr.sweep_req;
  work.vpv = release || rename || writeback || redirect || retire || commit || vpv_.vflush_pending() || w.vpv.vflush_valid;
  return work;
}

void RefTop::drive(const PortsIn &in, PortsOut &out) {
  in_ = in;
  evaluate(in);
  out = PortsOut{};
  const TopWires &w = wires_;
  if (w.in_reset) return;

  out.fetch_valid = w.fetch.fetch_valid;
  if (w.fetch.fetch_valid) {
    const FetchBlock &block = w.fetch.fetch_block;
    out.fetch.ftq_idx = block.ftq_idx;
    out.fetch.start_pc = block.start_pc;
    out.fetch.end_off = block.end_off;
    out.fetch.straddle = block.straddle;
    out.fetch.taken = block.taken;
    out.fetch.cfi_off = block.cfi_off;
    out.fetch.cfi_kind = block.cfi_kind;
  }
  out.flush_valid = w.fetch.fetch_flush_valid;
  out.flush_idx = w.fetch.fetch_flush_idx;
  for (unsigned lane = 0; lane < RenameLanes; lane++) {
    out.rename[lane].hit = w.vpv.rename[lane].hit;
    out.rename[lane].value = w.vpv.rename[lane].value;
    out.rename[lane].tag = w.vpv.rename[lane].tag;
  }
  out.vflush_valid = w.vpv.vflush_valid;
  out.vflush.ftq_idx = w.vpv.vflush.ftq_idx;
  out.vflush.offset = w.vpv.vflush.offset;
  out.vflush.value = w.vpv.vflush.value;
  out.apb.prdata = w.pwr.apb.prdata;
  out.apb.pready = w.pwr.apb.pready;
  out.apb.pslverr = w.pwr.apb.pslverr;
  out.upd_valid = w.ftq.upd_valid;
  if (w.ftq.upd_valid) pack_upd_record(w.ftq.upd_record, out.upd_record);
}

void RefTop::check_retire_order() {
  const TopWires &w = wires_;

  // Retire the oldest live entry
  if (w.ftq.retire_valid) {
    if (live_.empty() || live_.front().idx != w.ftq.retire_idx) {
      fail("FTQ entry " + std::to_string(w.ftq.retire_idx) + " retires out of order");
    } else {
      live_.pop_front();
    }
  }

  // Squash every entry younger than a redirect or an override
  auto squash_after = [this](FtqIdx idx, const char *what) {
    bool found = false;
    for (const Live &live : live_) found = found || live.idx == idx;
    if (!found) {
      fail(std::string(what) + " of FTQ entry " + std::to_string(idx) + ", which is not live");
      return;
    }
    while (live_.back().idx != idx) live_.pop_back();
  };
  if (w.redirect.redirect_valid) {
    squash_after(w.redirect.redirect.ftq_idx, "redirect");
  } else if (w.pipe.ftq_s3_valid && w.pipe.ftq_s3_override) {
    squash_after(w.pipe.ftq_s3_write.ftq_idx, "override");
  }

  // Allocate at the tail
  if (w.ftq_in.alloc_valid && !w.redirect.redirect_valid && !w.pipe.ftq_s3_override) {
    live_.push_back(Live{serial_++, w.ftq.tail});
  }
}

void RefTop::clock() {
  TopWires &w = wires_;
  cycle_++;

  // Step the reset synchronizer
  bool in_reset = w.in_reset;
  if (!in_.rst_n) {
    sync_first_ = false;
    sync_second_ = false;
  } else {
    sync_second_ = sync_first_;
    sync_first_ = true;
  }
  if (in_reset) {
    reset_units();
    return;
  }

  check_retire_order();
  const Cfg &cfg = w.cfg;
  const PipeOut &po = w.pipe;
  const Redirect &redirect = w.redirect.redirect;
  bool redirect_valid = w.redirect.redirect_valid;
  TageFolds folds = hist_.folds();
  PathHist path = hist_.path_hist();

  ubtb_.clock(cfg, po.lookup, po.ubtb_train);
  hist_.clock(po.ctrl, po.hist_s1_push_valid, po.hist_s1_push, po.hist_s1_target, po.hist_override,
              po.hist_override_push, po.hist_override_target, redirect_valid, redirect);
  ras_.clock(cfg, po.ctrl, po.ras_s3_push, po.ras_s3_pop, po.ras_s3_push_addr, redirect_valid, redirect,
             w.ftq.ras_retire_valid, w.ftq.ras_retire);
  upd_.clock(w.upd_in);
  btb_.clock(cfg, po.lookup, po.ctrl, w.upd.fwd, w.upd.btb_bank_req, w.upd.tgt_bank_req, w.pwr.sweep_req);
  tage_.clock(cfg, po.lookup, folds, po.ctrl, w.upd.fwd, w.upd.bim_bank_req, w.upd.tage_bank_req, w.pwr.sweep_req);
  filter_.clock(w.pwr.sweep_req, w.upd.tage_bank_req, w.upd_in.tage_bank_gnt);
  ittage_.clock(cfg, po.lookup, path, po.ctrl, w.upd.fwd, w.upd.itt_bank_req, w.pwr.sweep_req);
  vp_.clock(w.vp_in);
  vpv_.clock(w.vpv_in);
  ftq_.clock(w.ftq_in, w.redirect, w.fetch);
  pipe_.clock(w.pipe_in, w.pipe);
  pwr_.clock(w.pwr_in);

  // Check the invariants
  if (live_.size() != ftq_.count()) {
    fail("FTQ holds " + std::to_string(ftq_.count()) + " entries, but " + std::to_string(live_.size()) +
         " were allocated and not retired or squashed");
  }
  if (!hist_.error().empty()) fail("history: " + hist_.error());
  if (!ras_.error().empty()) fail("return stack: " + ras_.error());
  if (!vp_.error().empty()) fail("value predictor: " + vp_.error());
  if (!vpv_.error().empty()) fail("value tracker: " + vpv_.error());
}

}  // namespace sbp::ref
