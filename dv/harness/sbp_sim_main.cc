// Verilator harness for sbp_top

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vsbp_top.h"
#include "Vsbp_top___024root.h"
#include "ref_compare.h"
#include "sbp_bench.h"
#include "verilated.h"

using namespace sbp;

namespace {

// Packs fields in declaration order, first field at the most significant bit
class Packer {
 public:
  explicit Packer(int width) : pos_(width) {}
  void put(uint64_t value, int bits) {
    pos_ -= bits;
    for (int i = 0; i < bits; i++) {
      if (value >> i & 1) words[(pos_ + i) / 32] |= 1u << ((pos_ + i) % 32);
    }
  }
  uint32_t words[20] = {};

 private:
  int pos_;
};

class Unpacker {
 public:
  Unpacker(const uint32_t *words, int width) : words_(words), pos_(width) {}
  uint64_t get(int bits) {
    pos_ -= bits;
    uint64_t value = 0;
    for (int i = 0; i < bits; i++) {
      if (words_[(pos_ + i) / 32] >> ((pos_ + i) % 32) & 1) value |= 1ull << i;
    }
    return value;
  }

 private:
  const uint32_t *words_;
  int pos_;
};

template <std::size_t N>
void store(VlWide<N> &signal, const uint32_t *words) {
  for (std::size_t i = 0; i < N; i++) signal[i] = words[i];
}
void store(QData &signal, const uint32_t *words) { signal = words[0] | static_cast<uint64_t>(words[1]) << 32; }
void store(IData &signal, const uint32_t *words) { signal = words[0]; }

template <std::size_t N>
void fetch(const VlWide<N> &signal, uint32_t *words) {
  for (std::size_t i = 0; i < N; i++) words[i] = signal[i];
}
void fetch(const QData &signal, uint32_t *words) {
  words[0] = static_cast<uint32_t>(signal);
  words[1] = static_cast<uint32_t>(signal >> 32);
}

constexpr int kIdx = 6;
constexpr int kVa = 48;

class VerilatedDut : public Dut {
 public:
  explicit VerilatedDut(VerilatedContext *context) : context_(context), top_(new Vsbp_top(context, "top")) {
    // Give the asynchronous reset a falling edge, because flops start random
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    context_->timeInc(1);
    top_->rst_ni = 0;
    top_->eval();

    // Clock once in reset too. A synchronized reset net that starts low has no
    // falling edge, and the flops behind it would stay random until a clock.
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
  }
  ~VerilatedDut() override { top_->final(); }

  void drive(const PortsIn &in, PortsOut &out) override {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    top_->boot_addr_i = in.boot_addr & kVaMask;
    top_->fetch_ready_i = in.fetch_ready;
    top_->pd_valid_i = in.pd_valid;
    top_->be_valid_i = in.be_valid;
    top_->commit_count_i = static_cast<CData>(in.commit_count);
    {
      Packer p(63);
      p.put(static_cast<uint64_t>(in.pd.ftq_idx), kIdx);
      p.put(in.pd.cfi_valid, 1);
      p.put(static_cast<uint64_t>(in.pd.offset), 4);
      p.put(static_cast<uint64_t>(in.pd.kind), 3);
      p.put(in.pd.rvc, 1);
      p.put(in.pd.target, kVa);
      store(top_->pd_redirect_i, p.words);
    }
    {
      Packer p(64);
      p.put(static_cast<uint64_t>(in.be.ftq_idx), kIdx);
      p.put(static_cast<uint64_t>(in.be.offset), 4);
      p.put(static_cast<uint64_t>(in.be.kind), 3);
      p.put(in.be.rvc, 1);
      p.put(in.be.taken, 1);
      p.put(in.be.replay, 1);
      p.put(in.be.target, kVa);
      store(top_->be_redirect_i, p.words);
    }
    {
      Packer p(2 * 11);
      for (int lane = kRenameLanes - 1; lane >= 0; lane--) {
        p.put(in.rename[lane].valid, 1);
        p.put(static_cast<uint64_t>(in.rename[lane].ftq_idx), kIdx);
        p.put(static_cast<uint64_t>(in.rename[lane].offset), 4);
      }
      store(top_->rename_req_i, p.words);
    }
    {
      Packer p(3 * 71);
      for (int port = kWritebackPorts - 1; port >= 0; port--) {
        p.put(in.wb[port].valid, 1);
        p.put(static_cast<uint64_t>(in.wb[port].tag), 6);
        p.put(in.wb[port].value, 64);
      }
      store(top_->load_wb_i, p.words);
    }
    {
      Packer p(4 * 130);
      for (int lane = kCommitLanes - 1; lane >= 0; lane--) {
        const CommitLane &c = in.commit[lane];
        p.put(c.valid, 1);
        p.put(static_cast<uint64_t>(c.ftq_idx), kIdx);
        p.put(static_cast<uint64_t>(c.offset), 4);
        p.put(static_cast<uint64_t>(c.kind), 3);
        p.put(c.rvc, 1);
        p.put(c.taken, 1);
        p.put(c.target, kVa);
        p.put(c.is_load, 1);
        p.put(c.value, 64);
        p.put(c.last, 1);
      }
      store(top_->commit_i, p.words);
    }
    {
      Packer p(54);
      p.put(in.apb.psel, 1);
      p.put(in.apb.penable, 1);
      p.put(in.apb.pwrite, 1);
      p.put(in.apb.paddr, 12);
      p.put(in.apb.pwdata, 32);
      p.put(in.apb.pstrb, 4);
      p.put(in.apb.pprot, 3);
      store(top_->apb_req_i, p.words);
    }
    top_->eval();

    out = PortsOut{};
    out.fetch_valid = top_->fetch_valid_o;
    {
      uint32_t words[20] = {};
      fetch(top_->fetch_block_o, words);
      Unpacker u(words, 67);
      out.fetch.ftq_idx = static_cast<int>(u.get(kIdx));
      out.fetch.start_pc = u.get(kVa);
      out.fetch.end_off = static_cast<int>(u.get(4));
      out.fetch.straddle = u.get(1);
      out.fetch.taken = u.get(1);
      out.fetch.cfi_off = static_cast<int>(u.get(4));
      out.fetch.cfi_kind = static_cast<Kind>(u.get(3));
    }
    out.flush_valid = top_->fetch_flush_valid_o;
    out.flush_idx = top_->fetch_flush_idx_o;
    {
      uint32_t words[20] = {};
      fetch(top_->rename_rsp_o, words);
      Unpacker u(words, 2 * 71);
      for (int lane = kRenameLanes - 1; lane >= 0; lane--) {
        out.rename[lane].hit = u.get(1);
        out.rename[lane].value = u.get(64);
        out.rename[lane].tag = static_cast<int>(u.get(6));
      }
    }
    out.vflush_valid = top_->vflush_valid_o;
    {
      uint32_t words[20] = {};
      fetch(top_->vflush_o, words);
      Unpacker u(words, 74);
      out.vflush.ftq_idx = static_cast<int>(u.get(kIdx));
      out.vflush.offset = static_cast<int>(u.get(4));
      out.vflush.value = u.get(64);
    }
    {
      uint32_t words[20] = {};
      fetch(top_->apb_rsp_o, words);
      Unpacker u(words, 34);
      out.apb.prdata = static_cast<uint32_t>(u.get(32));
      out.apb.pready = u.get(1);
      out.apb.pslverr = u.get(1);
    }

    // Read the update record wire
    out.upd_valid = top_->rootp->sbp_top__DOT__upd_valid;
    static_assert(sizeof(top_->rootp->sbp_top__DOT__upd_record) == sizeof(out.upd_record), "update record words");
    fetch(top_->rootp->sbp_top__DOT__upd_record, out.upd_record);
  }

  void clock() override {
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
  }

  // With keep_going an assertion is still a failure, reported when the run ends
  bool failed() const override { return !keep_going && (context_->gotError() || context_->gotFinish()); }
  bool keep_going = false;

 private:
  VerilatedContext *context_;
  std::unique_ptr<Vsbp_top> top_;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  std::string test;
  std::string trace_dir = "build/traces";
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+traces=", 8)) trace_dir = argv[i] + 8;
  }
  TestSpec spec;
  if (!find_test(test, spec)) {
    printf("FAIL unknown test '%s'; tests:", test.c_str());
    for (const std::string &name : test_names()) printf(" %s", name.c_str());
    for (const std::string &name : value_test_names()) printf(" %s", name.c_str());
    printf("\n");
    return 2;
  }
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+seed=", 6)) spec.seed = strtoull(argv[i] + 6, nullptr, 0);
  }
  printf("%s: seed %llu\n", spec.name.c_str(), static_cast<unsigned long long>(spec.seed));
  VerilatedDut dut(context.get());
  bool lockstep = true;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "+keep_going")) dut.keep_going = true;
    if (!strcmp(argv[i], "+no_ref")) lockstep = false;
  }

  // Run the design in lockstep with the reference model unless told not to
  int failures = 0;
  if (lockstep) {
    ref::RefCompare compare(dut);
    failures = run_test(spec, compare, trace_dir);
    printf("%s: lockstep with the reference model, %llu cycles and %llu update records compared, %s\n",
           spec.name.c_str(), static_cast<unsigned long long>(compare.cycles_compared()),
           static_cast<unsigned long long>(compare.records_compared()),
           compare.report().empty() ? "no mismatch" : "MISMATCH");
    if (!compare.report().empty()) {
      printf("FAIL the design and the reference model differ\n");
      failures++;
    }
  } else {
    printf("%s: reference model not run (+no_ref)\n", spec.name.c_str());
    failures = run_test(spec, dut, trace_dir);
  }
  if (context->gotError()) {
    printf("FAIL design assertions fired during the run\n");
    failures++;
  }
  printf("%s: %s\n", spec.name.c_str(), failures ? "FAILED" : "PASSED");
  return failures ? 1 : 0;
}
