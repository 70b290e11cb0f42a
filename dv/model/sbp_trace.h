// Commit traces and static code

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

namespace sbp {

enum class Kind : uint8_t { None = 0, Cond = 1, Jump = 2, Call = 3, Ret = 4, Ind = 5, ICall = 6 };

struct Inst {
  uint64_t pc = 0;
  int size = 4;
  Kind kind = Kind::None;
  bool taken = false;
  uint64_t target = 0;
  bool is_load = false;
  uint64_t value = 0;

  uint64_t next_pc() const { return taken ? target : pc + size; }
};

struct StaticInst {
  int size = 4;
  Kind kind = Kind::None;
  uint64_t target = 0;  // direct target, zero when unknown
};

char kind_letter(Kind kind);
bool kind_from_letter(char letter, Kind &kind);
bool is_cfi(Kind kind);
bool is_direct_uncond(Kind kind);  // jump, call or return: predecode can redirect on them

class Trace {
 public:
  std::string name;
  std::vector<Inst> insts;

  // Instructions a test looks at, by role ("load", "branch", ...)
  std::map<std::string, std::vector<uint64_t>> marks;
  // Instances of a marked load at which its value pattern changes
  std::map<uint64_t, std::vector<uint64_t>> value_breaks;
  // Dynamic instance number of every line, counted per PC from 0
  std::vector<uint32_t> instance;

  bool load(const std::string &path, std::string &error);
  bool save(const std::string &path) const;
  void build_static();
  bool check(std::string &error) const;

  // Static code seen on the committed path; unseen PCs are plain 2-byte code
  const StaticInst *lookup(uint64_t pc) const;

 private:
  std::unordered_map<uint64_t, StaticInst> code_;
};

// Synthetic programs in the trace format
std::vector<std::string> synthetic_programs();
bool make_synthetic(const std::string &program, uint64_t seed, Trace &trace);

}  // namespace sbp
