// Registers, enables and counters

#include "ref_pwr.h"

namespace sbp::ref {

namespace {

constexpr uint32_t CtrlWritable = SBP_CTRL_UBTB_EN | SBP_CTRL_BTB_EN | SBP_CTRL_TAGE_EN | SBP_CTRL_ITTAGE_EN |
                                  SBP_CTRL_RAS_EN | SBP_CTRL_VP_EN | SBP_CTRL_GATE_EN |
                                  SBP_CTRL_CLK_FORCE;

uint32_t byte_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (unsigned byte = 0; byte < 4; byte++) {
    if (strobe >> byte & 1) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

}  // namespace

void RefPwr::reset() {
  ctrl_ = SBP_CTRL_RESET;
  sweep_req_ = false;
  captured_ = false;
  captured_data_ = 0;
  captured_error_ = false;
  counters_.fill(0);
  work_q_ = 0;
  latch_valid_ = false;
  latch_counter_ = 0;
  latch_high_ = 0;
}

Cfg RefPwr::cfg() const {
  Cfg cfg;
  cfg.en_ubtb = ctrl_ & SBP_CTRL_UBTB_EN;
  cfg.en_btb = ctrl_ & SBP_CTRL_BTB_EN;
  cfg.en_tage = ctrl_ & SBP_CTRL_TAGE_EN;
  cfg.en_ittage = ctrl_ & SBP_CTRL_ITTAGE_EN;
  cfg.en_ras = ctrl_ & SBP_CTRL_RAS_EN;
  cfg.en_vp = ctrl_ & SBP_CTRL_VP_EN;
  cfg.gate_en = ctrl_ & SBP_CTRL_GATE_EN;
  return cfg;
}

// Group bits in STATUS order: pipe, tables, update, value, tracker
uint8_t RefPwr::work_bits(const ClockWork &work) {
  return static_cast<uint8_t>(work.pipe | work.table << 1 | work.upd << 2 | work.vp << 3 | work.vpv << 4);
}

uint8_t RefPwr::clock_enables(const PwrIn &in) const {
  uint8_t enables = work_bits(in.work) | work_q_;
  if (ctrl_ & SBP_CTRL_CLK_FORCE) enables = 0x1F;
  return enables;
}

// Register value as seen by a transfer captured in this cycle
RefPwr::Decode RefPwr::decode(const PwrIn &in) const {
  Decode result;
  uint32_t addr = in.apb.paddr & 0xFFCu;
  result.mapped = true;
  if (addr == SBP_ID) {
    result.data = SBP_ID_VALUE;
    result.read_only = true;
  } else if (addr == SBP_VERSION) {
    result.data = SBP_VERSION_VALUE;
    result.read_only = true;
  } else if (addr == SBP_CTRL) {
    result.data = ctrl_;
  } else if (addr == SBP_STATUS) {
    result.read_only = true;
    result.data = (in.sweep_busy.btb ? SBP_STATUS_BTB_SWEEP : 0) | (in.sweep_busy.bim ? SBP_STATUS_BIM_SWEEP : 0) |
                  (in.sweep_busy.tage ? SBP_STATUS_TAGE_SWEEP : 0) |
                  (in.sweep_busy.ittage ? SBP_STATUS_ITTAGE_SWEEP : 0) | (in.sweep_busy.vp ? SBP_STATUS_VP_SWEEP : 0) |
                  (in.stall ? SBP_STATUS_IDLE : 0) | uint32_t{clock_enables(in)} << 16;
  } else if (addr == SBP_CMD) {
    result.data = 0;
  } else if (addr >= SBP_COUNTER_LO(0) && addr <= SBP_COUNTER_HI(NumCounters - 1)) {
    unsigned index = (addr - SBP_COUNTER_BASE) / 8;
    bool high = addr & 4;
    if (!high) {
      result.data = static_cast<uint32_t>(counters_[index]);
    } else if (latch_valid_ && latch_counter_ == index) {
      result.data = latch_high_;
    } else {
      result.data = static_cast<uint32_t>(counters_[index] >> 32);
    }
  } else {
    result.mapped = false;
  }
  if (in.apb.pwrite) result.data = 0;
  return result;
}

PwrOut RefPwr::evaluate(const PwrIn &in) const {
  PwrOut out;
  out.cfg = cfg();
  out.sweep_req = sweep_req_;
  out.clock_en = clock_enables(in);
  if (in.apb.psel && in.apb.penable && captured_) {
    out.apb.pready = true;
    out.apb.prdata = captured_data_;
    out.apb.pslverr = captured_error_;
  }
  return out;
}

std::array<uint64_t, RefPwr::NumCounters> RefPwr::increments(const PwrIn &in) const {
  const PerfEvt &perf = in.perf;
  std::array<uint64_t, NumCounters> add{};
  add[SBP_CNT_LOOKUP] = perf.lookup;
  add[SBP_CNT_OVERRIDE] = perf.override_s3;
  add[SBP_CNT_REDIRECT_BACKEND] = perf.redirect_backend;
  add[SBP_CNT_REDIRECT_PREDECODE] = perf.redirect_predecode;
  add[SBP_CNT_REDIRECT_IGNORED] = perf.redirect_ignored;
  add[SBP_CNT_MISPREDICT_COND] = perf.mispredict_cond;
  add[SBP_CNT_MISPREDICT_IND] = perf.mispredict_ind;
  add[SBP_CNT_MISPREDICT_RET] = perf.mispredict_ret;
  add[SBP_CNT_SRAM_RD_BTB] = perf.sram_rd_btb;
  add[SBP_CNT_SRAM_RD_BIM] = perf.sram_rd_bim;
  add[SBP_CNT_SRAM_RD_TAGE] = perf.sram_rd_tage;
  add[SBP_CNT_SRAM_RD_ITTAGE] = perf.sram_rd_ittage;
  add[SBP_CNT_SRAM_RD_VP] = perf.sram_rd_vp;
  add[SBP_CNT_SRAM_RD_UPDATE] = perf.sram_rd_update;
  add[SBP_CNT_SRAM_RD_FTQ] = perf.sram_rd_ftq;
  add[SBP_CNT_SRAM_RD_TOTAL] = add[SBP_CNT_SRAM_RD_BTB] + add[SBP_CNT_SRAM_RD_BIM] + add[SBP_CNT_SRAM_RD_TAGE] +
                               add[SBP_CNT_SRAM_RD_ITTAGE] + add[SBP_CNT_SRAM_RD_VP] + add[SBP_CNT_SRAM_RD_UPDATE] +
                               add[SBP_CNT_SRAM_RD_FTQ];
  add[SBP_CNT_UPDATE_DROP] = perf.update_drop;
  add[SBP_CNT_UPDATE_DISCARD] = perf.update_discard;
  add[SBP_CNT_TRAIN_DROP] = perf.train_drop;
  add[SBP_CNT_VP_USED] = perf.vp_used;
  add[SBP_CNT_VP_CORRECT] = perf.vp_correct;
  add[SBP_CNT_VP_FLUSH] = perf.vp_flush;
  add[SBP_CNT_COMMITTED] = perf.committed;
  add[SBP_CNT_IDLE] = in.stall;
  add[SBP_CNT_CYCLE] = 1;
  uint8_t enables = clock_enables(in);
  for (unsigned group = 0; group < ClockGroups; group++) add[SBP_CNT_GATED_PIPE + group] = !(enables >> group & 1);
  return add;
}

void RefPwr::clock(const PwrIn &in) {
  const ApbReq &apb = in.apb;
  bool setup = apb.psel && !apb.penable;
  bool access = apb.psel && apb.penable;
  bool complete = access && captured_;
  Decode decoded = decode(in);
  std::array<uint64_t, NumCounters> add = increments(in);
  std::array<uint64_t, NumCounters> before = counters_;

  // Decode the write of a completing transfer
  bool write_ok = complete && apb.pwrite && !captured_error_;
  bool clear = false;
  bool counter_written = false;
  unsigned written_index = 0;
  uint32_t addr = apb.paddr & 0xFFCu;
  uint32_t mask = byte_mask(apb.pstrb);
  sweep_req_ = false;
  if (write_ok) {
    if (addr == SBP_CTRL) {
      ctrl_ = (ctrl_ & ~(mask & CtrlWritable)) | (apb.pwdata & mask & CtrlWritable);
    } else if (addr == SBP_CMD) {
      if (mask & 0xFF) {
        sweep_req_ = apb.pwdata & SBP_CMD_SWEEP;
        clear = apb.pwdata & SBP_CMD_CLEAR;
      }
    } else if (addr >= SBP_COUNTER_LO(0) && addr <= SBP_COUNTER_HI(NumCounters - 1)) {
      counter_written = true;
      written_index = (addr - SBP_COUNTER_BASE) / 8;
    }
  }

  // Load written counter bytes, then add this cycle's events
  for (unsigned index = 0; index < NumCounters; index++) {
    uint64_t value = clear ? 0 : counters_[index];
    if (counter_written && index == written_index) {
      unsigned shift = (addr & 4) ? 32 : 0;
      uint64_t word_mask = uint64_t{mask} << shift;
      value = (value & ~word_mask) | (uint64_t{apb.pwdata} << shift & word_mask);
    }
    counters_[index] = value + add[index];
  }

  // Latch the high word on a low-word read capture
  bool capture = setup || (access && !captured_);
  if (clear || counter_written) latch_valid_ = false;
  if (capture && !apb.pwrite && decoded.mapped && addr >= SBP_COUNTER_LO(0) &&
      addr <= SBP_COUNTER_HI(NumCounters - 1) && !(addr & 4)) {
    unsigned index = (addr - SBP_COUNTER_BASE) / 8;
    latch_valid_ = true;
    latch_counter_ = index;
    latch_high_ = static_cast<uint32_t>(before[index] >> 32);
  }

  // Keep the work of this cycle for the one-cycle tail
  work_q_ = work_bits(in.work);

  // Capture at the end of the first cycle of a transfer
  if (capture) {
    captured_ = true;
    captured_data_ = decoded.data;
    captured_error_ = !decoded.mapped || (apb.pwrite && decoded.read_only);
  } else if (complete || !apb.psel) {
    captured_ = false;
  }
}

}  // namespace sbp::ref
