// Harness self-test on the reference model

#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "ref_compare.h"
#include "ref_top.h"
#include "sbp_bench.h"
#include "sbp_port_model.h"

using namespace sbp;

namespace {

// Feed the port model a broken sequence and count the errors it reports
int broken_sequences() {
  int missed = 0;
  auto expect_error = [&missed](const char *what, int errors) {
    printf("checker: %s -> %d errors%s\n", what, errors, errors ? "" : " (MISSED)");
    if (!errors) missed++;
  };
  auto block = [](int idx, uint64_t pc) {
    PortsOut out;
    out.fetch_valid = true;
    out.fetch.ftq_idx = idx;
    out.fetch.start_pc = pc;
    out.fetch.end_off = 15;
    return out;
  };
  PortsIn ready;
  ready.rst_n = true;
  ready.fetch_ready = true;

  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(2, 0x1020));
    expect_error("index out of order", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1040));
    expect_error("not-taken block not followed by its fall-through", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsIn redirect = ready;
    redirect.be_valid = true;
    redirect.be.ftq_idx = 0;
    redirect.be.offset = 2;
    redirect.be.target = 0x2000;
    model.step(2, redirect, PortsOut{});
    model.step(3, ready, PortsOut{});
    expect_error("no fetch flush after a redirect", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsIn redirect = ready;
    redirect.be_valid = true;
    redirect.be.ftq_idx = 0;
    redirect.be.target = 0x2000;
    model.step(2, redirect, PortsOut{});
    PortsOut flush;
    flush.flush_valid = true;
    flush.flush_idx = 1;
    model.step(3, ready, flush);
    model.step(4, ready, PortsOut{});
    model.step(5, ready, block(1, 0x2000));
    expect_error("corrected block later than two cycles", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsIn rename = ready;
    rename.rename[0] = RenameReq{true, 0, 3};
    model.step(2, rename, PortsOut{});
    PortsOut answer;
    answer.rename[0] = RenameRsp{true, 5, 9};
    model.step(3, ready, answer);
    PortsIn wb = ready;
    wb.wb[1] = LoadWb{true, 9, 6};
    model.step(4, wb, PortsOut{});
    PortsOut flush;
    flush.vflush_valid = true;
    flush.vflush = ValueFlush{0, 3, 5};
    model.step(5, ready, flush);
    expect_error("value flush with the predicted instead of the correct value", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsIn rename = ready;
    rename.rename[0] = RenameReq{true, 0, 3};
    model.step(2, rename, PortsOut{});
    PortsOut answer;
    answer.rename[0] = RenameRsp{true, 5, 9};
    model.step(3, ready, answer);
    PortsIn wb = ready;
    wb.wb[0] = LoadWb{true, 9, 5};
    model.step(4, wb, PortsOut{});
    PortsOut flush;
    flush.vflush_valid = true;
    flush.vflush = ValueFlush{0, 3, 5};
    model.step(5, ready, flush);
    expect_error("value flush for a correct value", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    PortsIn commit = ready;
    commit.commit[0].valid = true;
    commit.commit[0].ftq_idx = 7;
    commit.commit_count = 1;
    model.step(1, commit, PortsOut{});
    expect_error("commit for an index not in flight", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsOut answer;
    answer.rename[1] = RenameRsp{true, 5, 9};
    model.step(2, ready, answer);
    expect_error("rename hit without a request", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    PortsIn redirect = ready;
    redirect.pd_valid = true;
    redirect.pd.ftq_idx = 0;
    redirect.pd.cfi_valid = true;
    redirect.pd.offset = 2;
    redirect.pd.kind = Kind::Jump;
    redirect.pd.target = 0x3000;
    PortsOut override_flush;
    override_flush.flush_valid = true;
    override_flush.flush_idx = 0;
    model.step(2, redirect, override_flush);
    model.step(3, ready, block(0, 0x1000));
    model.step(4, ready, PortsOut{});
    expect_error("correction that met an override never applied", log.errors());
  }

  // Rename block 0 offset 3, first offered in cycle 1, in the given cycles
  struct Ask {
    uint64_t cycle = 0;
    RenameRsp lane0;
    bool both = false;
    RenameRsp lane1;
  };
  auto rename_run = [&](const std::vector<Ask> &asks, uint64_t wb_cycle) {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    for (uint64_t cycle = 2; cycle <= asks.back().cycle + 1; cycle++) {
      PortsIn in = ready;
      PortsOut out;
      for (const Ask &ask : asks) {
        if (ask.cycle == cycle) {
          in.rename[0] = RenameReq{true, 0, 3};
          if (ask.both) in.rename[1] = RenameReq{true, 0, 3};
        }
        if (ask.cycle + 1 == cycle) {
          out.rename[0] = ask.lane0;
          if (ask.both) out.rename[1] = ask.lane1;
        }
      }
      if (cycle == wb_cycle) in.wb[0] = LoadWb{true, 9, 5};
      model.step(cycle, in, out);
    }
    return log.errors();
  };
  auto expect_clean = [&missed](const char *what, int errors) {
    printf("checker: %s -> %d errors%s\n", what, errors, errors ? " (FALSE ALARM)" : "");
    if (errors) missed++;
  };
  auto once = [](uint64_t cycle, const RenameRsp &rsp) { return Ask{cycle, rsp, false, rsp}; };
  const RenameRsp miss;
  const RenameRsp hit{true, 5, 9};
  const RenameRsp other{true, 5, 10};
  expect_clean("rename misses before the release, then hits up to the writeback cycle",
               rename_run({once(2, miss), once(4, miss), once(7, hit), once(9, hit)}, 9));
  expect_clean("rename hits, then misses after the writeback", rename_run({once(3, hit), once(6, miss)}, 5));
  expect_error("rename misses five cycles after the first offer, then hits", rename_run({once(6, miss), once(8, hit)}, 0));
  expect_error("rename hits, then misses while held", rename_run({once(3, hit), once(5, miss)}, 0));
  expect_error("rename hits, then hits with another tag", rename_run({once(3, hit), once(5, other)}, 0));
  expect_error("rename hits after the writeback", rename_run({once(3, hit), once(6, hit)}, 5));
  expect_error("two rename lanes of one cycle answered differently", rename_run({{3, miss, true, hit}}, 0));

  // Meet the override of block 1 with a correction and show the corrected block at t+4
  auto meet_run = [&](bool stall_resend, Log &log) {
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1020));
    PortsIn redirect = ready;
    redirect.pd_valid = true;
    redirect.pd.ftq_idx = 1;
    redirect.pd.cfi_valid = true;
    redirect.pd.offset = 3;
    redirect.pd.kind = Kind::Jump;
    redirect.pd.target = 0x3000;
    PortsOut override_flush;
    override_flush.flush_valid = true;
    override_flush.flush_idx = 1;
    model.step(3, redirect, override_flush);
    PortsOut resend = block(1, 0x1020);
    resend.flush_valid = true;
    resend.flush_idx = 2;
    PortsIn stalled = ready;
    stalled.fetch_ready = false;
    model.step(4, stall_resend ? stalled : ready, resend);
    model.step(5, ready, stall_resend ? block(1, 0x1020) : PortsOut{});
    model.step(6, ready, PortsOut{});
    model.step(7, ready, block(2, 0x3000));
    model.step(8, ready, PortsOut{});
  };
  {
    Log log;
    log.max_printed = 0;
    meet_run(false, log);
    expect_error("correction that met an override, corrected block after t+3", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    meet_run(true, log);
    printf("checker: the same with the block sent again stalled one cycle -> %d errors%s\n", log.errors(),
           log.errors() ? " (FALSE ALARM)" : "");
    if (log.errors()) missed++;
  }
  return missed;
}

// Reference model with one output changed in one cycle
class AlteredModel : public Dut {
 public:
  AlteredModel(const std::string &field, uint64_t when) : field_(field), when_(when) {}

  void drive(const PortsIn &in, PortsOut &out) override {
    model_.drive(in, out);

    // Change a field of the first valid update record from the given cycle on
    if (field_ == "upd_record" && cycle_ >= when_ && out.upd_valid && !changed_) {
      out.upd_record[0] ^= 1;
      changed_ = true;
    }
    if (cycle_ != when_) return;
    if (field_ == "fetch_block") out.fetch.end_off ^= 1;
    if (field_ == "fetch_valid") out.fetch_valid = !out.fetch_valid;
    if (field_ == "fetch_flush") out.flush_valid = !out.flush_valid;
    if (field_ == "rename") out.rename[1].hit = !out.rename[1].hit;
    if (field_ == "vflush") out.vflush_valid = !out.vflush_valid;
    if (field_ == "apb") out.apb.pready = !out.apb.pready;
    if (field_ == "upd_valid") out.upd_valid = !out.upd_valid;
  }
  void clock() override {
    model_.clock();
    cycle_++;
  }

 private:
  ref::RefTop model_;
  std::string field_;
  uint64_t when_;
  uint64_t cycle_ = 0;
  bool changed_ = false;
};

// The lockstep comparison must report a changed output and nothing else
int lockstep_checks() {
  int missed = 0;
  const char *fields[] = {"",       "fetch_block", "fetch_valid", "fetch_flush", "rename",
                          "vflush", "apb",         "upd_valid",   "upd_record"};
  for (const char *field : fields) {
    AlteredModel altered(field, 40);
    ref::RefCompare compare(altered);
    for (uint64_t cycle = 0; cycle < 80; cycle++) {
      PortsIn in;
      in.rst_n = cycle >= 4;
      in.boot_addr = 0x80000000;
      in.fetch_ready = cycle % 3 != 0;
      in.apb.psel = cycle >= 38;
      in.apb.penable = cycle >= 39;
      in.apb.paddr = 0x000;

      // Commit the first block whole, so that it retires and sends its record
      if (cycle == 44) {
        in.commit[0].valid = true;
        in.commit[0].ftq_idx = 0;
        in.commit[0].last = true;
        in.commit_count = 1;
      }
      PortsOut out;
      compare.drive(in, out);
      compare.clock();
    }
    bool reported = !compare.report().empty();
    bool expected = field[0] != 0;
    printf("lockstep: %s -> %s%s\n", expected ? field : "no change", reported ? "mismatch" : "no mismatch",
           reported == expected ? "" : (expected ? " (MISSED)" : " (FALSE ALARM)"));
    if (reported != expected) missed++;
  }
  return missed;
}

}  // namespace

int main(int argc, char **argv) {
  std::string only;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) only = argv[i] + 6;
  }
  int failures = 0;

  // Every synthetic program must be one consistent path
  for (const std::string &program : synthetic_programs()) {
    Trace trace;
    std::string error;
    make_synthetic(program, 1, trace);
    bool ok = trace.check(error);
    printf("trace %s: %zu instructions, %s\n", program.c_str(), trace.insts.size(), ok ? "consistent" : error.c_str());
    failures += ok ? 0 : 1;
  }

  int missed = broken_sequences();
  if (missed) printf("FAIL %d broken sequences were not caught\n", missed);
  failures += missed;
  int lockstep_missed = lockstep_checks();
  if (lockstep_missed) printf("FAIL %d lockstep checks went wrong\n", lockstep_missed);
  failures += lockstep_missed;

  // The harness against the reference model alone
  const char *tests[] = {"top_override", "top_redirects", "top_ras_calls", "top_ras_recursion", "top_history", "top_straddle",
                         "top_reset", "top_value_stride", "top_value_dr7", "top_value_squash",
                         "top_ignored", "top_predictors_off", "top_apb", "top_redirect_race",
                         "top_value_rename_early"};
  for (const char *name : tests) {
    if (!only.empty() && only != name) continue;
    TestSpec spec;
    find_test(name, spec);
    spec.name = std::string("selftest_") + name;
    spec.covers.erase("override_flushes");
    spec.covers.erase("pd_override_meetings");
    spec.covers.erase("max_return_misses_one_pc");
    spec.bounds.clear();
    spec.max_insts = spec.max_insts ? std::min<uint64_t>(spec.max_insts, 30000) : 30000;
    if (spec.resets.size()) spec.resets = {2000, 6000, 9000};
    ref::RefTop dut;
    failures += run_test(spec, dut, "") ? 1 : 0;
  }
  printf("selftest: %s\n", failures ? "FAILED" : "PASSED");
  return failures ? 1 : 0;
}
