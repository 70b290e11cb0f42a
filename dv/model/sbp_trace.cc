// Commit traces and static code

#include "sbp_trace.h"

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

  size_t count() const { return trace_.insts.size(); }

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

}  // namespace

std::vector<std::string> synthetic_programs() {
  return {"loop", "calls", "recursion", "jumptable", "stride", "straddle", "mixed", "pairs", "breaks"};
}

bool make_synthetic(const std::string &program, uint64_t seed, Trace &trace) {
  static const std::unordered_map<std::string, void (*)(Emitter &, std::mt19937_64 &)> table = {
      {"loop", program_loop},           {"calls", program_calls},
      {"recursion", program_recursion}, {"jumptable", program_jumptable},
      {"stride", program_stride},       {"straddle", program_straddle},
      {"mixed", program_mixed},         {"pairs", program_pairs},
      {"breaks", program_breaks},
  };
  auto found = table.find(program);
  if (found == table.end()) return false;
  trace.name = program;
  trace.insts.clear();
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
