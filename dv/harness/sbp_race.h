// Redirects that race a retire or a squash

#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "sbp_port_model.h"
#include "sbp_ports.h"

namespace sbp {

// Sends requests for entries that leave the FTQ between the request and its
// apply: a retire in the request cycle or the next, or a squash by an older
// redirect applied in the request cycle. Every such request must be ignored.
class RedirectRace {
 public:
  RedirectRace(Log &log, uint64_t seed) : log_(log), rng_(seed ^ 0x5bd1e995ull) {}

  // Add a request to this cycle's inputs, after the core decided its own
  void inject(uint64_t cycle, PortsIn &in, const PortModel &model);
  // Follow the outputs of the cycle, before and after the port model's step
  void before_step(uint64_t cycle, const PortsIn &in, const PortsOut &out, const PortModel &model);
  void after_step(const PortModel &model);
  void reset();

  uint64_t sent() const { return sent_; }
  void report(std::map<std::string, double> &figures) const;

 private:
  struct Sent {
    uint64_t cycle = 0;
    int idx = 0;
    bool squash = false;
  };
  void send(uint64_t cycle, PortsIn &in, int idx, int offset, bool squash);

  Log &log_;
  std::mt19937_64 rng_;
  std::vector<Sent> open_;
  bool injected_now_ = false;

  // Blocks squashed by the redirect of the last cycle, still valid in this one
  std::vector<PortModel::BlockView> before_;
  std::vector<PortModel::BlockView> squashed_;
  uint64_t squash_cycle_ = 0;
  int redirected_ = -1;
  bool squash_backend_ = false;

  uint64_t sent_ = 0;
  uint64_t retire_now_ = 0;
  uint64_t retire_next_ = 0;
  uint64_t retire_commit_ = 0;
  uint64_t squash_be_ = 0;
  uint64_t squash_pd_ = 0;
  uint64_t stale_backend_ = 0;
  uint64_t stale_predecode_ = 0;
};

}  // namespace sbp
