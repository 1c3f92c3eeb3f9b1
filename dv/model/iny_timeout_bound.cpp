#include "iny_timeout_bound.h"

#include <algorithm>
#include <cmath>
#include <map>

namespace iny {

// TICK HISTORY
void TickHistory::set(uint64_t cycle, uint32_t tick) {
  if (tick) ever_ = true;
  if (!changes_.empty()) {
    cycle = std::max(cycle, changes_.back().first);
    if (changes_.back().second == tick) return;
    if (changes_.back().first == cycle) {
      changes_.back().second = tick;
      return;
    }
  } else if (!tick) {
    return;
  }
  changes_.push_back({cycle, tick});
}

double TickHistory::periods_between(uint64_t from, uint64_t to) const {
  double periods = 0.0;
  for (size_t n = 0; n < changes_.size(); ++n) {
    const uint32_t tick = changes_[n].second;
    if (!tick) continue;
    const uint64_t start = std::max(from, changes_[n].first);
    const uint64_t end = std::min(to, n + 1 < changes_.size() ? changes_[n + 1].first : kNever);
    if (end > start) periods += static_cast<double>(end - start) / tick;
  }
  return periods;
}

uint64_t TickHistory::after_periods(uint64_t from, double periods) const {
  size_t next = 0;
  uint32_t tick = 0;
  while (next < changes_.size() && changes_[next].first <= from) tick = changes_[next++].second;
  double left = periods;
  uint64_t at = from;
  for (;;) {
    const uint64_t end = next < changes_.size() ? changes_[next].first : kNever;
    if (tick) {
      const double room = static_cast<double>(end - at) / tick;
      if (end == kNever || room >= left) return at + static_cast<uint64_t>(std::ceil(left * tick - 1e-9));
      left -= room;
    }
    if (end == kNever) return kNever;
    at = end;
    tick = changes_[next++].second;
  }
}

// READ TRACKER TIMEOUTS
namespace {

// Two trackers can reach their age limit on one tick when no whole tick period separates their allocations,
// each of which falls between its AR handshake and its request's first valid.
bool can_share_tick(const ReadTimeout &a, const ReadTimeout &b, const TickHistory &ticks) {
  if (a.bank != b.bank) return false;
  const ReadTimeout &early = a.valid <= b.valid ? a : b;
  const ReadTimeout &late = a.valid <= b.valid ? b : a;
  if (late.accept <= early.valid) return true;
  return ticks.periods_between(early.valid, late.accept) < 1.0;
}

}  // namespace

std::vector<ReadTimeoutVerdict> judge_read_timeouts(const std::vector<ReadTimeout> &reads, const TickHistory &ticks,
                                                    const std::vector<std::vector<uint64_t>> &port_beats) {
  const size_t count = reads.size();
  std::vector<ReadTimeoutVerdict> verdicts(count);

  for (size_t i = 0; i < count; ++i) {
    ReadTimeoutVerdict &v = verdicts[i];
    for (size_t j = 0; j < count; ++j) v.sharing += can_share_tick(reads[i], reads[j], ticks);
    v.earliest = ticks.after_periods(reads[i].accept, kAgeLimit - 1);
    v.latest = ticks.after_periods(reads[i].valid, kAgeLimit);
    if (v.latest != kNever) v.latest += kTimeoutAnswer + kReadBulkStep * (v.sharing - 1);
  }

  // R order within an ID, then R beats of other reads on the port
  std::map<std::pair<int, uint32_t>, std::vector<size_t>> by_id;
  for (size_t i = 0; i < count; ++i) by_id[{reads[i].port, reads[i].id}].push_back(i);
  for (auto &entry : by_id) {
    std::vector<size_t> &order = entry.second;
    std::stable_sort(order.begin(), order.end(), [&](size_t a, size_t b) { return reads[a].accept < reads[b].accept; });
    const std::vector<uint64_t> *beats = static_cast<size_t>(entry.first.first) < port_beats.size()
                                             ? &port_beats[entry.first.first]
                                             : nullptr;
    uint64_t previous = 0;
    for (size_t i : order) {
      const ReadTimeout &r = reads[i];
      ReadTimeoutVerdict &v = verdicts[i];
      v.due = v.latest;
      if (v.due != kNever && previous) v.due = std::max(v.due, previous + 1);
      if (v.due != kNever && beats)
        while (v.due != r.answer && std::binary_search(beats->begin(), beats->end(), v.due)) ++v.due;
      v.early = r.answer && r.answer < v.earliest;
      v.late = v.due != kNever && (!r.answer || r.answer > v.due);
      if (r.answer) previous = r.answer;
    }
  }
  return verdicts;
}

uint64_t read_orphaned_by(const TickHistory &ticks, uint64_t valid) { return ticks.after_periods(valid, kAgeLimit); }

}  // namespace iny
