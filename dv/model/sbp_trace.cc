// Commit traces and static code

#include "sbp_trace.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <functional>
#include <random>
#include <sstream>

namespace sbp {

char kind_letter(Kind kind) {
  switch (kind) {
    case Kind::None: return 'N';
    case Kind::Cond: return 'B';
    case Kind::Jump: return 'J';
    case Kind::Call: return 'C';
    case Kind::Ret: return 'R';
    case Kind::Ind: return 'I';
    case Kind::ICall: return 'K';
  }
  return '?';
}

bool kind_from_letter(char letter, Kind &kind) {
  switch (letter) {
    case 'N': kind = Kind::None; return true;
    case 'B': kind = Kind::Cond; return true;
    case 'J': kind = Kind::Jump; return true;
    case 'C': kind = Kind::Call; return true;
    case 'R': kind = Kind::Ret; return true;
    case 'I': kind = Kind::Ind; return true;
    case 'K': kind = Kind::ICall; return true;
    default: return false;
  }
}

bool is_cfi(Kind kind) { return kind != Kind::None; }

bool is_direct_uncond(Kind kind) {
  return kind == Kind::Jump || kind == Kind::Call || kind == Kind::Ret;
}

bool Trace::load(const std::string &path, std::string &error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot open " + path;
    return false;
  }
  insts.clear();
  std::string line;
  size_t number = 0;
  while (std::getline(in, line)) {
    number++;
    if (line.empty()) continue;
    char pc_text[32], size_text[8], kind_text[4], taken_text[4], target_text[32], load_text[4],
        value_text[32];
    char extra[4];
    int fields = sscanf(line.c_str(), "%31s %7s %3s %3s %31s %3s %31s %3s", pc_text, size_text,
                        kind_text, taken_text, target_text, load_text, value_text, extra);
    Inst inst;
    bool ok = fields == 7 && kind_text[1] == '\0' && kind_from_letter(kind_text[0], inst.kind);
    if (ok) {
      char *end = nullptr;
      inst.pc = strtoull(pc_text, &end, 16);
      ok = ok && *end == '\0';
      inst.size = static_cast<int>(strtol(size_text, &end, 16));
      ok = ok && *end == '\0' && (inst.size == 2 || inst.size == 4);
      long taken = strtol(taken_text, &end, 16);
      ok = ok && *end == '\0' && (taken == 0 || taken == 1);
      inst.taken = taken == 1;
      inst.target = strtoull(target_text, &end, 16);
      ok = ok && *end == '\0';
      long is_load = strtol(load_text, &end, 16);
      ok = ok && *end == '\0' && (is_load == 0 || is_load == 1);
      inst.is_load = is_load == 1;
      inst.value = strtoull(value_text, &end, 16);
      ok = ok && *end == '\0';
    }
    if (!ok) {
      error = path + ":" + std::to_string(number) + ": unparsed line: " + line;
      return false;
    }
    insts.push_back(inst);
  }
  if (insts.empty()) {
    error = path + ": empty trace";
    return false;
  }
  build_static();
  return check(error);
}

bool Trace::save(const std::string &path) const {
  FILE *out = fopen(path.c_str(), "w");
  if (!out) return false;
  for (const Inst &inst : insts) {
    fprintf(out, "%" PRIx64 " %x %c %d %" PRIx64 " %d %" PRIx64 "\n", inst.pc, inst.size,
            kind_letter(inst.kind), inst.taken ? 1 : 0, inst.target, inst.is_load ? 1 : 0,
            inst.value);
  }
  return fclose(out) == 0;
}

void Trace::build_static() {
  code_.clear();
  instance.assign(insts.size(), 0);
  std::unordered_map<uint64_t, uint32_t> seen;
  for (size_t i = 0; i < insts.size(); i++) instance[i] = seen[insts[i].pc]++;
  for (const Inst &inst : insts) {
    StaticInst &entry = code_[inst.pc];
    entry.size = inst.size;
    entry.kind = inst.kind;
    bool direct = inst.kind == Kind::Cond || inst.kind == Kind::Jump || inst.kind == Kind::Call;
    if (direct && inst.taken) entry.target = inst.target;
  }
}

const StaticInst *Trace::lookup(uint64_t pc) const {
  auto found = code_.find(pc);
  return found == code_.end() ? nullptr : &found->second;
}

// Check the trace is one consistent program path
bool Trace::check(std::string &error) const {
  std::unordered_map<uint64_t, Inst> seen;
  for (size_t i = 0; i < insts.size(); i++) {
    const Inst &inst = insts[i];
    std::ostringstream where;
    where << name << " line " << (i + 1) << " pc " << std::hex << inst.pc << ": ";
    if (inst.pc & 1 || inst.pc >> 48) {
      error = where.str() + "bad pc";
      return false;
    }
    if (inst.kind != Kind::None && inst.kind != Kind::Cond && !inst.taken) {
      error = where.str() + "unconditional CFI not taken";
      return false;
    }
    if (!inst.taken && inst.target != 0) {
      error = where.str() + "target on a not-taken instruction";
      return false;
    }
    if (inst.kind == Kind::None && inst.taken) {
      error = where.str() + "taken non-CFI";
      return false;
    }
    if (!inst.is_load && inst.value != 0) {
      error = where.str() + "value on a non-load";
      return false;
    }
    auto [it, fresh] = seen.emplace(inst.pc, inst);
    if (!fresh && (it->second.size != inst.size || it->second.kind != inst.kind)) {
      error = where.str() + "instruction changes size or kind";
      return false;
    }
    if (i + 1 < insts.size() && insts[i + 1].pc != inst.next_pc()) {
      error = where.str() + "next line does not follow";
      return false;
    }
  }
  return true;
}

//----------------------------------------------------------------------------
// Synthetic programs
//----------------------------------------------------------------------------

namespace {

class Emitter {
 public:
  explicit Emitter(Trace &trace) : trace_(trace) {}

  uint64_t pc = 0;

  void plain(int size = 4) { put(size, Kind::None, false, 0, false, 0); }
  void load(uint64_t value, int size = 4) { put(size, Kind::None, false, 0, true, value); }
  void cond(bool taken, uint64_t target, int size = 4) {
    put(size, Kind::Cond, taken, taken ? target : 0, false, 0);
  }
  void jump(uint64_t target, int size = 4) { put(size, Kind::Jump, true, target, false, 0); }
  void ind(uint64_t target, int size = 4) { put(size, Kind::Ind, true, target, false, 0); }

  // Call a function body and return to the next instruction
  void call(uint64_t target, const std::function<void()> &body, int size = 4,
            bool indirect = false) {
    uint64_t link = pc + size;
    put(size, indirect ? Kind::ICall : Kind::Call, true, target, false, 0);
    links_.push_back(link);
    body();
  }
  void ret(int size = 2) {
    uint64_t link = links_.back();
    links_.pop_back();
    put(size, Kind::Ret, true, link, false, 0);
  }

  // Return through a link register that no call on the trace set
  void ret_to(uint64_t target, int size = 2) { put(size, Kind::Ret, true, target, false, 0); }

  // Remember the next instruction under a role, once per PC
  void mark(const std::string &role) {
    std::vector<uint64_t> &pcs = trace_.marks[role];
    if (std::find(pcs.begin(), pcs.end(), pc) == pcs.end()) pcs.push_back(pc);
  }

  size_t count() const { return trace_.insts.size(); }

  // The next instruction is a load whose value pattern changes at this instance
  void value_break() {
    uint64_t seen = 0;
    for (const Inst &inst : trace_.insts) seen += inst.pc == pc ? 1 : 0;
    trace_.value_breaks[pc].push_back(seen);
  }

 private:
  void put(int size, Kind kind, bool taken, uint64_t target, bool is_load, uint64_t value) {
    Inst inst;
    inst.pc = pc;
    inst.size = size;
    inst.kind = kind;
    inst.taken = taken;
    inst.target = target;
    inst.is_load = is_load;
    inst.value = value;
    trace_.insts.push_back(inst);
    pc = inst.next_pc();
  }

  Trace &trace_;
  std::vector<uint64_t> links_;
};

constexpr uint64_t kBoot = 0x80000000;

// Small loops whose blocks fit the micro-BTB
void program_loop(Emitter &e, std::mt19937_64 &) {
  uint64_t counter = 0;
  for (int outer = 0; outer < 40; outer++) {
    e.jump(kBoot + 0x100, 4);

    // One-block loop with a counter load
    for (int i = 0; i < 400; i++) {
      e.load(counter++, 2);
      e.plain(2);
      e.plain(4);
      e.cond(i < 399, kBoot + 0x100, 2);
    }
    e.jump(kBoot + 0x1f0, 4);

    // Two-block loop across a window boundary
    for (int i = 0; i < 200; i++) {
      e.plain(4);
      e.load(0x1000 + 8 * static_cast<uint64_t>(i), 4);
      e.plain(4);
      e.plain(4);
      e.plain(2);
      e.cond(i < 199, kBoot + 0x1f0, 4);
    }
    e.jump(kBoot + 0x40, 4);
  }
}

// A caller that calls a leaf 40 times, then returns
void program_calls(Emitter &e, std::mt19937_64 &) {
  uint64_t caller = kBoot + 0x400;
  uint64_t leaf = kBoot + 0x800;
  uint64_t value = 0;
  for (int outer = 0; outer < 120; outer++) {
    e.plain(4);
    e.call(caller, [&] {
      e.plain(4);
      uint64_t loop = e.pc;
      for (int i = 0; i < 40; i++) {
        e.call(leaf, [&] {
          e.load(value++, 4);
          e.plain(2);
          e.ret(2);
        });
        e.cond(i < 39, loop, 4);
      }
      e.ret(2);
    });
    e.cond(outer < 119, kBoot + 0x40, 4);
  }
}

// Recursion 32 and 40 deep
void program_recursion(Emitter &e, std::mt19937_64 &) {
  uint64_t func = kBoot + 0x600;
  std::function<void(int)> recurse = [&](int depth) {
    e.plain(4);
    e.cond(depth == 0, func + 16, 4);
    if (depth > 0) {
      e.call(func, [&] { recurse(depth - 1); }, 4);
      e.plain(4);
    }
    e.ret(2);
  };
  for (int outer = 0; outer < 160; outer++) {
    e.plain(4);
    int depth = (outer & 1) ? 40 : 32;
    e.call(func, [&] { recurse(depth); }, 4);
    e.cond(outer < 159, kBoot + 0x40, 4);
  }
}

// Switch dispatch through a jump table
void program_jumptable(Emitter &e, std::mt19937_64 &rng) {
  const int cases = 12;
  uint64_t loop = kBoot + 0x80;
  uint64_t handlers = kBoot + 0x1000;
  static const int pattern[] = {0, 3, 3, 7, 1, 0, 11, 5, 2, 9};
  e.jump(loop, 4);
  for (int i = 0; i < 8000; i++) {
    int which = (i % 5 == 4) ? static_cast<int>(rng() % cases) : pattern[i % 10];
    e.load(static_cast<uint64_t>(which), 4);
    e.plain(2);
    uint64_t handler = handlers + 0x60 * static_cast<uint64_t>(which);
    e.ind(handler, 4);
    e.plain(4);
    e.load(0xfffffffffffff000ull + static_cast<uint64_t>(which), 4);
    e.plain(2);
    e.jump(loop, 2);
  }
}

// Strided arrays, and values crossing between narrow and wide
void program_stride(Emitter &e, std::mt19937_64 &rng) {
  for (int pass = 0; pass < 30; pass++) {
    e.jump(kBoot + 0x200, 4);

    // int16 elements
    for (int i = 0; i < 300; i++) {
      e.load(static_cast<uint64_t>(static_cast<int64_t>(-600 + 4 * i)), 2);
      e.plain(2);
      e.cond(i < 299, kBoot + 0x200, 2);
    }
    e.jump(kBoot + 0x240, 4);

    // int64 elements with a wide stride
    for (int i = 0; i < 300; i++) {
      e.load(0x123456789000ull + 0x10000ull * static_cast<uint64_t>(i), 4);
      e.plain(4);
      e.cond(i < 299, kBoot + 0x240, 4);
    }
    e.jump(kBoot + 0x280, 4);

    // Narrow to wide in both directions
    for (int i = 0; i < 200; i++) {
      e.load(static_cast<uint64_t>(static_cast<int64_t>(32600 + 4 * i)), 4);
      e.load(static_cast<uint64_t>(static_cast<int64_t>(-32600 - 4 * i)), 4);
      e.cond(i < 199, kBoot + 0x280, 4);
    }
    e.jump(kBoot + 0x2c0, 4);

    // Wide back to narrow
    for (int i = 0; i < 200; i++) {
      e.load(static_cast<uint64_t>(static_cast<int64_t>(33400 - 4 * i)), 4);
      e.plain(2);
      e.cond(i < 199, kBoot + 0x2c0, 2);
    }
    e.jump(kBoot + 0x300, 4);

    // Pointer chase with unpredictable values
    for (int i = 0; i < 100; i++) {
      e.load(rng() & 0x0000fffffffffff8ull, 4);
      e.plain(4);
      e.cond(i < 99, kBoot + 0x300, 4);
    }
    e.jump(kBoot + 0x40, 4);
  }
}

// Two stride loads in every block, for a full value tracker
void program_pairs(Emitter &e, std::mt19937_64 &) {
  e.jump(kBoot + 0x200, 4);
  for (int i = 0; i < 6000; i++) {
    e.load(0x40000000ull + 8ull * static_cast<uint64_t>(i), 4);
    e.load(static_cast<uint64_t>(static_cast<int64_t>(-16) * i), 4);
    e.plain(2);
    e.cond(i < 5999, kBoot + 0x200, 2);
  }
}

// Stride runs of random length, so that some released values are wrong. The loop
// spans two blocks, the first ending with a load and the second starting with one.
void program_breaks(Emitter &e, std::mt19937_64 &rng) {
  uint64_t head = kBoot + 0x200 + 20;
  e.jump(head, 4);
  uint64_t end_value = 1000;
  uint64_t start_value = 0x7fff0000;
  int end_run = 100 + static_cast<int>(rng() % 151);
  int start_run = 100 + static_cast<int>(rng() % 151);
  for (int i = 0; i < 8000; i++) {
    // Fill offsets 10 to 15
    e.plain(4);
    e.plain(4);
    e.load(end_value, 4);

    // Start the next window
    e.load(start_value, 4);
    e.plain(2);
    e.cond(i < 7999, head, 2);

    end_value += 24;
    start_value -= 8;
    if (--end_run == 0) {
      end_value += 4096 + 8 * (rng() % 1000);
      end_run = 100 + static_cast<int>(rng() % 151);
    }
    if (--start_run == 0) {
      start_value += 8192 + 16 * (rng() % 1000);
      start_run = 100 + static_cast<int>(rng() % 151);
    }
  }
}

// 4-byte CFIs at the last halfword of a window
void program_straddle(Emitter &e, std::mt19937_64 &rng) {
  uint64_t head = kBoot + 0x3e0;  // window base, CFI at +30
  e.jump(head, 4);
  for (int i = 0; i < 3000; i++) {
    e.load(static_cast<uint64_t>(i), 4);
    for (int k = 0; k < 6; k++) e.plain(4);
    e.plain(2);
    // head + 30: conditional branch straddling into the next window
    bool taken = (i % 3) != 2 || (rng() & 1);
    e.cond(taken, head, 4);
    if (!taken) {
      // Window end + 2: plain code, then a 4-byte non-CFI at offset 15 of the next window
      for (int k = 0; k < 7; k++) e.plain(4);
      e.plain(4);  // at after + 30
      e.plain(2);
      e.plain(2);
      e.jump(head, 4);
    }
  }
}

// Many small functions, far beyond the micro-BTB
void program_mixed(Emitter &e, std::mt19937_64 &rng) {
  const int functions = 96;
  uint64_t base = kBoot + 0x10000;
  std::vector<int> bias(functions);
  for (int &b : bias) b = static_cast<int>(rng() % 4);
  uint64_t main_loop = kBoot + 0x40;
  for (int iter = 0; iter < 220; iter++) {
    for (int f = 0; f < functions; f++) {
      uint64_t entry = base + 0x80 * static_cast<uint64_t>(f);
      e.call(entry, [&] {
        e.plain(4);
        e.load(static_cast<uint64_t>(iter * 8 + f), 4);
        bool taken;
        switch (bias[f]) {
          case 0: taken = true; break;
          case 1: taken = false; break;
          case 2: taken = (iter & 1) != 0; break;
          default: taken = (rng() % 8) == 0; break;
        }
        e.cond(taken, entry + 20, 4);
        if (!taken) {
          e.plain(4);
          e.plain(4);
        }
        e.ret(2);
      });
    }
    e.cond(iter < 219, main_loop, 4);
  }
}


// Branches in their own windows, each with a 15-of-16 bias
void program_bias(Emitter &e, std::mt19937_64 &) {
  const int branches = 24;
  uint64_t head = kBoot + 0x1000;
  e.jump(head, 4);
  for (int i = 0; i < 1200; i++) {
    for (int b = 0; b < branches; b++) {
      uint64_t window = head + 0x40 * static_cast<uint64_t>(b);
      uint64_t next = window + 0x40;
      bool odd = (i + 5 * b) % 16 == 0;
      bool taken = (b % 2 == 0) ? !odd : odd;
      e.plain(4);
      e.mark("branch");
      e.cond(taken, next, 4);
      if (!taken) {
        e.plain(4);
        e.jump(next, 4);
      }
    }
    e.cond(i < 1199, head, 4);
  }
}

// Dispatch through a table in a fixed order of six handlers, so that the path
// history of the last dispatches names the next target
void program_dispatch(Emitter &e, std::mt19937_64 &) {
  static const int order[] = {0, 3, 1, 4, 2, 5, 3, 0, 4, 1, 5, 2};
  uint64_t loop = kBoot + 0x200;
  uint64_t handlers = kBoot + 0x2000;
  e.jump(loop, 4);
  for (int i = 0; i < 9000; i++) {
    int which = order[i % 12];
    e.load(static_cast<uint64_t>(which), 4);
    e.plain(2);
    e.mark("dispatch");
    e.ind(handlers + 0x60 * static_cast<uint64_t>(which), 4);
    e.plain(4);
    e.load(0x100 + static_cast<uint64_t>(which), 4);
    e.jump(loop, 4);
  }
}

// One-window loop that reads its bank in every cycle. Its middle branch is
// never taken for 3,000 iterations and then always taken.
void program_hot_loop(Emitter &e, std::mt19937_64 &) {
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 9000; i++) {
    e.load(static_cast<uint64_t>(i), 4);
    bool taken = i >= 3000;
    e.mark("branch");
    e.cond(taken, loop + 10, 2);
    if (!taken) e.plain(4);
    e.plain(2);
    e.cond(i < 8999, loop, 2);
  }
}

// Return stack at both ends. At depth 0 a random branch skips a return whose
// link no call set, so its wrong path pops an empty stack. At the bottom of
// recursions 31 and 34 deep, a random branch calls a leaf, so its wrong path
// pushes onto a full stack. Every return is marked.
void program_ras_edges(Emitter &e, std::mt19937_64 &rng) {
  uint64_t loop = kBoot + 0x100;
  uint64_t func = kBoot + 0x800;
  uint64_t leaf = kBoot + 0xc00;
  std::function<void(int)> recurse = [&](int depth) {
    e.plain(4);
    e.cond(depth == 0, func + 20, 4);
    if (depth > 0) {
      e.call(func, [&] { recurse(depth - 1); }, 4);
      e.plain(4);
      e.jump(func + 32, 4);
    } else {
      bool call_leaf = rng() & 1;
      e.cond(!call_leaf, func + 28, 4);
      if (call_leaf) {
        e.call(leaf, [&] {
          e.plain(2);
          e.mark("return");
          e.ret(2);
        }, 4);
      }
      e.plain(4);
    }
    e.mark("return");
    e.ret(2);
  };
  e.jump(loop, 4);
  for (int i = 0; i < 600; i++) {
    e.plain(4);
    bool skip = rng() % 4 != 0;
    e.cond(skip, loop + 10, 4);
    if (!skip) {
      e.mark("return");
      e.ret_to(loop + 10, 2);
    }
    e.plain(2);
    int depth = (i % 3 == 0) ? 34 : 31;
    e.call(func, [&] { recurse(depth); }, 4);
    e.cond(i < 599, loop, 4);
  }
}

// Compressed branches in the last halfword of a window and a 4-byte branch
// that straddles, each with a fixed direction
void program_rvc_edge(Emitter &e, std::mt19937_64 &) {
  uint64_t head = kBoot + 0x400;
  e.jump(head, 4);
  for (int i = 0; i < 4000; i++) {
    // head: 15 halfwords of plain code, then a taken compressed branch at offset 15
    for (int k = 0; k < 7; k++) e.plain(4);
    e.plain(2);
    e.mark("branch");
    e.cond(true, head + 0x40 + 2, 2);

    // head + 0x42: a compressed branch that is never taken at offset 15 of its window
    for (int k = 0; k < 7; k++) e.plain(4);
    e.mark("branch");
    e.cond(false, head, 2);

    // head + 0x60: a 4-byte branch at offset 15 of the next window, always taken
    for (int k = 0; k < 3; k++) e.plain(4);
    e.jump(head + 0x80 + 30, 4);
    e.mark("branch");
    e.cond(true, head + 0xc0, 4);
    e.plain(2);
    e.cond(i < 3999, head, 2);
  }
}

// A load that cycles through three values with no common stride
void program_cycle3(Emitter &e, std::mt19937_64 &) {
  static const int64_t values[] = {0x10, 0x2345, -300};
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 8000; i++) {
    e.mark("load");
    e.load(static_cast<uint64_t>(values[i % 3]), 4);
    e.plain(2);
    e.plain(4);
    e.cond(i < 7999, loop, 2);
  }
}

// Pointer chase around a ring of three nodes at unrelated addresses, the
// longest repetition that the context component predicts with older instances in flight
void program_ring(Emitter &e, std::mt19937_64 &) {
  static const uint64_t nodes[] = {0x3fffc0a0, 0x3fff1238, 0x3fffe410};
  static const int64_t data[] = {17, -4, 900};
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 8000; i++) {
    e.mark("load");
    e.load(nodes[(i + 1) % 3], 4);
    e.mark("load");
    e.load(static_cast<uint64_t>(data[(i + 1) % 3]), 4);
    e.plain(2);
    e.cond(i < 7999, loop, 2);
  }
}

// A stride load that turns into a cycle of three values
void program_stride_cycle(Emitter &e, std::mt19937_64 &) {
  static const int64_t values[] = {0x700, -2, 0x51};
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 9000; i++) {
    if (i == 3000) e.value_break();
    e.mark("load");
    uint64_t value = i < 3000 ? 0x4000 + 8 * static_cast<uint64_t>(i) : static_cast<uint64_t>(values[i % 3]);
    e.load(value, 4);
    e.plain(2);
    e.plain(4);
    e.cond(i < 8999, loop, 2);
  }
}

// A three-value cycle that holds a wide value, then only narrow ones, then the wide one again
void program_cycle_cross(Emitter &e, std::mt19937_64 &) {
  static const int64_t wide_set[] = {5, 0x123456789a, 7};
  static const int64_t narrow_set[] = {5, 9, 7};
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 9000; i++) {
    bool wide = i < 3000 || i >= 6000;
    if (i == 3000 || i == 6000) e.value_break();
    e.mark("load");
    e.load(static_cast<uint64_t>(wide ? wide_set[i % 3] : narrow_set[i % 3]), 4);
    e.plain(2);
    e.plain(4);
    e.cond(i < 8999, loop, 2);
  }
}

// Stride loads across +32767 and -32768 in both directions, one load per loop.
// Each loop restarts its array on every pass, which breaks its stride.
void program_stride_cross(Emitter &e, std::mt19937_64 &) {
  struct Walk {
    uint64_t loop;
    int64_t first;
    int64_t step;
  };
  static const Walk walks[] = {
      {kBoot + 0x200, 32000, 8}, {kBoot + 0x240, 33600, -8}, {kBoot + 0x280, -32000, -8}, {kBoot + 0x2c0, -33600, 8}};
  const int length = 200;
  for (int pass = 0; pass < 10; pass++) {
    for (const Walk &walk : walks) {
      e.jump(walk.loop, 4);
      for (int i = 0; i < length; i++) {
        if (i == 0 && pass > 0) e.value_break();
        e.mark("load");
        e.load(static_cast<uint64_t>(walk.first + walk.step * i), 4);
        e.plain(2);
        e.cond(i < length - 1, walk.loop, 2);
      }
    }
    e.jump(kBoot + 0x40, 4);
  }
}

// One stride load per block, for many instances in flight
void program_stride_one(Emitter &e, std::mt19937_64 &) {
  uint64_t loop = kBoot + 0x200;
  e.jump(loop, 4);
  for (int i = 0; i < 12000; i++) {
    e.mark("load");
    e.load(0x7f0000 + 24 * static_cast<uint64_t>(i), 4);
    e.plain(2);
    e.plain(4);
    e.cond(i < 11999, loop, 2);
  }
}

// Two stride loads in every one-block iteration, long enough for 10,000 cycles
void program_pairs_long(Emitter &e, std::mt19937_64 &) {
  e.jump(kBoot + 0x200, 4);
  for (int i = 0; i < 16000; i++) {
    e.mark("load");
    e.load(0x40000000ull + 8ull * static_cast<uint64_t>(i), 4);
    e.mark("load");
    e.load(static_cast<uint64_t>(static_cast<int64_t>(-16) * i), 4);
    e.plain(2);
    e.cond(i < 15999, kBoot + 0x200, 2);
  }
}

// An inner loop of eight iterations whose exit only history can predict
void program_loop_exit(Emitter &e, std::mt19937_64 &) {
  uint64_t outer = kBoot + 0x200;
  uint64_t inner = kBoot + 0x240;
  e.jump(outer, 4);
  for (int i = 0; i < 3000; i++) {
    e.plain(4);
    e.load(static_cast<uint64_t>(i), 4);
    e.jump(inner, 4);
    for (int k = 0; k < 8; k++) {
      e.plain(4);
      e.plain(2);
      e.mark("branch");
      e.cond(k < 7, inner, 2);
    }
    e.plain(4);
    e.cond(i < 2999, outer, 4);
  }
}

// 160 blocks in a ring, more than the micro-BTB holds, with branches whose
// direction follows a short period
void program_block_ring(Emitter &e, std::mt19937_64 &) {
  const int blocks = 160;
  uint64_t base = kBoot + 0x4000;
  e.jump(base, 4);
  for (int i = 0; i < 250; i++) {
    for (int b = 0; b < blocks; b++) {
      uint64_t window = base + 0x40 * static_cast<uint64_t>(b);
      uint64_t next = b + 1 < blocks ? window + 0x40 : base;
      bool taken;
      switch (b % 4) {
        case 0: taken = true; break;
        case 1: taken = (i & 1) != 0; break;
        case 2: taken = i % 3 != 0; break;
        default: taken = false; break;
      }
      e.load(static_cast<uint64_t>(b), 4);
      e.mark("branch");
      e.cond(taken, next, 4);
      if (!taken) {
        e.plain(2);
        e.jump(next, 4);
      }
    }
  }
}

// Five branches whose windows differ only in bits that the tagged-table index
// ignores, so that with the same history they share every tagged set. Each runs
// after the same ten history bits, newest first: a, 1, 0, 1, 0, b, 1, 0, 1, 0.
// The holders follow a (seen by table 0) or b (seen by table 1 only) and the
// victim follows a. The bit a branch follows is set against its bimodal counter,
// which the generator tracks, so the bimodal base never predicts it and every
// tagged provider that does becomes useful. The holders run alone first, then
// with the victim, whose allocations meet sets full of useful holders, and last
// the victim runs alone.
void program_tage_useful(Emitter &e, std::mt19937_64 &rng) {
  const uint64_t loop = kBoot + 0x1000;
  const uint64_t window = 0x4800000 | 0x152a5;
  struct Branch {
    const char *role;
    bool flip;      // every index bit of the window inverted, so a second BTB set
    uint64_t high;  // window bits 20:18, which change only the tag
    int entry;      // halfword offset of the block start, for distinct path history
    bool follows_b;
    int bimodal;
  };
  Branch holder_a0{"holder", false, 0, 0, false, 1};
  Branch holder_b0{"holder", false, 1, 1, true, 1};
  Branch holder_a1{"holder", true, 0, 3, false, 1};
  Branch holder_b1{"holder", true, 1, 0, true, 1};
  Branch victim{"victim", false, 2, 2, false, 1};
  Branch *const holders[] = {&holder_a0, &holder_b0, &holder_a1, &holder_b1};
  const int warmup = 400;
  const int contention = 1500;
  const int release = 300;
  const int period = 9;

  // Push 0 then 1 and go to the next window
  auto pair = [&e](uint64_t next) {
    e.cond(false, 0, 4);
    e.cond(true, next, 4);
  };
  // Push one bit and go to the next window either way
  auto bit = [&e](bool taken, uint64_t next) {
    e.cond(taken, next, 4);
    if (!taken) e.jump(next, 4);
  };

  e.jump(loop, 4);
  for (int i = 0; i < warmup + contention + release; i++) {
    // The holders of a start alone, so that they own the table 0 sets before
    // the holders of b allocate there too
    Branch *branch = &victim;
    if (i < warmup / 4) {
      branch = holders[2 * (i % 2)];
    } else if (i < warmup) {
      branch = holders[i % 4];
    } else if (i < warmup + contention && (i - warmup) % period != period - 1) {
      branch = holders[(i - warmup) % period % 4];
    }

    // Set the followed bit against the branch's bimodal counter
    bool a = rng() & 1;
    bool b = rng() & 1;
    bool taken = branch->bimodal < 2;
    (branch->follows_b ? b : a) = taken;
    branch->bimodal = std::clamp(branch->bimodal + (taken ? 1 : -1), 0, 3);

    pair(loop + 0x40);
    pair(loop + 0x80);
    bit(b, loop + 0xc0);
    pair(loop + 0x100);
    pair(loop + 0x140);
    bit(a, loop + 0x180);
    e.plain(4);
    uint64_t start = ((window ^ (branch->flip ? 0x3ffffull : 0)) | branch->high << 18) << 5;
    start += 2 * static_cast<uint64_t>(branch->entry);
    e.ind(start, 4);
    e.plain(4);
    e.mark(branch->role);
    bit(taken, loop);
  }
}

// Random code: four layers of four functions made of straight code, loads,
// forward branches, one inner loop and direct and indirect calls into the next
// layer. Stride loads jump once in 250 instances.
void program_random(Emitter &e, std::mt19937_64 &rng) {
  enum class Op { Plain, Load, Skip, Loop, Call, ICall };
  struct Step {
    Op op = Op::Plain;
    int size = 4;
    uint64_t pc = 0;
    int arg = 0;        // skip length, loop start or callee
    int bias = 0;       // branch behaviour, trip count or load pattern
    int64_t state = 0;  // load value
    int runs = 0;       // instances of a stride load
  };
  struct Function {
    uint64_t entry = 0;
    uint64_t ret_pc = 0;
    std::vector<Step> steps;
  };
  const int layers = 4;
  const int width = 4;
  const uint64_t budget = 100000;
  std::vector<Function> functions(layers * width);
  for (int f = 0; f < layers * width; f++) {
    Function &fn = functions[static_cast<size_t>(f)];
    bool leaf = f / width == layers - 1;
    fn.entry = kBoot + 0x1000 + 0x400 * static_cast<uint64_t>(f) + 2 * (rng() % 16);
    uint64_t pc = fn.entry;
    int length = 4 + static_cast<int>(rng() % 24);
    bool has_loop = false;
    for (int i = 0; i < length; i++) {
      Step step;
      step.pc = pc;
      step.size = (rng() % 3 == 0) ? 2 : 4;
      int pick = static_cast<int>(rng() % 16);
      if (pick >= 5 && pick < 9) {
        step.op = Op::Load;
        step.bias = static_cast<int>(rng() % 4);
        step.state = static_cast<int64_t>(rng() % 40000) - 20000;
      } else if (pick >= 9 && pick < 11 && i + 2 < length) {
        step.op = Op::Skip;
        step.arg = 1 + static_cast<int>(rng() % 2);
        step.bias = static_cast<int>(rng() % 4);
      } else if (pick == 11 && i > 1 && !has_loop) {
        step.op = Op::Loop;
        step.arg = static_cast<int>(rng() % static_cast<uint64_t>(i));
        step.bias = 2 + static_cast<int>(rng() % 6);
        has_loop = true;
      } else if (pick >= 12 && pick < 15 && !leaf) {
        step.op = pick == 14 ? Op::ICall : Op::Call;
        step.arg = (f / width + 1) * width + static_cast<int>(rng() % width);
      }
      fn.steps.push_back(step);
      pc += static_cast<uint64_t>(step.size);
    }
    fn.ret_pc = pc;
  }

  uint64_t calls = 0;
  std::function<void(int)> run = [&](int f) {
    Function &fn = functions[static_cast<size_t>(f)];
    int trips = 0;
    for (size_t i = 0; i < fn.steps.size(); i++) {
      Step &step = fn.steps[i];
      e.pc = step.pc;
      switch (step.op) {
        case Op::Plain:
          e.plain(step.size);
          break;
        case Op::Load: {
          uint64_t value = static_cast<uint64_t>(step.state);

          // Break the stride now and then, so that a used value is wrong and replays
          if (step.bias == 0) step.state += ++step.runs % 250 == 0 ? 4096 : 8;
          if (step.bias == 1) step.state = step.state == 11 ? -7 : 11;
          if (step.bias == 2) value = rng();
          e.load(value, step.size);
          break;
        }
        case Op::Skip: {
          bool taken = step.bias == 0 || (step.bias == 2 && (calls & 1)) || (step.bias == 3 && (rng() & 1));
          size_t to = i + 1 + static_cast<size_t>(step.arg);
          e.cond(taken, to < fn.steps.size() ? fn.steps[to].pc : fn.ret_pc, step.size);
          if (taken) i = to - 1;
          break;
        }
        case Op::Loop: {
          bool taken = ++trips < step.bias && e.count() < budget;
          if (!taken) trips = 0;
          e.cond(taken, fn.steps[static_cast<size_t>(step.arg)].pc, step.size);
          if (taken) i = static_cast<size_t>(step.arg) - 1;
          break;
        }
        case Op::Call:
        case Op::ICall: {
          int callee = step.op == Op::ICall ? (f / width + 1) * width + static_cast<int>(rng() % width) : step.arg;
          e.call(functions[static_cast<size_t>(callee)].entry, [&] { run(callee); }, step.size,
                 step.op == Op::ICall);
          break;
        }
      }
    }
    e.pc = fn.ret_pc;
    e.ret(2);
  };

  uint64_t main_loop = kBoot + 0x100;
  e.jump(main_loop, 4);
  while (e.count() < 60000) {
    e.pc = main_loop;
    e.plain(4);
    int first = static_cast<int>(rng() % width);
    e.call(functions[static_cast<size_t>(first)].entry, [&] { run(first); }, 4, true);
    calls++;
    e.jump(main_loop, 4);
  }
}

// Two wide loads of one window. The first owns the wide way while both run,
// then the loop enters the window past it, so that only the second keeps running.
void program_wide_swap(Emitter &e, std::mt19937_64 &) {
  const uint64_t window = kBoot + 0x200;
  const int together = 3000;
  const int alone = 5000;
  e.jump(window, 4);
  for (int i = 0; i < together; i++) {
    e.mark("resident");
    e.mark("load");
    e.load(0x123400000000ull + 8ull * static_cast<uint64_t>(i), 4);
    e.mark("newcomer");
    e.mark("load");
    e.load(0x567800000000ull + 24ull * static_cast<uint64_t>(i), 4);
    e.cond(i < together - 1, window, 2);
  }

  // Loop from the second load alone
  e.cond(true, window + 4, 2);
  for (int i = together; i < together + alone; i++) {
    e.load(0x567800000000ull + 24ull * static_cast<uint64_t>(i), 4);
    e.cond(false, window, 2);
    e.cond(i < together + alone - 1, window + 4, 2);
  }
}

// Two narrow loads of one window that turn wide in the same iteration, and
// narrow again, in segments of 500 iterations. The narrow values are random,
// so that no used prediction holds the second load's commit back from the
// first's.
void program_wide_pair(Emitter &e, std::mt19937_64 &rng) {
  const uint64_t window = kBoot + 0x200;
  const int segment = 500;
  const int count = 6000;
  auto narrow = [&rng] { return static_cast<uint64_t>(static_cast<int64_t>(rng() % 60001) - 30000); };
  e.jump(window, 4);
  for (int i = 0; i < count; i++) {
    const bool wide = (i / segment) % 2 == 1;
    const uint64_t step = static_cast<uint64_t>(i);
    if (i > 0 && i % segment == 0) e.value_break();
    e.mark("load");
    e.load(wide ? 0x1000000000ull + 4 * step : narrow(), 4);
    if (i > 0 && i % segment == 0) e.value_break();
    e.mark("load");
    e.load(wide ? 0x2000000000ull - 2 * step : narrow(), 4);
    e.plain(2);
    e.cond(i < count - 1, window, 2);
  }
}

// Sixteen windows, each with a stride or constant load and then a pointer
// load. The first loads warm up alone, each window left for a filler block
// before its pointer load, then every window runs both loads at one block a
// cycle, more sets than the value buffer holds, then the first loads run alone
// again. A separate window holds a stride load that runs only in the quiet
// phases.
void program_mark_burst(Emitter &e, std::mt19937_64 &rng) {
  const int windows = 16;
  const uint64_t base = kBoot + 0x1000;
  const uint64_t fillers = kBoot + 0x2000;
  const uint64_t quiet = kBoot + 0x3000;
  // Windows 0 and 9, 2 and 11, 4 and 13, and 6 and 15 share a set each, with
  // tags 0 and 1, so that a block in flight about nine blocks after a committed
  // one often belongs to its set. The other windows have a set each.
  auto paired = [](int w) { return w < 8 ? w % 2 == 0 : w % 2 == 1; };
  auto window = [&](int w) {
    if (!paired(w)) return base + 0x20 * static_cast<uint64_t>(w);
    return base + 0x200 + 0x20 * static_cast<uint64_t>((w % 8) / 2) + 0x8000 * static_cast<uint64_t>(w / 8);
  };
  auto filler = [&](int w) { return fillers + 0x20 * static_cast<uint64_t>(w); };
  uint64_t visits = 0;
  uint64_t quiet_visits = 0;

  // Paired and even windows load a constant, which a lost training does not break
  auto stride = [&](int w) {
    e.mark("stride");
    e.mark("load");
    const bool constant = paired(w) || w % 2 == 0;
    e.load(0x100 + (constant ? 0 : 8 * visits) + 0x400 * static_cast<uint64_t>(w), 4);
  };
  auto quiet_block = [&] {
    e.mark("quiet");
    e.mark("load");
    e.load(0x5000 + 12 * quiet_visits++, 4);
    e.plain(2);
    e.jump(window(0), 4);
  };

  // One pass of the stride loads, each window left before its pointer load
  auto warm_pass = [&](bool into_burst) {
    for (int w = 0; w < windows; w++) {
      stride(w);
      const bool leave = into_burst && w == windows - 1;
      e.cond(!leave, filler(w), 2);
      if (leave) break;
      e.plain(4);
      e.jump(w + 1 < windows ? window(w + 1) : quiet, 4);
    }
    visits++;
    if (!into_burst) quiet_block();
  };

  // Both loads of every window, entered from the pointer load of the last window
  auto pointer = [&](int w) {
    e.mark("pointer");
    e.load(0x3fc000000000ull | (rng() & 0xfffffff8ull), 4);
    e.jump(w + 1 < windows ? window(w + 1) : window(0), 2);
  };

  e.jump(window(0), 4);
  for (int pass = 0; pass < 150; pass++) warm_pass(pass == 149);
  pointer(windows - 1);
  for (int pass = 0; pass < 40; pass++) {
    for (int w = 0; w < windows; w++) {
      stride(w);
      const bool leave = pass == 39 && w == windows - 1;
      e.cond(leave, filler(w), 2);
      if (leave) break;
      pointer(w);
    }
    visits++;
  }
  e.plain(4);
  e.jump(quiet, 4);
  quiet_block();
  for (int pass = 0; pass < 100; pass++) warm_pass(false);
}

}  // namespace

std::vector<std::string> synthetic_programs() {
  return {"loop",      "calls",       "recursion",    "jumptable",    "stride",       "straddle",
          "mixed",     "pairs",       "breaks",       "bias",         "dispatch",     "hot_loop",
          "ras_edges", "rvc_edge",    "cycle3",       "ring",         "stride_cycle", "cycle_cross",
          "stride_cross", "stride_one", "pairs_long", "loop_exit",    "block_ring",   "tage_useful",
          "random",
          "wide_swap", "wide_pair",   "mark_burst"};
}

bool make_synthetic(const std::string &program, uint64_t seed, Trace &trace) {
  static const std::unordered_map<std::string, void (*)(Emitter &, std::mt19937_64 &)> table = {
      {"loop", program_loop},           {"calls", program_calls},
      {"recursion", program_recursion}, {"jumptable", program_jumptable},
      {"stride", program_stride},       {"straddle", program_straddle},
      {"mixed", program_mixed},         {"pairs", program_pairs},
      {"breaks", program_breaks},
      {"bias", program_bias},
      {"dispatch", program_dispatch},
      {"hot_loop", program_hot_loop},
      {"ras_edges", program_ras_edges},
      {"rvc_edge", program_rvc_edge},
      {"cycle3", program_cycle3},
      {"ring", program_ring},
      {"stride_cycle", program_stride_cycle},
      {"cycle_cross", program_cycle_cross},
      {"stride_cross", program_stride_cross},
      {"stride_one", program_stride_one},
      {"pairs_long", program_pairs_long},
      {"loop_exit", program_loop_exit},
      {"block_ring", program_block_ring},
      {"tage_useful", program_tage_useful},
      {"random", program_random},
      {"wide_swap", program_wide_swap},
      {"wide_pair", program_wide_pair},
      {"mark_burst", program_mark_burst},
  };
  auto found = table.find(program);
  if (found == table.end()) return false;
  trace.name = program;
  trace.insts.clear();
  trace.marks.clear();
  trace.value_breaks.clear();
  std::mt19937_64 rng(seed);
  Emitter e(trace);
  e.pc = kBoot;
  e.plain(4);
  e.jump(kBoot + 0x40, 4);
  found->second(e, rng);
  trace.build_static();
  return true;
}

}  // namespace sbp
