#include "iny_ref_model.h"

#include <algorithm>
#include <cstdio>

namespace iny {

namespace {

constexpr int kExactLimit = 16;       // writes the ordered search takes on
constexpr int kSearchBudget = 40000;  // nodes before the per-byte fallback

bool bit(uint64_t mask, int index) { return (mask >> index) & 1; }

bool same_under(const Line &a, const Line &b, uint64_t mask) {
  for (int i = 0; i < kLineBytes; ++i) {
    if (bit(mask, i) && a[i] != b[i]) return false;
  }
  return true;
}

}  // namespace

uint32_t bank_of(uint64_t line) {
  uint32_t bank = 0;
  for (int pair = 0; pair < 10; ++pair) bank ^= (line >> (2 * pair)) & 3;
  return bank;
}

void merge_line(Line &into, const Line &from, uint64_t mask) {
  for (int i = 0; i < kLineBytes; ++i) {
    if (bit(mask, i)) into[i] = from[i];
  }
}

std::string hex_line(const Line &value, uint64_t mask) {
  std::string text;
  char byte[4];
  for (int i = kLineBytes - 1; i >= 0; --i) {
    if (bit(mask, i)) {
      snprintf(byte, sizeof byte, "%02x", value[i]);
      text += byte;
    } else {
      text += "--";
    }
    if (i % 8 == 0 && i != 0) text += '_';
  }
  return text;
}

std::string diff_line(const Line &expected, const Line &seen, uint64_t mask) {
  std::string text;
  int shown = 0;
  int total = 0;
  for (int i = 0; i < kLineBytes; ++i) {
    if (!bit(mask, i) || expected[i] == seen[i]) continue;
    ++total;
    if (shown < 6) {
      char item[40];
      snprintf(item, sizeof item, "%sbyte %d exp %02x got %02x", shown ? ", " : "", i, expected[i],
               seen[i]);
      text += item;
      ++shown;
    }
  }
  if (total > shown) text += " (" + std::to_string(total) + " bytes differ)";
  return text;
}

// AXI BURSTS

void split_burst(uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                 std::vector<BeatSpan> &beats, std::vector<LineSpan> &ops) {
  beats.clear();
  ops.clear();
  const uint64_t bytes = 1ull << std::min<uint32_t>(size, 6);
  const uint64_t aligned = addr & ~(bytes - 1);
  const uint64_t total = bytes * (uint64_t(len) + 1);
  const uint64_t wrap_base = (total & (total - 1)) == 0 ? addr & ~(total - 1) : aligned;

  for (uint32_t i = 0; i <= len; ++i) {
    uint64_t beat_addr;
    if (burst == 0) {
      beat_addr = addr;
    } else if (burst == 2) {
      beat_addr = wrap_base + ((aligned - wrap_base) + i * bytes) % total;
    } else {
      beat_addr = i == 0 ? addr : aligned + i * bytes;
    }
    beat_addr &= kAddrMask;

    const int low = int(beat_addr & 63);
    const int high = int((beat_addr & ~(bytes - 1)) & 63) + int(bytes) - 1;
    const uint64_t upper = high >= 63 ? kAllBytes : (1ull << (high + 1)) - 1;
    const uint64_t lanes = upper & ~((1ull << low) - 1);
    const uint64_t line = beat_addr >> 6;
    beats.push_back({line, lanes});

    if (i == 0 || ops.back().line != line) {
      ops.push_back({line, i, 1, lanes});
    } else {
      ops.back().beats++;
      ops.back().lanes |= lanes;
    }
  }
}

// CSR HISTORY

int Settings::cap() const {
  if (weak_write_cap <= 0) return 1;
  return std::min(weak_write_cap, 64);
}

void SettingsHistory::set(const Settings &settings, uint64_t cycle) {
  if (entries_.back().first >= cycle) {
    entries_.back().second = settings;
  } else {
    entries_.push_back({cycle, settings});
  }
}

bool SettingsHistory::any(uint64_t from, uint64_t to,
                          const std::function<bool(const Settings &)> &test) const {
  for (size_t i = 0; i < entries_.size(); ++i) {
    const uint64_t start = entries_[i].first;
    const uint64_t end = i + 1 < entries_.size() ? entries_[i + 1].first : kNever;
    if (start <= to && end > from && test(entries_[i].second)) return true;
  }
  return false;
}

// LINE VALUES

std::vector<WriteEffect> &ValueModel::history(uint64_t line) const {
  auto found = lines_.find(line);
  if (found != lines_.end()) return found->second;
  WriteEffect base;
  base.data = initial(line);
  base.mask = kAllBytes;
  base.lo = 0;
  base.hi = 0;
  base.base = true;
  auto &entry = lines_[line];
  entry.push_back(base);
  return entry;
}

const Line &ValueModel::initial(uint64_t line) const {
  auto found = initial_values_.find(line);
  if (found != initial_values_.end()) return found->second;
  Line value{};
  if (initial_) initial_(line, value.data());
  return initial_values_.emplace(line, value).first->second;
}

uint64_t ValueModel::add_write(uint64_t line, const Line &data, uint64_t mask, uint64_t lo,
                               int port, uint32_t axi_id, uint64_t order) {
  WriteEffect write;
  write.serial = next_serial_++;
  write.data = data;
  write.mask = mask;
  write.lo = lo;
  write.port = port;
  write.axi_id = axi_id;
  write.order = order;
  history(line).push_back(write);
  line_of_serial_[write.serial] = line;
  return write.serial;
}

void ValueModel::complete_write(uint64_t serial, uint64_t hi, bool optional) {
  auto found = line_of_serial_.find(serial);
  if (found == line_of_serial_.end()) return;
  for (auto &write : history(found->second)) {
    if (write.serial != serial) continue;
    if (write.hi == kNever) write.hi = std::max(hi, write.lo + 1);
    write.optional |= optional;
  }
  line_of_serial_.erase(found);
}

void ValueModel::raise_lo(uint64_t serial, uint64_t lo) {
  auto found = line_of_serial_.find(serial);
  if (found == line_of_serial_.end()) return;
  for (auto &write : history(found->second)) {
    if (write.serial == serial && write.hi == kNever) write.lo = std::max(write.lo, lo);
  }
}

void ValueModel::barrier(uint64_t line, const Line &value, uint64_t cycle) {
  WriteEffect write;
  write.serial = next_serial_++;
  write.data = value;
  write.mask = kAllBytes;
  write.lo = cycle;
  write.hi = cycle + 1;
  history(line).push_back(write);
}

void ValueModel::clamp_pending(uint64_t cycle) {
  for (auto &entry : line_of_serial_) {
    for (auto &write : history(entry.second)) {
      if (write.serial != entry.first) continue;
      write.hi = std::max(cycle, write.lo + 1);
      write.optional = true;
    }
  }
  line_of_serial_.clear();
}

std::vector<uint64_t> ValueModel::lines() const {
  std::vector<uint64_t> keys;
  keys.reserve(lines_.size());
  for (auto &entry : lines_) keys.push_back(entry.first);
  std::sort(keys.begin(), keys.end());
  return keys;
}

bool ValueModel::per_byte(const std::vector<const WriteEffect *> &set,
                          const std::vector<bool> &required, const Line &seen,
                          uint64_t mask) const {
  for (int b = 0; b < kLineBytes; ++b) {
    if (!bit(mask, b)) continue;
    bool explained = false;
    for (size_t i = 0; i < set.size() && !explained; ++i) {
      if (!bit(set[i]->mask, b) || set[i]->data[b] != seen[b]) continue;
      bool hidden = false;
      for (size_t j = 0; j < set.size() && !hidden; ++j) {
        hidden = j != i && required[j] && bit(set[j]->mask, b) &&
                 (set[i]->base || set[i]->hi <= set[j]->lo);
      }
      explained = !hidden;
    }
    if (!explained) return false;
  }
  return true;
}

MatchResult ValueModel::observe(uint64_t line, uint64_t lo, uint64_t hi, const Line &seen,
                                uint64_t mask) const {
  MatchResult result;
  const auto &all = history(line);

  // candidates
  std::vector<const WriteEffect *> set;
  for (const auto &write : all) {
    if (!write.base && write.lo >= hi) continue;
    if (!(write.mask & mask)) continue;
    set.push_back(&write);
  }
  auto precedes = [](const WriteEffect *a, const WriteEffect *b) {
    if (a->base) return !b->base;
    if (b->base) return false;
    if (a->hi <= b->lo) return true;
    return a->port >= 0 && a->port == b->port && a->axi_id == b->axi_id && a->order < b->order;
  };
  auto must = [&](const WriteEffect *w) { return w->base || (!w->optional && w->hi <= lo); };

  // writes hidden by a required later write
  std::vector<const WriteEffect *> live;
  for (const auto *write : set) {
    uint64_t covered = 0;
    for (const auto *later : set) {
      if (later != write && must(later) && precedes(write, later)) covered |= later->mask;
    }
    if ((write->mask & mask & ~covered) != 0) live.push_back(write);
  }

  // newest value for the report
  std::vector<const WriteEffect *> sorted = live;
  std::stable_sort(sorted.begin(), sorted.end(), [](const WriteEffect *a, const WriteEffect *b) {
    if (a->base != b->base) return a->base;
    return a->lo < b->lo;
  });
  for (const auto *write : sorted) {
    if (!write->optional) merge_line(result.expected, write->data, write->mask);
  }

  const int n = int(live.size());
  std::vector<bool> required(n);
  for (int i = 0; i < n; ++i) required[i] = must(live[i]);
  if (n > kExactLimit) {
    ++relaxed_;
    result.relaxed = true;
    result.ok = per_byte(live, required, seen, mask);
    return result;
  }

  uint32_t required_set = 0;
  std::vector<uint32_t> preds(n, 0);
  std::vector<uint32_t> related(n, 0);
  for (int i = 0; i < n; ++i) {
    if (required[i]) required_set |= 1u << i;
    for (int j = 0; j < n; ++j) {
      if (i == j) continue;
      if (precedes(live[j], live[i])) {
        preds[i] |= 1u << j;
        related[i] |= 1u << j;
        related[j] |= 1u << i;
      }
      if (live[i]->mask & live[j]->mask) related[i] |= 1u << j;
    }
  }

  int budget = kSearchBudget;
  bool found = false;
  // A write still waiting for its B may yet fail, so it does not hold back the
  // writes after it on its ID. One left out before a later one is dropped.
  uint32_t optional_set = 0;
  for (int i = 0; i < n; ++i) {
    if (live[i]->optional || live[i]->hi == kNever) optional_set |= 1u << i;
  }

  std::function<void(uint32_t, uint32_t, const Line &, uint64_t, int)> search =
      [&](uint32_t included, uint32_t dropped, const Line &value, uint64_t latest, int last) {
        if (found || --budget <= 0) return;

        // a cut here
        if ((included & required_set) == required_set) {
          const uint64_t point = std::max(latest, lo);
          bool cut = point < hi;
          for (int j = 0; j < n && cut; ++j) {
            if (!(included >> j & 1) && !live[j]->optional && live[j]->hi <= point) cut = false;
          }
          if (cut && same_under(value, seen, mask)) {
            found = true;
            return;
          }
        }

        for (int c = 0; c < n && !found; ++c) {
          if ((included | dropped) >> c & 1) continue;
          if (preds[c] & ~included & ~optional_set) continue;
          const WriteEffect *write = live[c];
          const uint64_t next = write->base ? latest : std::max(latest, write->lo);
          if (!write->base && next >= write->hi) continue;
          if (std::max(next, lo) >= hi) continue;
          if (last >= 0 && c < last && !(related[c] >> last & 1)) continue;
          bool stuck = false;
          for (int j = 0; j < n && !stuck; ++j) {
            stuck = j != c && !(included >> j & 1) && !live[j]->optional && live[j]->hi <= next;
          }
          if (stuck) continue;
          Line merged = value;
          merge_line(merged, write->data, write->mask);
          search(included | (1u << c), dropped | (preds[c] & ~included), merged, next, c);
        }
      };
  search(0, 0, Line{}, 0, -1);

  if (found) {
    result.ok = true;
  } else if (budget <= 0) {
    ++relaxed_;
    result.relaxed = true;
    result.ok = per_byte(live, required, seen, mask);
  }
  return result;
}

void ValueModel::collect(uint64_t horizon) {
  for (auto &entry : lines_) {
    auto &writes = entry.second;
    if (writes.size() < 4) continue;
    std::vector<bool> dead(writes.size(), false);
    for (size_t i = 0; i < writes.size(); ++i) {
      const auto &write = writes[i];
      if (write.hi == kNever) continue;
      uint64_t covered = 0;
      for (size_t j = 0; j < writes.size(); ++j) {
        const auto &later = writes[j];
        if (j == i || later.optional || later.base || later.hi > horizon) continue;
        if (write.base || write.hi <= later.lo) covered |= later.mask;
      }
      dead[i] = (write.mask & ~covered) == 0;
    }
    size_t kept = 0;
    for (size_t i = 0; i < writes.size(); ++i) {
      if (!dead[i]) writes[kept++] = writes[i];
    }
    writes.resize(kept);
  }
}

}  // namespace iny
