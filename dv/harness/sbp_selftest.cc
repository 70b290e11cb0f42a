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
  auto cut = [](int idx, uint64_t pc, int end, int cfi, Kind kind, bool taken) {
    PortsOut out;
    out.fetch_valid = true;
    out.fetch.ftq_idx = idx;
    out.fetch.start_pc = pc;
    out.fetch.end_off = end;
    out.fetch.taken = taken;
    out.fetch.cfi_off = cfi;
    out.fetch.cfi_kind = kind;
    return out;
  };
  PortsIn ready;
  ready.rst_n = true;
  ready.fetch_ready = true;
  PortsIn stalled = ready;
  stalled.fetch_ready = false;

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

  // Not-taken backend redirect at offset 5 of block 1, a 2-byte branch, so the
  // block ends at 5 and the corrected path starts at 0x102c
  PortsIn not_taken = stalled;
  not_taken.be_valid = true;
  not_taken.be = BeRedirect{1, 5, Kind::Cond, true, false, false, 0x102c};
  auto with_flush = [](PortsOut out, int idx) {
    out.flush_valid = true;
    out.flush_idx = idx;
    return out;
  };
  const PortsOut block1_cut = cut(1, 0x1020, 5, 5, Kind::Cond, false);
  const CommitLane last0{true, 0, 15, Kind::None, true, false, 0, false, 0, true};
  PortsIn commit1 = ready;
  commit1.commit[0] = last0;
  commit1.commit[1] = CommitLane{true, 1, 5, Kind::Cond, true, false, 0, false, 0, true};
  commit1.commit_count = 2;

  // Block 1 waits on the port when the redirect names it. The port shows its
  // corrected range from the apply cycle, stalled for wait_cycles, then the
  // corrected path follows, and block 1 is committed.
  auto waiting_run = [&](int wait_cycles, const PortsOut &shown, uint64_t next_at) {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, stalled, block(1, 0x1020));
    model.step(3, not_taken, block(1, 0x1020));
    uint64_t cycle = 4;
    for (int wait = 0; wait < wait_cycles; wait++, cycle++) {
      model.step(cycle, stalled, cycle == 4 ? with_flush(shown, 2) : shown);
    }
    model.step(cycle, ready, cycle == 4 ? with_flush(shown, 2) : shown);
    for (cycle++; cycle < next_at; cycle++) model.step(cycle, ready, PortsOut{});
    model.step(next_at, ready, block(2, 0x102c));
    model.step(next_at + 1, commit1, PortsOut{});
    return log.errors();
  };
  expect_clean("not-taken redirect of the waiting block, sent in the flush cycle and kept, corrected path at t+2",
               waiting_run(0, block1_cut, 5));
  expect_clean("the same with the cut block stalled one cycle, corrected path at t+3", waiting_run(1, block1_cut, 6));
  expect_error("the same with the corrected path at t+3 without a stall", waiting_run(0, block1_cut, 6));
  expect_error("waiting block shown without its correction", waiting_run(1, block(1, 0x1020), 6));
  expect_error("waiting block shown with another end", waiting_run(1, cut(1, 0x1020, 6, 5, Kind::Cond, false), 6));

  // Backend redirect of block 1 in the cycle of the S3 override of block 1. The block is
  // sent again with the corrected range, kept in the flush cycle and committed later.
  auto meet_backend = [&](bool stall_resend, uint64_t next_at, const PortsOut &shown) {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1020));
    PortsIn redirect = not_taken;
    redirect.fetch_ready = true;
    model.step(3, redirect, with_flush(PortsOut{}, 1));
    model.step(4, stall_resend ? stalled : ready, with_flush(shown, 2));
    uint64_t cycle = 5;
    if (stall_resend) model.step(cycle++, ready, shown);
    for (; cycle < next_at; cycle++) model.step(cycle, ready, PortsOut{});
    model.step(next_at, ready, block(2, 0x102c));
    model.step(next_at + 1, commit1, PortsOut{});
    return log.errors();
  };
  expect_clean("backend redirect meeting the override of its block, block sent again and kept, corrected path at t+2",
               meet_backend(false, 5, block1_cut));
  expect_clean("the same with the block sent again stalled one cycle, corrected path at t+3",
               meet_backend(true, 6, block1_cut));
  expect_error("backend redirect meeting the override of its block, corrected path at t+3 without a stall",
               meet_backend(false, 6, block1_cut));
  expect_error("backend redirect meeting the override of its block, block sent again uncut",
               meet_backend(false, 5, block(1, 0x1020)));

  // Block 1 sent again stalls two cycles, and block 2 is first on the port at the moved
  // bound in the cycle in which S3 overrides it
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1020));
    PortsIn redirect = not_taken;
    redirect.fetch_ready = true;
    model.step(3, redirect, with_flush(PortsOut{}, 1));
    model.step(4, stalled, with_flush(block1_cut, 2));
    model.step(5, stalled, block1_cut);
    model.step(6, ready, block1_cut);
    model.step(7, ready, with_flush(block(2, 0x102c), 2));
    model.step(8, ready, block(2, 0x102c));
    model.step(9, commit1, PortsOut{});
    expect_clean("first block of the corrected path overridden in the cycle of its first offer", log.errors());
  }

  // The flush of a redirect of block 0 voids block 1 on the port, and a new block 1 with
  // the same start follows. It is first offered in cycle 5, so a redirect then is ignored.
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, stalled, block(1, 0x1020));
    PortsIn redirect = stalled;
    redirect.be_valid = true;
    redirect.be = BeRedirect{0, 15, Kind::Cond, true, false, false, 0x1020};
    model.step(3, redirect, block(1, 0x1020));
    model.step(4, stalled, with_flush(block(1, 0x1020), 1));
    redirect.be = BeRedirect{1, 0, Kind::None, true, false, false, 0x1022};
    model.step(5, redirect, block(1, 0x1020));
    model.step(6, stalled, block(1, 0x1020));
    model.step(7, ready, block(1, 0x1020));
    expect_clean("redirect of a new block shown after a voided one with the same index and start is ignored",
                 log.errors());
  }

  // A not-taken block that ends early anywhere else
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block1_cut);
    expect_error("not-taken block ending before the window end without a redirect", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1020));
    PortsIn redirect = not_taken;
    redirect.fetch_ready = true;
    model.step(3, redirect, PortsOut{});
    model.step(4, ready, with_flush(block1_cut, 2));
    expect_error("cut block sent again after a redirect of a transferred block", log.errors());
  }
  {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, stalled, block(1, 0x1020));
    PortsIn redirect = stalled;
    redirect.pd_valid = true;
    redirect.pd.ftq_idx = 1;
    model.step(3, redirect, block(1, 0x1020));
    model.step(4, ready, with_flush(block1_cut, 2));
    expect_error("cut not-taken block after a predecode correction of the waiting block", log.errors());
  }

  // A transfer in the flush cycle is still dropped when it is the flush index or younger
  auto squashed_run = [&](bool commit_squashed) {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, ready, block(0, 0x1000));
    model.step(2, ready, block(1, 0x1020));
    PortsIn redirect = not_taken;
    redirect.fetch_ready = true;
    model.step(3, redirect, block(2, 0x1040));
    model.step(4, ready, with_flush(block(3, 0x1060), 2));
    model.step(5, ready, block(2, 0x102c));
    PortsIn commit = ready;
    commit.commit[0] = last0;
    commit.commit[1] = CommitLane{true, commit_squashed ? 3 : 1, 5, Kind::Cond, true, false, 0, false, 0, true};
    commit.commit_count = 2;
    model.step(6, commit, PortsOut{});
    return log.errors();
  };
  expect_clean("younger block transferred in the flush cycle is dropped", squashed_run(false));
  expect_error("commit for the younger block dropped in the flush cycle", squashed_run(true));

  // Load commits: block 0 is first offered in cycle 1 and transferred in cycle 3,
  // and its load at offset 3 hits in cycle 3 and is written back in cycle 6
  auto load_run = [&](uint64_t commit_at, bool hit, bool is_load = true) {
    Log log;
    log.max_printed = 0;
    PortModel model(log);
    model.step(1, stalled, block(0, 0x1000));
    PortsIn rename = ready;
    rename.rename[0] = RenameReq{true, 0, 3};
    model.step(2, stalled, block(0, 0x1000));
    model.step(3, rename, block(0, 0x1000));
    PortsOut answer;
    if (hit) answer.rename[0] = RenameRsp{true, 5, 9};
    for (uint64_t cycle = 4; cycle <= std::max<uint64_t>(commit_at, 6); cycle++) {
      PortsIn in = ready;
      if (hit && cycle == 6) in.wb[0] = LoadWb{true, 9, 5};
      if (cycle == commit_at) {
        in.commit[0] = CommitLane{true, 0, 3, Kind::None, true, false, 0, is_load, 5, true};
        in.commit_count = 1;
      }
      model.step(cycle, in, cycle == 4 ? answer : PortsOut{});
    }
    return log.errors();
  };
  expect_clean("load committed in the writeback cycle, six cycles after the first offer", load_run(6, true));
  expect_clean("load without a prediction committed four cycles after the first offer", load_run(5, false));
  expect_error("load committed three cycles after the first offer of its block", load_run(4, false));
  expect_clean("other instruction committed four cycles after the first offer", load_run(5, false, false));
  expect_error("other instruction committed three cycles after the first offer of its block", load_run(4, false, false));
  expect_error("load with a used prediction committed before its writeback", load_run(5, true));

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
    PortsOut resend = cut(1, 0x1020, 4, 3, Kind::Jump, true);
    resend.flush_valid = true;
    resend.flush_idx = 2;
    model.step(4, stall_resend ? stalled : ready, resend);
    model.step(5, ready, stall_resend ? cut(1, 0x1020, 4, 3, Kind::Jump, true) : PortsOut{});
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
