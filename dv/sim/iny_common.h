#ifndef INY_COMMON_H
#define INY_COMMON_H

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

constexpr int kLineBytes = 64;
constexpr int kPorts = 4;
constexpr int kAxiIds = 16;
constexpr double kCycleNs = 1000.0 / 425.0;
constexpr double kLineRateGBs = 64.0 * 0.425;  // 27.2 GB/s
constexpr uint64_t kLinkSampleDelay = 4;         // cycles for a link_up edge to reach the block's logic

inline uint64_t ns_to_cycles(double ns) { return static_cast<uint64_t>(ns / kCycleNs + 0.5); }

// RANDOM NUMBERS
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }
  void reseed(uint64_t seed) {
    state_ = seed ^ 0x9e3779b97f4a7c15ull;
    for (int i = 0; i < 4; ++i) next();
  }
  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + below(hi - lo + 1); }
  double unit() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double p) { return p > 0.0 && unit() < p; }

 private:
  uint64_t state_;
};

inline uint64_t mix64(uint64_t z) {
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

// RUN OPTIONS
struct SimOptions {
  std::string scenario = "rw_many_sets";
  uint64_t seed = 1;
  double host_lat_ns = -1.0;     // fixed answer latency, negative draws 200..900 ns
  double host_wr_lat_ns = -1.0;  // write answers only
  double host_go_with_pull = 0.0;  // split WrInv answers with the GO right behind the WritePull
  double snoop_rate = -1.0;      // negative takes the scenario default
  uint64_t cycles = 0;           // zero takes the scenario default
  int ports = 0;                 // zero takes the scenario default
  bool measure_bw = false;
  uint64_t watchdog = 20000;
  int64_t timeout_tick = -1;     // TIMEOUT_TICK, negative takes the scenario setting
  int verbose = 0;
  int log_limit = 20;
};

// ERROR LOG
class ErrorLog {
 public:
  void fail(uint64_t cycle, const char *who, const char *fmt, ...) __attribute__((format(printf, 4, 5)));
  int count() const { return count_; }
  const std::string &first() const { return first_; }
  void set_limit(int limit) { limit_ = limit; }

 private:
  int count_ = 0;
  int limit_ = 20;
  std::string first_;
};

ErrorLog &errors();

// Message trace, printed with --verbose 2 and above.
extern int g_trace;
#define INY_TRACE(...) \
  do {                   \
    if (g_trace) printf(__VA_ARGS__); \
  } while (0)


// Valid and payload must hold from the first valid cycle to the transfer.
class StableCheck {
 public:
  void sample(uint64_t cycle, const char *what, bool valid, bool ready,
              const std::vector<uint64_t> &payload);

 private:
  bool held_ = false;
  std::vector<uint64_t> last_;
};

void copy_wide(const uint32_t *words, uint8_t *bytes);
void copy_to_wide(const uint8_t *bytes, uint32_t *words);

#endif
