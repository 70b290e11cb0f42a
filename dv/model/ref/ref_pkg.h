// Reference model types

#pragma once

#include <array>
#include <cstdint>

#include "sbp_trace.h"

namespace sbp::ref {

// Vectors wider than 64 bits are held as 64-bit words, word [i] holding bits [64i+63:64i]
template <unsigned Bits>
using Wide = std::array<uint64_t, (Bits + 63) / 64>;

// Addresses and windows
constexpr unsigned VaWidth = 48;
constexpr unsigned WindowBytes = 32;
constexpr unsigned WindowLsb = 5;
constexpr unsigned WindowWidth = VaWidth - WindowLsb;
constexpr unsigned HalfwordsPerWindow = 16;
constexpr unsigned OffsetWidth = 4;
constexpr unsigned NumSlots = 2;

using Va = uint64_t;
using Window = uint64_t;
using Offset = uint8_t;
using Value = uint64_t;

constexpr Va VaMask = (Va{1} << VaWidth) - 1;

// Fetch target queue
constexpr unsigned FtqDepth = 48;
constexpr unsigned FtqIdxWidth = 6;
constexpr unsigned FtqAllocLimit = FtqDepth - 1;
using FtqIdx = uint8_t;

// Micro-BTB
constexpr unsigned UbtbEntries = 64;
constexpr unsigned UbtbIdxWidth = 6;

// Main BTB
constexpr unsigned BtbWays = 4;
constexpr unsigned BtbSets = 1024;
constexpr unsigned BtbSetWidth = 10;
constexpr unsigned BtbBanks = 4;
constexpr unsigned BtbBankWidth = 2;
constexpr unsigned BtbRows = 256;
constexpr unsigned BtbRowWidth = 8;
constexpr unsigned BtbTagWidth = 12;
constexpr unsigned BtbNearWidth = 12;
constexpr unsigned BtbWayBits = 64;
constexpr unsigned BtbLineBits = BtbWays * BtbWayBits;

// Far-target table
constexpr unsigned TgtBanks = 2;
constexpr unsigned TgtRows = 128;
constexpr unsigned TgtRowWidth = 7;
constexpr unsigned TgtTagWidth = 15;

// Bimodal base
constexpr unsigned BimEntries = 16384;
constexpr unsigned BimBanks = 4;
constexpr unsigned BimRows = 256;
constexpr unsigned BimRowWidth = 8;
constexpr unsigned BimLineBits = 32;

// Tagged TAGE tables
constexpr unsigned TageTables = 8;
constexpr unsigned TageWays = 2;
constexpr unsigned TageSets = 512;
constexpr unsigned TageIdxWidth = 9;
constexpr unsigned TageBanks = 2;
constexpr unsigned TageRows = 256;
constexpr unsigned TageRowWidth = 8;
constexpr unsigned TageTagWidth = 12;
constexpr unsigned TageCtrWidth = 3;
constexpr unsigned TageUsefulWidth = 2;
constexpr unsigned TageEntryBits = 32;
constexpr unsigned TageLineBits = TageWays * TageEntryBits;
constexpr unsigned TageTableIdWidth = 4;
constexpr std::array<unsigned, TageTables> TageHistLen = {5, 10, 20, 40, 80, 160, 320, 640};

// Global and path history
constexpr unsigned GhistBits = 1024;
constexpr unsigned GhistPtrWidth = 10;
constexpr unsigned PhistBits = 256;
constexpr unsigned PhistPtrWidth = 8;
constexpr unsigned PhistPerCfi = 2;
constexpr unsigned NumFolds = 2 * TageTables;

// ITTAGE
constexpr unsigned IttTables = 3;
constexpr unsigned IttTagWidth = 9;
constexpr unsigned IttLineBits = 64;
constexpr std::array<unsigned, IttTables> IttPathLen = {8, 32, 64};

// Return stack
constexpr unsigned RasCommitDepth = 32;
constexpr unsigned RasCommitPtrWidth = 5;
constexpr unsigned RasSpecDepth = 48;
constexpr unsigned RasSpecPtrWidth = 6;

// Value predictor geometry
constexpr unsigned VpSets = 1024;
constexpr unsigned VpSetWidth = 10;
constexpr unsigned VpNarrowWays = 3;
constexpr unsigned VpWays = VpNarrowWays + 1;
constexpr unsigned VpWayWidth = 2;
constexpr unsigned VpWideWay = 3;
constexpr unsigned VpTagWidth = 6;
constexpr unsigned VpNarrowBits = 16;
constexpr unsigned VpConfWidth = 3;
constexpr unsigned VpLoadsPerBlock = 2;
constexpr unsigned VpTrackerDepth = 64;
constexpr unsigned VpTrackerTagWidth = 6;

// Update and training queues
constexpr unsigned UpdQueueDepth = 16;

// Ports
constexpr unsigned CommitLanes = 4;
constexpr unsigned CommitCountWidth = 4;
constexpr unsigned RenameLanes = 2;
constexpr unsigned WritebackPorts = 3;
constexpr unsigned ApbAddrWidth = 12;
constexpr unsigned ApbDataWidth = 32;

// Write-back buffers of the update engine
constexpr unsigned UpdWbbEntries = 4;
constexpr unsigned BimKeyWidth = BimRowWidth + 2;

// Value predictor entry fields
constexpr unsigned VpStrideWidth = 16;
constexpr unsigned VpRunWidth = 9;
constexpr unsigned VpHistValues = 4;
constexpr unsigned VpRankWidth = 2;
constexpr unsigned VpPatternWidth = VpHistValues * VpRankWidth;
constexpr unsigned VpPatternEntries = 256;
constexpr unsigned VpPatternIndexWidth = 8;
constexpr unsigned VpPatternCtrWidth = 3;
constexpr unsigned VpPatternRotations = 3;
constexpr unsigned VpPatternReadPorts = VpLoadsPerBlock * VpPatternRotations;
constexpr unsigned VpLandings = 2;
constexpr unsigned VpChooserWidth = 2;
constexpr uint8_t VpConfMax = (1u << VpConfWidth) - 1;

// Value store
constexpr unsigned VpBanks = 4;
constexpr unsigned VpBankWidth = 2;
constexpr unsigned VpRows = 256;
constexpr unsigned VpRowWidth = 8;
constexpr unsigned VpMacroBits = 256;
constexpr unsigned VpMacrosPerBank = 3;
constexpr unsigned VpLineBits = VpMacrosPerBank * VpMacroBits;
constexpr unsigned VpTagLsb = VpSetWidth;

// Value buffers and queues
constexpr unsigned VpWbbSlots = 8;
constexpr unsigned VpWbbSlotWidth = 3;
constexpr unsigned VpTrainDepth = 16;
constexpr unsigned VpTrainPtrWidth = 4;
constexpr unsigned VpResetPorts = WritebackPorts;
constexpr unsigned VpEnqueuePorts = CommitLanes + VpResetPorts;
constexpr unsigned VpCountWidth = 7;
constexpr unsigned VpDropCountWidth = 8;

// Confidence steps
constexpr unsigned VpLfsrWidth = 16;
constexpr uint16_t VpLfsrSeed = 0xACE1;
constexpr uint16_t VpLfsrTaps = 0xB400;

// Redirect sources, lowest value has highest priority
enum class RedirectSrc : uint8_t { Backend = 0, Predecode = 1, Override = 2 };

enum class StrideState : uint8_t { Init = 0, Transient = 1, Steady = 2 };

enum class VpOp : uint8_t { Train = 0, Reset = 1 };

// External port payloads

struct FetchBlock {
  FtqIdx ftq_idx = 0;
  Va start_pc = 0;
  Offset end_off = 0;
  bool straddle = false;
  bool taken = false;
  Offset cfi_off = 0;
  Kind cfi_kind = Kind::None;
};

struct PdRedirect {
  FtqIdx ftq_idx = 0;
  bool cfi_valid = false;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  Va target = 0;
};

struct BeRedirect {
  FtqIdx ftq_idx = 0;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
  bool replay = false;
  Va target = 0;
};

struct RenameReq {
  bool valid = false;
  FtqIdx ftq_idx = 0;
  Offset offset = 0;
};

struct RenameRsp {
  bool hit = false;
  Value value = 0;
  uint8_t tag = 0;
};

struct LoadWb {
  bool valid = false;
  uint8_t tag = 0;
  Value value = 0;
};

struct ValueFlush {
  FtqIdx ftq_idx = 0;
  Offset offset = 0;
  Value value = 0;
};

struct CommitLane {
  bool valid = false;
  FtqIdx ftq_idx = 0;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
  Va target = 0;
  bool is_load = false;
  Value value = 0;
  bool last = false;
};

struct ApbReq {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct ApbRsp {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

// Configuration and power

struct Cfg {
  bool en_ubtb = false;
  bool en_btb = false;
  bool en_tage = false;
  bool en_ittage = false;
  bool en_ras = false;
  bool en_vp = false;
  bool gate_en = false;
};

struct Hints {
  bool has_cond = false;
  bool has_ind = false;
  bool has_far = false;
  bool has_load = false;
};

struct LookupEn {
  bool btb = false;
  bool tgt = false;
  bool bim = false;
  uint8_t tage = 0;
  bool ittage = false;
  bool vp = false;
};

struct SweepBusy {
  bool btb = false;
  bool bim = false;
  bool tage = false;
  bool ittage = false;
  bool vp = false;
};

struct PerfEvt {
  bool lookup = false;
  bool override_s3 = false;
  bool redirect_backend = false;
  bool redirect_predecode = false;
  bool redirect_ignored = false;
  bool mispredict_cond = false;
  bool mispredict_ind = false;
  bool mispredict_ret = false;
  uint8_t sram_rd_btb = 0;
  uint8_t sram_rd_bim = 0;
  uint8_t sram_rd_tage = 0;
  uint8_t sram_rd_ittage = 0;
  uint8_t sram_rd_vp = 0;
  uint8_t sram_rd_update = 0;
  uint8_t sram_rd_ftq = 0;
  bool update_drop = false;
  bool update_discard = false;
  bool train_drop = false;
  uint8_t vp_used = 0;
  uint8_t vp_correct = 0;
  bool vp_flush = false;
  uint8_t committed = 0;
};

// Prediction pipeline

struct HistPush {
  uint8_t count = 0;
  uint8_t bits = 0;
};

struct HistCkpt {
  uint16_t ghist_ptr = 0;
  uint8_t phist_ptr = 0;
};

struct RasCkpt {
  uint8_t tosr = 0;
  bool tosr_spec = false;
  uint8_t tosw = 0;
  uint8_t commit_ptr = 0;
  uint8_t commit_depth = 0;
};

struct BlockPred {
  Offset end_off = 0;
  bool straddle = false;
  bool taken = false;
  Offset cfi_off = 0;
  Kind cfi_kind = Kind::None;
  bool cfi_rvc = false;
  Va target = 0;
  HistPush push;
};

struct TageFolds {
  std::array<uint16_t, TageTables> idx{};
  std::array<uint16_t, TageTables> tag{};
};

using PathHist = uint64_t;

struct PathPush {
  bool taken = false;
  Va target = 0;
};

struct PipeCtrl {
  bool s1_valid = false;
  bool s1_fire = false;
  FtqIdx s1_idx = 0;
  bool s2_valid = false;
  bool s2_fire = false;
  FtqIdx s2_idx = 0;
  bool s3_valid = false;
  bool s3_fire = false;
  FtqIdx s3_idx = 0;
  bool s4_valid = false;
  FtqIdx s4_idx = 0;
  bool s5_valid = false;
  FtqIdx s5_idx = 0;
  bool kill_s1 = false;
  bool kill_s2 = false;
  bool kill_s3 = false;
  bool kill_s4 = false;
  bool kill_s5 = false;
};

struct UbtbRsp {
  bool hit = false;
  uint8_t entry = 0;
  BlockPred pred;
  Hints hints;
};

struct UbtbTrain {
  bool valid = false;
  Va start_pc = 0;
  bool hit = false;
  uint8_t entry = 0;
  BlockPred pred;
  Hints hints;
  bool hint_valid = false;
  bool drop = false;
};

struct TageInstall {
  bool valid = false;
  uint8_t set_mask = 0;
};

struct LookupReq {
  bool valid = false;
  Va pc = 0;
  FtqIdx ftq_idx = 0;
  LookupEn en;
};

// BTB

struct BtbSlot {
  bool valid = false;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool far = false;
  uint16_t near = 0;
};

struct BtbWay {
  uint8_t pad = 0;
  bool valid = false;
  uint16_t tag = 0;
  std::array<BtbSlot, NumSlots> slot{};
  Hints hints;
};

struct TgtEntry {
  bool valid = false;
  uint16_t tag = 0;
  uint64_t target = 0;
};

struct BtbRsp {
  bool read = false;
  bool hit = false;
  uint8_t way = 0;
  Hints hints;
  std::array<BtbSlot, NumSlots> slot{};
  std::array<Va, NumSlots> target{};
  uint8_t target_valid = 0;
};

struct BtbMeta {
  bool hit = false;
  uint8_t way = 0;
};

// TAGE

struct TageEntry {
  uint16_t pad = 0;
  bool valid = false;
  uint16_t tag = 0;
  std::array<uint8_t, NumSlots> ctr{};
  uint8_t useful = 0;
};

struct TageRsp {
  uint8_t taken = 0;
  uint8_t from_tagged = 0;
};

struct TageMeta {
  std::array<uint8_t, NumSlots> bim_ctr{};
  uint8_t hit = 0;
  uint8_t hit_way = 0;
  std::array<uint8_t, NumSlots> provider{};
  std::array<uint8_t, NumSlots> alt{};
  std::array<uint8_t, NumSlots> provider_ctr{};
  std::array<uint8_t, NumSlots> provider_useful{};
  uint8_t provider_new = 0;
  uint8_t use_alt = 0;
  uint8_t alt_taken = 0;
  std::array<uint16_t, TageTables> idx{};
  std::array<uint16_t, TageTables> tag{};
};

// ITTAGE

struct IttEntry {
  bool valid = false;
  uint16_t tag = 0;
  uint64_t target = 0;
  uint8_t conf = 0;
  bool useful = false;
  uint8_t pad = 0;
};

struct IttRsp {
  bool hit = false;
  Va target = 0;
};

struct IttMeta {
  uint8_t provider = 0;
  uint8_t alt = 0;
  uint8_t hit = 0;
  uint8_t provider_conf = 0;
  bool provider_useful = false;
  std::array<uint8_t, IttTables> idx{};
  std::array<uint16_t, IttTables> tag{};
};

struct PredMeta {
  BtbMeta btb;
  TageMeta tage;
  IttMeta itt;
};

// FTQ, redirect and retire

struct SlotPred {
  bool valid = false;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
};

struct FtqAlloc {
  Va start_pc = 0;
  BlockPred pred;
  HistCkpt hist;
};

struct FtqS3Write {
  FtqIdx ftq_idx = 0;
  BlockPred pred;
  std::array<SlotPred, NumSlots> slot{};
  Hints hints;
  bool btb_hit = false;
  RasCkpt ras;
  PredMeta meta;
};

struct Redirect {
  RedirectSrc src = RedirectSrc::Backend;
  FtqIdx ftq_idx = 0;
  Va start_pc = 0;
  Offset offset = 0;
  Kind kind = Kind::None;
  bool rvc = false;
  bool taken = false;
  bool replay = false;
  Va target = 0;
  HistCkpt hist;
  HistPush push;
  RasCkpt ras;
};

struct UpdRecord {
  FtqIdx ftq_idx = 0;
  Va start_pc = 0;
  std::array<SlotPred, NumSlots> pred_slot{};
  std::array<SlotPred, NumSlots> slot{};
  std::array<Va, NumSlots> target{};
  bool mispredict = false;
  bool btb_hit = false;
  Hints hints;
  bool has_value_load = false;
  bool meta_valid = false;
  PredMeta meta;
};

struct RasRetire {
  bool push = false;
  bool pop = false;
  Va addr = 0;
};

// Bank ports between the update engine and the table units

struct BtbBankReq {
  bool valid = false;
  bool write = false;
  uint8_t row = 0;
  Wide<BtbLineBits> wdata{};
};

struct TgtBankReq {
  bool valid = false;
  bool write = false;
  uint8_t row = 0;
  TgtEntry wdata;
};

struct BimBankReq {
  bool valid = false;
  bool write = false;
  uint8_t row = 0;
  uint32_t wdata = 0;
};

struct TageBankReq {
  bool valid = false;
  bool write = false;
  uint8_t row = 0;
  uint64_t wdata = 0;
};

struct IttBankReq {
  bool valid = false;
  bool write = false;
  uint8_t row = 0;
  IttEntry wdata;
};

struct BtbBankRsp {
  bool lookup = false;
  uint8_t row = 0;
  Wide<BtbLineBits> data{};
};

struct BimBankRsp {
  bool lookup = false;
  uint8_t row = 0;
  uint32_t data = 0;
};

struct TageBankRsp {
  bool lookup = false;
  uint8_t row = 0;
  uint64_t data = 0;
};

struct IttBankRsp {
  bool lookup = false;
  uint8_t row = 0;
  IttEntry data;
};

struct BtbFwd {
  bool valid = false;
  uint16_t set = 0;
  Wide<BtbLineBits> line{};
};

struct BimFwd {
  bool valid = false;
  uint16_t key = 0;
  uint32_t line = 0;
};

struct TageFwd {
  bool valid = false;
  uint16_t idx = 0;
  uint64_t line = 0;
};

struct IttFwd {
  bool valid = false;
  uint8_t idx = 0;
  IttEntry entry;
};

struct UpdFwd {
  std::array<BtbFwd, UpdWbbEntries> btb{};
  std::array<BimFwd, UpdWbbEntries> bim{};
  std::array<std::array<TageFwd, UpdWbbEntries>, TageTables> tage{};
  std::array<std::array<IttFwd, UpdWbbEntries>, IttTables> itt{};
};

// Value prediction

struct VpStage {
  bool valid = false;
  FtqIdx ftq_idx = 0;
  Va start_pc = 0;
  Offset end_off = 0;
  bool taken = false;
};

using VpSetIdx = uint16_t;
using VpTag = uint8_t;
using VpCount = uint8_t;
using VpPtIdx = uint8_t;
using VpPtEntry = std::array<uint8_t, VpHistValues>;
using VpSlot = uint8_t;

struct VpEntryId {
  uint16_t set = 0;
  uint8_t tag = 0;
};

struct VpRelease {
  bool valid = false;
  FtqIdx ftq_idx = 0;
  Offset offset = 0;
  Value value = 0;
  VpEntryId entry;
};

struct VpVerdict {
  bool valid = false;
  bool correct = false;
  VpEntryId entry;
  Offset offset = 0;
};

struct VpMeta {
  bool valid = false;
  VpTag tag = 0;
  Offset offset = 0;
  uint8_t conf = 0;
  uint8_t chooser = 0;
  StrideState state = StrideState::Init;
  uint16_t stride = 0;
  uint16_t run = 0;
  uint16_t run_limit = 0;
  std::array<uint8_t, VpHistValues> rank{};
  uint8_t pattern = 0;
};

struct VpNarrow {
  VpMeta meta;
  std::array<uint16_t, VpHistValues> values{};
};

struct VpWide {
  VpMeta meta;
  std::array<Value, VpHistValues> values{};
};

struct VpRow {
  uint8_t keep = 0;
  VpWide wide;
  std::array<VpNarrow, VpNarrowWays> narrow{};
};

struct VpEntry {
  VpMeta meta;
  std::array<Value, VpHistValues> values{};
};

struct VpTrain {
  VpOp op = VpOp::Train;
  VpSetIdx set = 0;
  VpTag tag = 0;
  Offset offset = 0;
  Value value = 0;
  bool owned = false;
  bool fresh = false;
};

struct VpRecord {
  bool valid = false;
  VpSetIdx set = 0;
  VpTag tag = 0;
  Offset start_off = 0;
  Offset end_off = 0;
  uint8_t slot_valid = 0;
  std::array<Offset, VpLoadsPerBlock> slot_off{};
};

// Package helpers

inline Window window_of(Va pc) { return (pc & VaMask) >> WindowLsb; }

inline Offset offset_of(Va pc) { return static_cast<Offset>((pc >> 1) & 0xF); }

inline Va next_window(Va pc) { return (((pc & VaMask) >> WindowLsb) + 1) << WindowLsb & VaMask; }

inline bool is_call(Kind kind) { return kind == Kind::Call || kind == Kind::ICall; }

inline bool is_indirect(Kind kind) { return kind == Kind::Ind || kind == Kind::ICall; }

inline bool is_uncond(Kind kind) { return kind != Kind::None && kind != Kind::Cond; }

inline FtqIdx ftq_age(FtqIdx idx, FtqIdx head) {
  return static_cast<FtqIdx>(idx >= head ? idx - head : idx + FtqDepth - head);
}

inline FtqIdx ftq_inc(FtqIdx idx) { return idx == FtqDepth - 1 ? 0 : static_cast<FtqIdx>(idx + 1); }

inline VpSetIdx vp_set_of(Va pc) { return static_cast<VpSetIdx>((pc >> WindowLsb) & (VpSets - 1)); }

inline VpTag vp_tag_of(Va pc) {
  return static_cast<VpTag>((pc >> (WindowLsb + VpTagLsb)) & ((1u << VpTagWidth) - 1));
}

// Row layouts, first SV field at the top bits

inline uint64_t bits_of(uint64_t word, unsigned lsb, unsigned width) {
  return (word >> lsb) & ((width == 64 ? 0 : (uint64_t{1} << width)) - 1);
}

inline uint8_t pack_hints(const Hints &hints) {
  return static_cast<uint8_t>(hints.has_cond << 3 | hints.has_ind << 2 | hints.has_far << 1 | hints.has_load);
}

inline Hints unpack_hints(uint64_t word) {
  Hints hints;
  hints.has_cond = word >> 3 & 1;
  hints.has_ind = word >> 2 & 1;
  hints.has_far = word >> 1 & 1;
  hints.has_load = word & 1;
  return hints;
}

inline uint32_t pack_btb_slot(const BtbSlot &slot) {
  return static_cast<uint32_t>(slot.valid) << 21 | static_cast<uint32_t>(slot.offset & 0xF) << 17 |
         static_cast<uint32_t>(slot.kind) << 14 | static_cast<uint32_t>(slot.rvc) << 13 |
         static_cast<uint32_t>(slot.far) << 12 | (slot.near & 0xFFF);
}

inline BtbSlot unpack_btb_slot(uint64_t word) {
  BtbSlot slot;
  slot.valid = bits_of(word, 21, 1);
  slot.offset = static_cast<Offset>(bits_of(word, 17, 4));
  slot.kind = static_cast<Kind>(bits_of(word, 14, 3));
  slot.rvc = bits_of(word, 13, 1);
  slot.far = bits_of(word, 12, 1);
  slot.near = static_cast<uint16_t>(bits_of(word, 0, 12));
  return slot;
}

inline uint64_t pack_btb_way(const BtbWay &way) {
  return uint64_t{way.pad & 7u} << 61 | uint64_t{way.valid} << 60 | uint64_t{way.tag & 0xFFFu} << 48 |
         uint64_t{pack_btb_slot(way.slot[1])} << 26 | uint64_t{pack_btb_slot(way.slot[0])} << 4 |
         pack_hints(way.hints);
}

inline BtbWay unpack_btb_way(uint64_t word) {
  BtbWay way;
  way.pad = static_cast<uint8_t>(bits_of(word, 61, 3));
  way.valid = bits_of(word, 60, 1);
  way.tag = static_cast<uint16_t>(bits_of(word, 48, 12));
  way.slot[1] = unpack_btb_slot(bits_of(word, 26, 22));
  way.slot[0] = unpack_btb_slot(bits_of(word, 4, 22));
  way.hints = unpack_hints(word);
  return way;
}

inline uint64_t pack_tgt_entry(const TgtEntry &entry) {
  return uint64_t{entry.valid} << 62 | uint64_t{entry.tag & 0x7FFFu} << 47 | (entry.target & ((uint64_t{1} << 47) - 1));
}

inline TgtEntry unpack_tgt_entry(uint64_t word) {
  TgtEntry entry;
  entry.valid = bits_of(word, 62, 1);
  entry.tag = static_cast<uint16_t>(bits_of(word, 47, 15));
  entry.target = bits_of(word, 0, 47);
  return entry;
}

inline uint32_t pack_tage_entry(const TageEntry &entry) {
  return static_cast<uint32_t>(entry.pad & 0x7FFu) << 21 | static_cast<uint32_t>(entry.valid) << 20 |
         static_cast<uint32_t>(entry.tag & 0xFFFu) << 8 | static_cast<uint32_t>(entry.ctr[1] & 7u) << 5 |
         static_cast<uint32_t>(entry.ctr[0] & 7u) << 2 | (entry.useful & 3u);
}

inline TageEntry unpack_tage_entry(uint64_t word) {
  TageEntry entry;
  entry.pad = static_cast<uint16_t>(bits_of(word, 21, 11));
  entry.valid = bits_of(word, 20, 1);
  entry.tag = static_cast<uint16_t>(bits_of(word, 8, 12));
  entry.ctr[1] = static_cast<uint8_t>(bits_of(word, 5, 3));
  entry.ctr[0] = static_cast<uint8_t>(bits_of(word, 2, 3));
  entry.useful = static_cast<uint8_t>(bits_of(word, 0, 2));
  return entry;
}

inline uint64_t pack_itt_entry(const IttEntry &entry) {
  return uint64_t{entry.valid} << 63 | uint64_t{entry.tag & 0x1FFu} << 54 |
         (entry.target & ((uint64_t{1} << 47) - 1)) << 7 | uint64_t{entry.conf & 3u} << 5 |
         uint64_t{entry.useful} << 4 | (entry.pad & 0xFu);
}

inline IttEntry unpack_itt_entry(uint64_t word) {
  IttEntry entry;
  entry.valid = bits_of(word, 63, 1);
  entry.tag = static_cast<uint16_t>(bits_of(word, 54, 9));
  entry.target = bits_of(word, 7, 47);
  entry.conf = static_cast<uint8_t>(bits_of(word, 5, 2));
  entry.useful = bits_of(word, 4, 1);
  entry.pad = static_cast<uint8_t>(bits_of(word, 0, 4));
  return entry;
}

}  // namespace sbp::ref
