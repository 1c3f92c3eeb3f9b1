#ifndef INY_REF_MODEL_H
#define INY_REF_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

namespace iny {

constexpr int kLineBytes = 64;
constexpr uint64_t kAllBytes = ~0ull;
constexpr uint64_t kNever = ~0ull;
constexpr uint64_t kAddrMask = (1ull << 52) - 1;

using Line = std::array<uint8_t, kLineBytes>;
using LineSource = std::function<void(uint64_t line, uint8_t *out)>;

uint32_t bank_of(uint64_t line);
std::string hex_line(const Line &value, uint64_t mask = kAllBytes);
std::string diff_line(const Line &expected, const Line &seen, uint64_t mask);
void merge_line(Line &into, const Line &from, uint64_t mask);

// AXI BURSTS

struct BeatSpan {
  uint64_t line;
  uint64_t lanes;  // bytes of the beat inside its line
};

struct LineSpan {
  uint64_t line;
  uint32_t first_beat;
  uint32_t beats;
  uint64_t lanes;  // union of the beat lanes
};

// Splits a burst the way the block does: a new line operation at the first
// beat and at every beat whose line differs from the beat before it.
void split_burst(uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                 std::vector<BeatSpan> &beats, std::vector<LineSpan> &ops);

// CSR HISTORY

struct Settings {
  bool alloc_enable = true;
  bool rd_shared = false;
  int clean_policy = 0;  // 3 acts as 0
  uint16_t ordered_mask[4] = {0, 0, 0, 0};
  int weak_write_cap = 32;
  uint32_t timeout_tick = 0;

  int policy() const { return clean_policy == 3 ? 0 : clean_policy; }
  int cap() const;
};

class SettingsHistory {
 public:
  void set(const Settings &settings, uint64_t cycle);
  const Settings &now() const { return entries_.back().second; }

  // True when some setting in force during [from, to] satisfies the test.
  bool any(uint64_t from, uint64_t to, const std::function<bool(const Settings &)> &test) const;

 private:
  std::vector<std::pair<uint64_t, Settings>> entries_{{0, Settings{}}};
};

// LINE VALUES
//
// Read data rule. Every write line operation is an interval (lo, hi): lo is
// the cycle its W data was complete, hi the cycle of its B. An observation
// over (lo, hi), whether an R line, snoop or evict data or a host fill, must
// equal the line after some set of writes applied in some order. The set
// holds every write whose OKAY B came at or before the observation's lo and
// nothing whose data came at or after its hi. Two writes are ordered when the
// B of one comes no later than the data of the other, and writes of one port
// and ID keep AW order. A write answered with SLVERR may be left out. A
// recovery writes the host memory image over every line, and a read miss must
// also return its own H2D Data unchanged.

// One write line operation on the value history. Its effect falls strictly
// inside (lo, hi): lo is the cycle its data was complete, hi its B.
struct WriteEffect {
  uint64_t serial = 0;
  Line data{};
  uint64_t mask = 0;
  uint64_t lo = 0;
  uint64_t hi = kNever;
  bool optional = false;  // may never have taken effect
  bool base = false;      // initial contents, first in every order
  int port = -1;
  uint32_t axi_id = 0;
  uint64_t order = 0;     // AW order within one port and ID
};

struct MatchResult {
  bool ok = false;
  bool relaxed = false;  // fell back to the per-byte check
  Line expected{};       // the newest value, for the report
};

class ValueModel {
 public:
  explicit ValueModel(LineSource initial) : initial_(std::move(initial)) {}

  uint64_t add_write(uint64_t line, const Line &data, uint64_t mask, uint64_t lo, int port,
                     uint32_t axi_id, uint64_t order);
  void complete_write(uint64_t serial, uint64_t hi, bool optional);
  void raise_lo(uint64_t serial, uint64_t lo);

  // The line holds value from cycle onward, whatever came before.
  void barrier(uint64_t line, const Line &value, uint64_t cycle);

  // Writes still in flight at a recovery either took effect before it or
  // never did.
  void clamp_pending(uint64_t cycle);

  // Whether the line held `seen` (under mask) at some instant in (lo, hi).
  MatchResult observe(uint64_t line, uint64_t lo, uint64_t hi, const Line &seen,
                      uint64_t mask) const;

  // Drops writes that no observation starting at or after horizon can see.
  void collect(uint64_t horizon);

  const Line &initial(uint64_t line) const;
  std::vector<uint64_t> lines() const;
  uint64_t relaxed_checks() const { return relaxed_; }

 private:
  std::vector<WriteEffect> &history(uint64_t line) const;
  bool per_byte(const std::vector<const WriteEffect *> &set, const std::vector<bool> &required,
                const Line &seen, uint64_t mask) const;

  LineSource initial_;
  mutable std::unordered_map<uint64_t, std::vector<WriteEffect>> lines_;
  mutable std::unordered_map<uint64_t, Line> initial_values_;
  std::unordered_map<uint64_t, uint64_t> line_of_serial_;
  uint64_t next_serial_ = 1;
  mutable uint64_t relaxed_ = 0;
};

}  // namespace iny

#endif
