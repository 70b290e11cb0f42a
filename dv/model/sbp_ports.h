// Port payloads of sbp_top

#pragma once

#include <cstdint>

#include "sbp_trace.h"

namespace sbp {

constexpr int kFtqDepth = 48;
constexpr int kFtqAllocLimit = 47;
constexpr int kCommitLanes = 4;
constexpr int kCommitMax = 8;
constexpr int kRenameLanes = 2;
constexpr int kWritebackPorts = 3;
constexpr uint64_t kVaMask = (1ull << 48) - 1;
constexpr int kUpdRecordWords = 16;

inline int ftq_inc(int idx) { return idx == kFtqDepth - 1 ? 0 : idx + 1; }
inline uint64_t window_base(uint64_t pc) { return pc & ~uint64_t{31}; }
inline int offset_of(uint64_t pc) { return static_cast<int>((pc >> 1) & 15); }

struct FetchBlock {
  int ftq_idx = 0;
  uint64_t start_pc = 0;
  int end_off = 0;
  bool straddle = false;
  bool taken = false;
  int cfi_off = 0;
  Kind cfi_kind = Kind::None;

  // Address of the last halfword of the block
  uint64_t last_pc() const { return window_base(start_pc) + 2 * end_off + (straddle ? 2 : 0); }
  uint64_t fall_through() const { return window_base(start_pc) + 32 + (straddle ? 2 : 0); }
};

struct PdRedirect {
  int ftq_idx = 0;
  bool cfi_valid = false;
  int offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  uint64_t target = 0;
};

struct BeRedirect {
  int ftq_idx = 0;
  int offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
  bool replay = false;
  uint64_t target = 0;
};

struct RenameReq {
  bool valid = false;
  int ftq_idx = 0;
  int offset = 0;
};

struct RenameRsp {
  bool hit = false;
  uint64_t value = 0;
  int tag = 0;
};

struct LoadWb {
  bool valid = false;
  int tag = 0;
  uint64_t value = 0;
};

struct ValueFlush {
  int ftq_idx = 0;
  int offset = 0;
  uint64_t value = 0;
};

struct CommitLane {
  bool valid = false;
  int ftq_idx = 0;
  int offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
  uint64_t target = 0;
  bool is_load = false;
  uint64_t value = 0;
  bool last = false;
};

struct ApbReq {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
};

struct ApbRsp {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

struct PortsIn {
  bool rst_n = false;
  uint64_t boot_addr = 0;
  bool fetch_ready = false;
  bool pd_valid = false;
  PdRedirect pd;
  RenameReq rename[kRenameLanes];
  LoadWb wb[kWritebackPorts];
  CommitLane commit[kCommitLanes];
  int commit_count = 0;
  bool be_valid = false;
  BeRedirect be;
  ApbReq apb;
};

struct PortsOut {
  bool fetch_valid = false;
  FetchBlock fetch;
  bool flush_valid = false;
  int flush_idx = 0;
  RenameRsp rename[kRenameLanes];
  bool vflush_valid = false;
  ValueFlush vflush;
  ApbRsp apb;

  // Update record from the FTQ to the update engine, an internal wire of the
  // design that the testbench may read. The record is packed as upd_record_t,
  // word [i] holding bits [32i+31:32i].
  bool upd_valid = false;
  uint32_t upd_record[kUpdRecordWords] = {};
};

// A device under test driven one clock at a time
class Dut {
 public:
  virtual ~Dut() = default;
  // Apply this cycle's inputs and settle the outputs before the rising edge
  virtual void drive(const PortsIn &in, PortsOut &out) = 0;
  // Rising edge
  virtual void clock() = 0;
  virtual bool failed() const { return false; }
};

}  // namespace sbp
