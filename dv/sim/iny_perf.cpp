#include "iny_perf.h"

#include <map>
#include <string>
#include <vector>

#include "iny_bench.h"
#include "svdpi.h"

namespace {

constexpr int kBanks = 4;
constexpr int kReadTrackers = 256;
constexpr int kWriteTrackers = 80;

const Bench *watched = nullptr;
std::map<std::string, std::vector<long long>> totals;

// Names in the order of the classes in the monitor package.
const char *const kSlots[] = {"read",          "ownership write", "weak write",      "strong write",
                              "flush write",   "replay read",     "replay own",      "replay weak",
                              "replay strong", "replay flush",    "install",         "snoop",
                              "woken snoop",   "maintenance",     "idle",            "held, tag half",
                              "held, data credit", "held, replay room", "held, write needs", "held, flush",
                              "held, other"};
constexpr int kNumSlots = sizeof(kSlots) / sizeof(kSlots[0]);
constexpr int kSlotIdle = 14;

const char *const kReadClasses[] = {"taken",         "bank busy",      "tag-half hold", "data-queue credit",
                                    "replay room",   "flush hold",     "lane filling",  "reorder buffer full",
                                    "AR not ready",  "AR accepted",    "no AR offered"};
constexpr int kNumReadClasses = sizeof(kReadClasses) / sizeof(kReadClasses[0]);
constexpr int kReadBusy = 1;

const char *const kReplayClasses[] = {"ready",          "read tracker",   "write tracker",     "CLFlush tracker",
                                      "older op",       "free write trk", "next install",      "free CLFlush",
                                      "free read trk",  "in flight",      "weak write waits"};
constexpr int kNumReplayClasses = sizeof(kReplayClasses) / sizeof(kReplayClasses[0]);

const char *const kReturnClasses[] = {"line sent",        "later line, other ID ready", "later line",
                                      "output stage full", "burst picked",               "no first line",
                                      "no read held"};
constexpr int kNumReturnClasses = sizeof(kReturnClasses) / sizeof(kReturnClasses[0]);

const char *const kParkKinds[] = {"read", "ownership write", "weak write", "strong write", "flush write", "snoop"};
constexpr int kNumParkKinds = sizeof(kParkKinds) / sizeof(kParkKinds[0]);
constexpr int kNumWaits = 9;

const char *const kMissParts[] = {"AR queue and walk", "lane queue",      "S0",
                                  "pipeline passes",   "parked, read trk", "parked, write trk",
                                  "parked, line",      "parked, install", "parked, other",
                                  "alloc to D2H Req",  "host",            "GO/data to install",
                                  "install to retire"};
constexpr int kNumMissParts = sizeof(kMissParts) / sizeof(kMissParts[0]);

long long get(const char *name, int index) {
  auto it = totals.find(name);
  if (it == totals.end() || index >= static_cast<int>(it->second.size())) return 0;
  return it->second[index];
}

double ratio(long long part, long long whole) { return whole ? static_cast<double>(part) / whole : 0.0; }

}  // namespace

extern "C" svBit iny_perf_window() {
  if (!watched) return 0;
  const uint64_t cycle = watched->cycle();
  return cycle >= watched->host.window_start && cycle < watched->host.window_end;
}

extern "C" void iny_perf_put(const char *name, int index, long long value) {
  std::vector<long long> &row = totals[name];
  if (index >= static_cast<int>(row.size())) row.resize(index + 1, 0);
  row[index] = value;
}

void perf_watch(const Bench *bench) {
  watched = bench;
  totals.clear();
}

void perf_report(FILE *out) {
  const long long cycles = get("s0_cycles", 0);
  if (!cycles || !get("rt_cycles", 0)) {
    fprintf(out, "perf: the measurement window did not close, no trace\n");
    return;
  }

  // TRACKERS
  const long long rt_cycles = get("rt_cycles", 0);
  fprintf(out,
          "perf window: %lld cycles; read trackers busy mean %.1f max %lld of %d; write trackers busy mean %.1f "
          "max %lld of %d, bound to a CQID mean %.1f\n",
          cycles, ratio(get("rt_busy_sum", 0), rt_cycles), get("rt_busy_max", 0), kReadTrackers,
          ratio(get("wt_busy_sum", 0), rt_cycles), get("wt_busy_max", 0), kWriteTrackers,
          ratio(get("wt_bound_sum", 0), rt_cycles));

  const long long misses = get("miss_count", 0);
  double total = 0;
  fprintf(out, "perf read miss, mean cycles over %lld retired in the window:", misses);
  for (int p = 0; p < kNumMissParts; ++p) {
    const double mean = ratio(get("miss_part", p), misses);
    total += mean;
    fprintf(out, "%s %s %.1f", p ? "," : "", kMissParts[p], mean);
  }
  fprintf(out, ", total %.1f\n", total);

  // REORDER BUFFERS
  fprintf(out, "perf reorder buffer:");
  for (int p = 0; p < kPorts; ++p)
    fprintf(out, "%s port %d mean %.1f max %lld full %.1f%%", p ? ";" : "", p, ratio(get("rob_sum", p), cycles),
            get("rob_max", p), 100.0 * ratio(get("rob_full", p), cycles));
  fprintf(out, " (of 128 lines)\n");
  fprintf(out, "perf reorder slot life:");
  for (int p = 0; p < kPorts; ++p) {
    const long long lines = get("lines_returned", p);
    fprintf(out, "%s port %d %.3f lines a cycle, %.1f cycles per line of which %.1f filled and waiting for R",
            p ? ";" : "", p, ratio(lines, cycles), ratio(get("rob_sum", p), lines),
            ratio(get("rob_filled_sum", p), lines));
  }
  fprintf(out, "\n");

  fprintf(out, "perf R side, %% of cycles       port 0  port 1  port 2  port 3     all\n");
  for (int c = 0; c < kNumReturnClasses; ++c) {
    long long all = 0;
    for (int p = 0; p < kPorts; ++p) all += get("return_class", p * kNumReturnClasses + c);
    fprintf(out, "perf R    %-20s", kReturnClasses[c]);
    for (int p = 0; p < kPorts; ++p)
      fprintf(out, " %7.1f", 100.0 * ratio(get("return_class", p * kNumReturnClasses + c), cycles));
    fprintf(out, " %7.1f\n", 100.0 * ratio(all, cycles * kPorts));
  }

  // S0 SLOTS
  fprintf(out, "perf S0 slots, %% of cycles     bank 0  bank 1  bank 2  bank 3     all\n");
  for (int s = 0; s < kNumSlots; ++s) {
    long long all = 0;
    for (int b = 0; b < kBanks; ++b) all += get("s0_slot", b * kNumSlots + s);
    if (!all && s != kSlotIdle) continue;
    fprintf(out, "perf S0   %-20s", kSlots[s]);
    for (int b = 0; b < kBanks; ++b) fprintf(out, " %7.1f", 100.0 * ratio(get("s0_slot", b * kNumSlots + s), cycles));
    fprintf(out, " %7.1f\n", 100.0 * ratio(all, cycles * kBanks));
  }

  // REPLAY ENTRIES
  fprintf(out, "perf replay entries, mean held bank 0  bank 1  bank 2  bank 3     all\n");
  for (int c = 0; c < kNumReplayClasses; ++c) {
    long long all = 0;
    for (int b = 0; b < kBanks; ++b) all += get("replay_class", b * kNumReplayClasses + c);
    if (!all) continue;
    fprintf(out, "perf replay %-18s", kReplayClasses[c]);
    for (int b = 0; b < kBanks; ++b)
      fprintf(out, " %7.2f", ratio(get("replay_class", b * kNumReplayClasses + c), cycles));
    fprintf(out, " %7.2f\n", ratio(all, cycles));
  }
  fprintf(out, "perf replay %-18s", "max held");
  for (int b = 0; b < kBanks; ++b) fprintf(out, " %7lld", get("replay_max", b));
  fprintf(out, "\n");

  // PARKS
  for (int k = 0; k < kNumParkKinds; ++k) {
    bool any = false;
    for (int w = 0; w < kNumWaits; ++w) {
      long long count = 0, at_once = 0;
      for (int b = 0; b < kBanks; ++b) {
        count += get("park_count", (b * kNumParkKinds + k) * kNumWaits + w);
        at_once += get("park_at_once", (b * kNumParkKinds + k) * kNumWaits + w);
      }
      if (!count) continue;
      if (!any) fprintf(out, "perf parks of a %s per 100 cycles, all banks:", kParkKinds[k]);
      fprintf(out, "%s %s %.2f (%.2f woken at once)", any ? "," : "", kReplayClasses[w], 100.0 * ratio(count, cycles),
              100.0 * ratio(at_once, cycles));
      any = true;
    }
    if (any) fprintf(out, "\n");
  }

  // READ SIDE OF THE PORTS
  fprintf(out, "perf port reads, %% of cycles   port 0  port 1  port 2  port 3     all\n");
  for (int c = 0; c < kNumReadClasses; ++c) {
    long long all = 0;
    for (int p = 0; p < kPorts; ++p) all += get("read_class", p * kNumReadClasses + c);
    if (!all) continue;
    fprintf(out, "perf reads %-19s", kReadClasses[c]);
    for (int p = 0; p < kPorts; ++p)
      fprintf(out, " %7.1f", 100.0 * ratio(get("read_class", p * kNumReadClasses + c), cycles));
    fprintf(out, " %7.1f\n", 100.0 * ratio(all, cycles * kPorts));
    if (c != kReadBusy) continue;
    for (int s = 0; s < kNumSlots; ++s) {
      long long busy = 0;
      for (int p = 0; p < kPorts; ++p) busy += get("read_busy", p * kNumSlots + s);
      if (!busy) continue;
      fprintf(out, "perf reads   busy, %-12s", kSlots[s]);
      for (int p = 0; p < kPorts; ++p)
        fprintf(out, " %7.1f", 100.0 * ratio(get("read_busy", p * kNumSlots + s), cycles));
      fprintf(out, " %7.1f\n", 100.0 * ratio(busy, cycles * kPorts));
    }
  }
  fprintf(out, "perf reads %-19s", "walker at full lane");
  long long blocked = 0;
  for (int p = 0; p < kPorts; ++p) {
    blocked += get("walk_blocked", p);
    fprintf(out, " %7.1f", 100.0 * ratio(get("walk_blocked", p), cycles));
  }
  fprintf(out, " %7.1f\n", 100.0 * ratio(blocked, cycles * kPorts));
}
