#include "iny_scenario.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <memory>
#include <unordered_map>

#include "iny_dir_axi.h"
#include "iny_dir_common.h"
#include "iny_dir_error.h"
#include "iny_dir_error_orphan.h"
#include "iny_dir_error_illegal.h"
#include "iny_dir_error_timeout.h"
#include "iny_dir_events.h"
#include "iny_dir_lanes.h"
#include "iny_dir_maint.h"
#include "iny_dir_maint_link.h"
#include "iny_dir_order.h"
#include "iny_dir_perf.h"
#include "iny_dir_read.h"
#include "iny_dir_rules.h"
#include "iny_dir_snoop.h"
#include "iny_dir_tag.h"
#include "iny_dir_write.h"
#include "iny_dir_write_tracker.h"
#include "iny_dir_write_window.h"
#include "iny_perf.h"
#include "iny_traffic.h"

namespace {

// ADDRESS PLAN
// Line bits 20 and up stay out of the bank hash, so lines 1 << 20 apart share a bank and a set.
constexpr uint64_t kSetStride = 1ull << 20;

constexpr double kPullGoPairsAtOne = 500.0;  // same-cycle WritePull and GO pairs needed with --host-go-with-pull 1

uint64_t region(int port, int index) { return (static_cast<uint64_t>(index) * 8 + port + 1) << 24; }

struct Context {
  const SimOptions &options;
  Rng rng;
  uint64_t cycles;
  int ports;
  double snoop_rate;
  bool drain_snoops = false;
  double bw_target = 0.0;        // share of line rate, zero when the scenario has none
  bool bw_both = false;          // mixed measures D2H too
};

struct Scenario {
  const char *name;
  const char *what;
  uint64_t cycles;
  double snoop_rate;
  std::function<void(Context &, CsrSettings &)> configure;
  std::function<void(Context &, Bench &)> setup;
  std::function<bool(Context &, Bench &)> body;
};

void host_latency(Context &ctx, Bench &b) {
  b.host.knobs.lat_ns = ctx.options.host_lat_ns;
  b.host.knobs.wr_lat_ns = ctx.options.host_wr_lat_ns;
  b.host.knobs.go_with_pull = ctx.options.host_go_with_pull;
}

// Ready stalls on every channel, and with credits set, small D2H buffers that return credits late.
void host_throttle(Context &ctx, Bench &b, double level, bool credits = true) {
  HostKnobs &k = b.host.knobs;
  if (credits) {
    k.req_depth = level > 0.5 ? static_cast<int>(ctx.rng.range(1, 4)) : 12;
    k.rsp_depth = level > 0.5 ? 2 : 8;
    k.data_depth = level > 0.5 ? 2 : 8;
    k.credit_delay_max = static_cast<int>(40 * level);
  }
  k.req_ready = k.rsp_ready = k.data_ready = 1.0 - 0.4 * level;
  k.h2d_req_stall = k.h2d_rsp_stall = k.h2d_data_stall = 0.3 * level;
}

void engine_backpressure(Bench &b, double level) {
  for (auto &engine : b.engines) {
    engine->knobs.r_ready = 1.0 - 0.5 * level;
    engine->knobs.b_ready = 1.0 - 0.5 * level;
    engine->knobs.ar_gap = engine->knobs.aw_gap = engine->knobs.w_gap = 0.2 * level;
  }
}

void attach(Context &ctx, Bench &b, const TrafficKnobs &knobs,
            const std::function<LinePicker(int port)> &picker) {
  for (int p = 0; p < ctx.ports; ++p) {
    // the last port runs on a single ID
    TrafficKnobs port_knobs = knobs;
    if (p == kPorts - 1) port_knobs.ids = 1;
    auto traffic = std::make_shared<RandomTraffic>(port_knobs, picker(p));
    b.engines[p]->refill = [traffic](AxiEngine &engine, uint64_t cycle) { (*traffic)(engine, cycle); };
  }
}

LinePicker pool_picker(std::vector<uint64_t> lines) {
  auto pool = std::make_shared<std::vector<uint64_t>>(std::move(lines));
  return [pool](Rng &rng, bool) { return (*pool)[rng.below(pool->size())]; };
}

// Hot lines that stay cached mixed with fresh lines that miss.
LinePicker hot_fresh_picker(uint64_t hot_base, uint64_t hot_lines, uint64_t fresh_base,
                            double fresh) {
  auto next = std::make_shared<uint64_t>(fresh_base);
  return [=](Rng &rng, bool) {
    if (rng.chance(fresh)) return (*next)++;
    return hot_base + rng.below(hot_lines);
  };
}

// STANDARD BODY
bool run_traffic(Context &ctx, Bench &b) {
  const uint64_t start = b.cycle();
  b.host.window_start = start + std::max<uint64_t>(2000, ctx.cycles / 3);
  b.host.window_end = start + ctx.cycles;
  b.run(ctx.cycles);
  return !b.fatal();
}

// SCENARIOS
void setup_stream(Context &ctx, Bench &b) {
  if (ctx.options.host_lat_ns < 0) b.host.knobs.lat_ns = 600.0;
  b.host.knobs.req_depth = 64;
  b.host.knobs.rsp_depth = 32;
  b.host.knobs.data_depth = 32;
  b.host.knobs.go_i = 0.0;
  b.host.knobs.go_s = 0.0;
  for (int p = 0; p < ctx.ports; ++p) {
    AxiEngine &engine = *b.engines[p];
    engine.knobs.max_reads = 16;
    auto next = std::make_shared<uint64_t>(region(p, 0));
    auto id = std::make_shared<int>(0);
    engine.refill = [next, id](AxiEngine &e, uint64_t) {
      if (e.queued() >= 4) return;
      e.push(line_burst(e.rng(), false, *next, 16, static_cast<uint8_t>(*id), 0));
      *next += 16;
      *id = (*id + 1) % kAxiIds;
    };
  }
  ctx.bw_target = 0.92;
}

void setup_rd_hit_miss(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.1;
  k.cls[0] = 1.0;
  k.cls[1] = k.cls[2] = k.cls[3] = 0.0;
  engine_backpressure(b, 0.5);
  host_throttle(ctx, b, 0.2);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 512, region(p, 1), 0.5); });
}

void setup_rw_one_line(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.max_beats = 2;
  k.lock = 0.05;
  engine_backpressure(b, 0.6);
  host_throttle(ctx, b, 0.8);
  b.host.knobs.go_err = 0.02;
  b.host.knobs.wr_err = 0.02;
  const uint64_t line = region(0, 5);
  attach(ctx, b, k, [line](int) { return pool_picker({line, line, line, line + 1}); });
}

void setup_rw_one_set(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.max_beats = 4;
  engine_backpressure(b, 0.5);
  host_throttle(ctx, b, 0.5);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; ++i) lines.push_back(region(0, 6) + i * kSetStride);
  attach(ctx, b, k, [lines](int) { return pool_picker(lines); });
}

void configure_rw_many_sets(Context &ctx, CsrSettings &csr) {
  csr.alloc_en = !ctx.rng.chance(0.25);
  csr.rd_shared = ctx.rng.chance(0.3);
  csr.clean_policy = static_cast<int>(ctx.rng.below(4));
  csr.weak_write_cap = static_cast<int>(ctx.rng.range(1, 64));
  csr.snoop_data_bound = static_cast<uint32_t>(ctx.rng.below(8));
}

void setup_rw_many_sets(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.max_beats = 16;
  engine_backpressure(b, 0.4);
  host_throttle(ctx, b, 0.4);
  b.host.knobs.go_err = 0.01;
  b.host.knobs.wr_err = 0.01;
  attach(ctx, b, k, [](int p) {
    auto fresh = std::make_shared<uint64_t>(region(p, 1));
    return LinePicker([p, fresh](Rng &rng, bool) -> uint64_t {
      const double u = rng.unit();
      if (u < 0.5) return region(0, 2) + rng.below(4096);      // shared by the ports
      if (u < 0.8) return region(p, 3) + rng.below(32768);     // larger than the cache
      return (*fresh)++;
    });
  });
}

void setup_own_write(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.5;
  k.cls[0] = 1.0;
  k.cls[1] = k.cls[2] = k.cls[3] = 0.0;
  k.partial = 0.5;
  b.host.knobs.go_s = 0.5;  // S copies to upgrade
  engine_backpressure(b, 0.3);
  host_throttle(ctx, b, 0.3);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 1024, region(p, 1), 0.3); });
}

void setup_strong_write(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.6;
  k.cls[0] = 0.1;
  k.cls[1] = 0.0;
  k.cls[2] = 0.9;
  k.cls[3] = 0.0;
  k.partial = 0.5;
  b.host.knobs.wrinv_split = 0.5;
  engine_backpressure(b, 0.3);
  host_throttle(ctx, b, 0.3);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 512, region(p, 1), 0.3); });
}

void setup_go_i_err(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.3;
  k.cls[0] = 0.7;
  k.cls[1] = 0.1;
  k.cls[2] = 0.2;
  k.cls[3] = 0.0;
  b.host.knobs.go_i = 0.3;
  b.host.knobs.go_err = 0.2;
  b.host.knobs.wr_err = 0.1;
  b.host.knobs.poison = 0.05;
  engine_backpressure(b, 0.2);
  host_throttle(ctx, b, 0.2);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 256, region(p, 1), 0.5); });
}

void setup_snoop_cached(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.3;
  k.cls[0] = 0.8;
  k.cls[1] = 0.1;
  k.cls[2] = 0.1;
  k.cls[3] = 0.0;
  engine_backpressure(b, 0.2);
  host_throttle(ctx, b, 0.2, false);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 2048, region(p, 1), 0.2); });
  ctx.drain_snoops = true;
}

void setup_snoop_fill(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.2;
  k.cls[0] = 1.0;
  k.cls[1] = k.cls[2] = k.cls[3] = 0.0;
  b.host.knobs.aim_fill = 0.8;
  b.host.knobs.data_jitter = 60;
  engine_backpressure(b, 0.2);
  host_throttle(ctx, b, 0.2, false);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 512, region(p, 1), 0.7); });
}

void setup_go_snoop_r3(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.25;
  k.cls[0] = 1.0;
  k.cls[1] = k.cls[2] = k.cls[3] = 0.0;
  HostKnobs &h = b.host.knobs;
  h.go_snoop = 1.0;
  h.go_i = 0.2;
  h.go_s = 0.2;
  h.go_m = 0.5;
  h.go_err = 0.15;
  h.data_jitter = 40;
  h.rsp_two_lanes = 1.0;
  h.h2d_rsp_stall = 0.35;
  h.h2d_req_stall = 0.0;
  h.snoop_queue_max = 64;
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 256, region(p, 1), 0.7); });
}

void setup_hit_burst(Context &, Bench &b) {
  b.host.knobs.go_i = 0.0;
  b.host.knobs.go_s = 0.0;
}

bool body_hit_burst(Context &ctx, Bench &b) {
  AxiEngine &engine = *b.engines[0];
  const uint64_t base = region(0, 0);
  for (int page = 0; page < 4; ++page)
    engine.push(line_burst(engine.rng(), false, base + page * 64, 64, static_cast<uint8_t>(page), 0));
  if (!b.run_until([&] { return engine.idle(); }, 100000, "the warm-up reads")) return false;

  const uint64_t r_before = engine.stats.r;
  const int bursts = static_cast<int>(std::max<uint64_t>(8, ctx.cycles / 256));
  for (int n = 0; n < bursts; ++n)
    engine.push(line_burst(engine.rng(), false, base + (n % 4) * 64, 64, static_cast<uint8_t>(n % kAxiIds), 0));
  engine.knobs.max_reads = 64;
  uint64_t first = 0, last = 0, seen = r_before;
  if (!b.run_until(
          [&] {
            if (engine.stats.r != seen) {
              if (!first) first = b.cycle();
              last = b.cycle();
              seen = engine.stats.r;
            }
            return engine.idle();
          },
          40000ull + bursts * 200ull, "the hit bursts"))
    return false;
  const uint64_t beats = engine.stats.r - r_before;
  const double rate = last > first ? static_cast<double>(beats) / (last - first + 1) : 0.0;
  printf("hit burst: %llu lines on port 0 in %llu cycles, %.3f lines per cycle (%.2f GB/s)\n",
         static_cast<unsigned long long>(beats), static_cast<unsigned long long>(last - first + 1),
         rate, rate * kLineRateGBs);
  bool ok = true;
  const uint32_t hits = b.read_csr(0x0C4, &ok);
  const uint32_t lookups = b.read_csr(0x0C0, &ok);
  printf("hit burst: PERF_HITS %u of PERF_LOOKUPS %u\n", hits, lookups);
  return ok && !b.fatal();
}

// MIXED LOAD
// Every line operation takes a fresh line, so it misses and allocates. After a warm-up of more allocations than
// the cache has lines, every allocation evicts, and the victims carry the mix of the allocations before them.
constexpr double kMixedReads = 0.6;          // of the allocations, the rest ownership writes
constexpr double kMixedSnoopRate = 0.1;      // of the cycles
constexpr int kMixedBurstLines = 2;
constexpr uint64_t kCacheLines = 16384;
constexpr uint64_t kMixedWarmup = kCacheLines + kCacheLines / 2;
constexpr size_t kMixedRecentLines = 1024;   // snoops pick among the latest read lines given out

// tolerances of the measured mix, in points of share
constexpr double kMissTolerance = 1.0;
constexpr double kReadTolerance = 2.0;
constexpr double kDirtyTolerance = 3.0;
constexpr double kSnoopTolerance = 1.0;
constexpr double kVictimLeast = 90.0;        // allocations that evict, SnpInv frees the rest

void setup_mixed(Context &ctx, Bench &b) {
  HostKnobs &h = b.host.knobs;
  // A snoop of an M line would take it before its eviction, so snoops aim at lines that reads brought in.
  h.recent_any_request = false;
  h.recent_own = false;
  h.recent_latest = kMixedRecentLines;
  h.data_jitter = 8;
  h.req_depth = 64;
  h.rsp_depth = 32;
  h.data_depth = 32;
  h.go_i = 0.0;
  h.go_s = 0.1;
  h.go_m = 0.0;
  h.go_err = ctx.options.measure_bw ? 0.0 : 0.002;
  for (int p = 0; p < ctx.ports; ++p) {
    AxiEngine &engine = *b.engines[p];
    engine.knobs.max_reads = 64;  // the reorder buffer holds 128 lines
    engine.knobs.max_writes = 32;
    struct State {
      uint64_t fresh;
      bool write = false;
      bool drawn = false;
    };
    auto s = std::make_shared<State>();
    s->fresh = region(p, 0);

    // The kind of the next burst is drawn first and waits for room of its own kind, so the accepted mix keeps
    // to the draw whichever channel the block takes more slowly.
    engine.refill = [s](AxiEngine &e, uint64_t) {
      Rng &rng = e.rng();
      if (!s->drawn) {
        s->write = !rng.chance(kMixedReads);
        s->drawn = true;
      }
      if ((s->write ? e.writes_queued() : e.reads_queued()) >= 4) return;
      const uint8_t id = static_cast<uint8_t>(rng.below(kAxiIds));
      AxiBurst burst = line_burst(rng, s->write, s->fresh, kMixedBurstLines, id, 0);

      // partial ownership writes, so that each of them is a RdOwn with H2D Data
      for (WriteBeat &beat : burst.beats) beat.strb = (rng.next() | 1) & ~(1ull << (1 + rng.below(63)));
      e.push(burst);
      s->fresh += kMixedBurstLines;
      s->drawn = false;
    };
  }
  ctx.bw_target = 0.80;
  ctx.bw_both = true;
}

struct PerfCounts {
  uint32_t hits = 0, misses = 0, evictions = 0;
};

bool read_perf(Bench &b, PerfCounts *out) {
  bool ok = true;
  out->hits = b.read_csr(INY_REG_PERF_HITS, &ok);
  if (ok) out->misses = b.read_csr(INY_REG_PERF_MISSES, &ok);
  if (ok) out->evictions = b.read_csr(INY_REG_PERF_EVICTIONS, &ok);
  return ok;
}

double share(uint64_t part, uint64_t whole) { return whole ? 100.0 * part / whole : 0.0; }

// The window's mix against the definition, failing the run when a share is off by more than its tolerance.
void check_mix(Bench &b, const PerfCounts &before, const PerfCounts &after) {
  namespace op = iny::d2h_req;
  const HostStats &s = b.host.stats;
  const uint64_t window = b.host.window_end - b.host.window_start;
  const uint64_t misses = static_cast<uint32_t>(after.misses - before.misses);
  const uint64_t lookups = misses + static_cast<uint32_t>(after.hits - before.hits);
  const uint64_t evictions = static_cast<uint32_t>(after.evictions - before.evictions);
  const uint64_t reads = s.window_req_ops[op::RdAny] + s.window_req_ops[op::RdShared];
  const uint64_t writes = s.window_req_ops[op::RdOwn] + s.window_req_ops[op::RdOwnNoData];
  const uint64_t partial = s.window_req_ops[op::RdOwn];
  const uint64_t allocations = reads + writes;
  const uint64_t dirty = s.window_req_ops[op::DirtyEvict];
  uint64_t other = 0;
  for (uint64_t count : s.window_req_ops) other += count;
  other -= allocations + dirty;

  const double miss_share = share(misses, lookups);
  const double read_share = share(reads, allocations);
  const double victim_share = share(evictions, allocations);
  const double dirty_share = share(dirty, allocations);
  const double snoop_share = share(s.window_snoops, window);
  printf("mix: %llu line operations looked up, %.1f%% missed; %llu allocations, %.1f%% reads and %.1f%% ownership "
         "writes (%llu partial); %.1f%% evicted a line, %.1f%% of the victims M, %.1f%% of the allocations "
         "evicted an M line; snoops in %.1f%% of the cycles; %llu other D2H requests\n",
         static_cast<unsigned long long>(lookups), miss_share, static_cast<unsigned long long>(allocations),
         read_share, share(writes, allocations), static_cast<unsigned long long>(partial), victim_share,
         share(dirty, evictions), dirty_share, snoop_share, static_cast<unsigned long long>(other));

  struct Bound {
    const char *what;
    double seen, least, most;
  };
  const Bound bounds[] = {
      {"misses of the lookups", miss_share, 100.0 - kMissTolerance, 100.0},
      {"reads of the allocations", read_share, 100.0 * kMixedReads - kReadTolerance,
       100.0 * kMixedReads + kReadTolerance},
      {"allocations that evicted an M line", dirty_share, 100.0 * (1.0 - kMixedReads) - kDirtyTolerance,
       100.0 * (1.0 - kMixedReads) + kDirtyTolerance},
      {"allocations that evicted a line", victim_share, kVictimLeast, 100.0},
      {"cycles with a snoop", snoop_share, 100.0 * kMixedSnoopRate - kSnoopTolerance,
       100.0 * kMixedSnoopRate + kSnoopTolerance},
  };
  bool ok = allocations > 0 && other == 0 && partial == writes;
  for (const Bound &bound : bounds) ok = ok && bound.seen >= bound.least && bound.seen <= bound.most;
  printf("mix: %s against the definition (misses at least %.0f%%, reads %.0f%% and M victims %.0f%% of the "
         "allocations within %.0f and %.0f points, victims at least %.0f%% of the allocations, snoops %.0f%% "
         "within %.0f point)\n",
         ok ? "PASS" : "FAIL", 100.0 - kMissTolerance, 100.0 * kMixedReads, 100.0 * (1.0 - kMixedReads),
         kReadTolerance, kDirtyTolerance, kVictimLeast, 100.0 * kMixedSnoopRate, kSnoopTolerance);
  if (allocations == 0) errors().fail(b.cycle(), "mix", "no allocation in the window");
  if (other) errors().fail(b.cycle(), "mix", "%llu D2H requests outside the mix", static_cast<unsigned long long>(other));
  if (partial != writes)
    errors().fail(b.cycle(), "mix", "%llu of %llu ownership writes were full lines",
                  static_cast<unsigned long long>(writes - partial), static_cast<unsigned long long>(writes));
  for (const Bound &bound : bounds)
    if (bound.seen < bound.least || bound.seen > bound.most)
      errors().fail(b.cycle(), "mix", "%s %.1f%%, outside %.1f%% to %.1f%%", bound.what, bound.seen, bound.least,
                    bound.most);
}

bool body_mixed(Context &ctx, Bench &b) {
  HostModel &h = b.host;
  h.window_start = h.window_end = ~0ull;
  if (!b.run_until([&] { return h.stats.reads >= kMixedWarmup; }, 4 * kMixedWarmup, "the warm-up allocations"))
    return false;
  printf("mix: warm-up of %llu allocations ended at cycle %llu\n", static_cast<unsigned long long>(h.stats.reads),
         static_cast<unsigned long long>(b.cycle()));

  PerfCounts before, after;
  if (!read_perf(b, &before)) return false;
  h.window_start = b.cycle();
  h.window_end = h.window_start + ctx.cycles;
  b.run(ctx.cycles);
  if (!read_perf(b, &after)) return false;
  check_mix(b, before, after);
  return !b.fatal();
}

void configure_race(Context &ctx, CsrSettings &csr) { csr.clean_policy = static_cast<int>(ctx.rng.below(3)); }

void setup_evict_snoop_race(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.write = 0.6;
  k.cls[0] = 0.9;
  k.cls[1] = 0.05;
  k.cls[2] = 0.05;
  k.cls[3] = 0.0;
  k.max_beats = 4;
  HostKnobs &h = b.host.knobs;
  h.aim_evict = 0.6;
  h.overtake = 0.3;
  h.req_depth = 4;
  h.credit_delay_max = 64;  // evicts wait for D2H Req credits while snoops arrive
  h.clean_drop = 0.5;
  engine_backpressure(b, 0.2);
  std::vector<uint64_t> lines;
  for (int set = 0; set < 4; ++set)
    for (int i = 0; i < 20; ++i) lines.push_back(region(0, 7) + set + i * kSetStride);
  attach(ctx, b, k, [lines](int) { return pool_picker(lines); });
}

void configure_wo_fence(Context &, CsrSettings &csr) {
  for (int p = 0; p < kPorts; ++p) csr.ordered_mask[p] = 0x8000;
}

void setup_wo_fence(Context &ctx, Bench &b) {
  b.host.knobs.extcmp_first = 0.2;
  for (int p = 0; p < ctx.ports; ++p) {
    struct State {
      uint64_t packet, descriptor;
      int left = 0;
    };
    auto s = std::make_shared<State>();
    s->packet = region(p, 0);
    s->descriptor = region(p, 1);
    b.engines[p]->refill = [s](AxiEngine &e, uint64_t) {
      if (e.queued() >= 2) return;
      Rng &rng = e.rng();
      if (s->left == 0) {
        // descriptor on the ordered ID, then a new packet
        AxiBurst d = line_burst(rng, true, s->descriptor + rng.below(4), 1, 15, rng.chance(0.7) ? 0 : 2);
        if (rng.chance(0.5)) fill_write_data(rng, d, 1.0);
        e.push(d);
        s->left = static_cast<int>(rng.range(2, 8));
        return;
      }
      const int lines = static_cast<int>(rng.range(1, 4));
      AxiBurst w = line_burst(rng, true, s->packet, lines, static_cast<uint8_t>(rng.below(4)), 1);
      if (rng.chance(0.2)) fill_write_data(rng, w, 1.0);
      e.push(w);
      s->packet += lines;
      --s->left;
    };
  }
}

void setup_reset_traffic(Context &ctx, Bench &b) {
  TrafficKnobs k;
  k.max_beats = 8;
  engine_backpressure(b, 0.2);
  host_throttle(ctx, b, 0.2);
  attach(ctx, b, k, [](int p) { return hot_fresh_picker(region(p, 0), 512, region(p, 1), 0.4); });
}

bool body_reset_traffic(Context &ctx, Bench &b) {
  const uint64_t part = ctx.cycles / 3;
  b.run(part);

  // block reset alone, link_up held high
  b.set_reset(true);
  for (auto &engine : b.engines) engine->stats.first_ar_cycle = engine->stats.first_aw_cycle = 0;
  b.run(ctx.rng.range(2, 20));
  b.set_reset(false);
  const uint64_t released = b.cycle();
  if (!b.program(b.csr) || !b.wait_recovery_done()) return false;
  for (int p = 0; p < ctx.ports; ++p) {
    const EngineStats &s = b.engines[p]->stats;
    const uint64_t first = std::min(s.first_ar_cycle ? s.first_ar_cycle : ~0ull,
                                     s.first_aw_cycle ? s.first_aw_cycle : ~0ull);
    if (first != ~0ull && first <= b.last_recovery_seen)
      errors().fail(first, "axi", "port %d accepted a request while STATUS.RECOVERY was set", p);
    printf("reset: port %d first request accepted %llu cycles after rst_n rose\n", p,
           first == ~0ull ? 0ull : static_cast<unsigned long long>(first - released));
  }
  if (!b.retrain_link(static_cast<int>(ctx.rng.range(1, 40)))) return false;
  b.run(part);

  // link down in mid-traffic, up again at a random point of the recovery
  b.set_link(false);
  b.poll_status(ctx.rng.range(1, 600));
  b.set_link(true);
  if (!b.run_until([&] { return b.host.link_active(); }, 20000, "the block's H2D credits"))
    return false;
  b.run(part);
  return !b.fatal();
}

// Traffic on all four ports and the link, so a reset or a link-down finds work everywhere.
bool traffic_everywhere(Bench &b) {
  for (const auto &engine : b.engines)
    if (engine->reads_in_flight() + engine->writes_in_flight() == 0) return false;
  return !b.host.idle();
}

bool wait_for_traffic(Bench &b, const std::function<bool()> &extra, const char *what) {
  const uint64_t start = b.cycle();
  while (!(traffic_everywhere(b) && extra())) {
    if (b.fatal()) return false;
    if (b.cycle() > start + 4000) {
      errors().fail(b.cycle(), "scenario", "no cycle with %s in 4000 cycles", what);
      return false;
    }
    b.step();
  }
  return true;
}

bool body_reset_mid_traffic(Context &ctx, Bench &b) {
  const uint64_t part = ctx.cycles / 2;
  b.run(part);
  if (!wait_for_traffic(b, [] { return true; }, "requests in flight on every port and the link")) return false;

  // block reset alone, link_up held high through it
  b.set_reset(true);
  b.run(ctx.rng.range(1, 16));
  b.set_reset(false);
  const uint64_t released = b.cycle();
  for (auto &engine : b.engines) engine->stats.first_ar_cycle = engine->stats.first_aw_cycle = 0;
  if (!b.program(b.csr) || !b.wait_recovery_done()) return false;
  for (int p = 0; p < ctx.ports; ++p) {
    const EngineStats &s = b.engines[p]->stats;
    const uint64_t first = std::min(s.first_ar_cycle ? s.first_ar_cycle : ~0ull, s.first_aw_cycle ? s.first_aw_cycle : ~0ull);
    if (first == ~0ull || first != b.ports_open_at())
      errors().fail(b.cycle(), "scenario", "port %d took its first request at %llu, the ports opened at %llu", p,
                    first == ~0ull ? 0ull : static_cast<unsigned long long>(first),
                    static_cast<unsigned long long>(b.ports_open_at()));
  }
  printf("reset: rst_n rose at %llu, ports opened %llu cycles later\n", static_cast<unsigned long long>(released),
         static_cast<unsigned long long>(b.ports_open_at() - released));
  if (!b.retrain_link(static_cast<int>(ctx.rng.range(1, 40)))) return false;
  b.run(part);
  return !b.fatal();
}

bool body_link_down_mid_traffic(Context &ctx, Bench &b) {
  const uint64_t part = ctx.cycles / 2;
  HostModel &h = b.host;
  b.run(part);

  // snoops accepted and not yet answered
  std::unordered_map<uint32_t, uint64_t> open;
  size_t scanned = 0;
  auto snoops_in_flight = [&] {
    for (; scanned < h.events.size(); ++scanned) {
      const LinkEvent &e = h.events[scanned];
      if (e.channel == Link::H2dReq) open[e.id] = e.line;
      if (e.channel == Link::D2hRsp) open.erase(e.id);
    }
    return open.size() >= 2;
  };
  h.events.clear();
  h.record = true;
  if (!wait_for_traffic(b, snoops_in_flight, "two snoops and requests in flight on every port")) return false;
  h.record = false;
  h.events.clear();
  printf("link down: %zu snoops in flight at cycle %llu\n", open.size(), static_cast<unsigned long long>(b.cycle()));

  b.set_link(false);
  b.poll_status(ctx.rng.range(8, 600));
  b.set_link(true);
  if (!b.run_until([&] { return b.host.link_active(); }, 20000, "the block's H2D credits")) return false;
  printf("link down: recovery started %llu, ports opened %llu, link active %llu\n",
         static_cast<unsigned long long>(b.recovery_start()), static_cast<unsigned long long>(b.ports_open_at()),
         static_cast<unsigned long long>(b.active_at()));
  b.run(part);
  return !b.fatal();
}

void setup_link_down_mid_traffic(Context &ctx, Bench &b) {
  setup_reset_traffic(ctx, b);
  b.host.knobs.aim_fill = 0.5;
  b.host.knobs.data_jitter = 40;
}

// DIRECTED SCENARIOS
std::function<void(Context &, Bench &)> host(const directed::HostSetup &setup) {
  return [&setup](Context &, Bench &b) { directed::setup_host(b, setup); };
}

void configure_clean_evict(Context &, CsrSettings &csr) { csr.clean_policy = 2; }

std::function<bool(Context &, Bench &)> directed(bool (*body)(Bench &, Rng &)) {
  return [body](Context &ctx, Bench &b) { return body(b, ctx.rng); };
}

const std::vector<Scenario> &scenarios() {
  static const std::vector<Scenario> table = {
      {"stream_rd", "sequential full-line reads over a footprint larger than the cache", 60000, 0.0,
       nullptr, setup_stream, nullptr},
      {"rd_hit_miss", "reads of hot and fresh lines, all burst types", 20000, 0.0, nullptr,
       setup_rd_hit_miss, nullptr},
      {"rw_one_line", "every port on one line, every burst and write class", 20000, 0.02, nullptr,
       setup_rw_one_line, nullptr},
      {"rw_one_set", "24 lines of one set, evictions under backpressure", 20000, 0.02, nullptr,
       setup_rw_one_set, nullptr},
      {"rw_many_sets", "random mix over many sets with throttled credits", 30000, 0.02,
       configure_rw_many_sets,
       setup_rw_many_sets, nullptr},
      {"own_write", "ownership writes that hit, miss and upgrade from S", 20000, 0.0, nullptr,
       setup_own_write, nullptr},
      {"strong_write", "strong uncached writes, full and partial", 20000, 0.0, nullptr,
       setup_strong_write, nullptr},
      {"go_i_err", "GO-I and GO-Err on reads, GO_ERR_WritePull on writes", 20000, 0.0, nullptr,
       setup_go_i_err, nullptr},
      {"snoop_cached", "snoops of lines given out recently", 20000, 0.1, nullptr,
       setup_snoop_cached, nullptr},
      {"snoop_fill", "snoops of lines with a fill pending", 20000, 0.1, nullptr, setup_snoop_fill,
       nullptr},
      {"go_snoop_r3", "GO then a snoop of its line at once, H2D Rsp stalled", 20000, 0.0, nullptr,
       setup_go_snoop_r3, nullptr},
      {"reset_traffic", "block reset and link down in mid-traffic", 24000, 0.02, nullptr,
       setup_reset_traffic, body_reset_traffic},
      {"reset_mid_traffic", "block reset alone with traffic on every port and the link", 20000, 0.05, nullptr,
       setup_reset_traffic, body_reset_mid_traffic},
      {"link_down_mid_traffic", "link-down alone with snoops and requests in flight", 20000, 0.1, nullptr,
       setup_link_down_mid_traffic, body_link_down_mid_traffic},
      {"hit_burst", "4 KiB read bursts that hit, into one port", 8192, 0.0, nullptr,
       setup_hit_burst, body_hit_burst},
      {"mixed", "read and partial ownership-write misses after a warm-up, 40% dirty victims, snoops", 30000, 0.1,
       nullptr, setup_mixed, body_mixed},
      {"evict_snoop_race", "snoops meeting evicts of the same line", 30000, 0.1, configure_race,
       setup_evict_snoop_race, nullptr},
      {"wo_fence", "weak writes, then a descriptor on an ordered ID", 20000, 0.0,
       configure_wo_fence, setup_wo_fence, nullptr},
      {"replay_admission", "one bank with every read tracker busy and its replay buffer full", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_replay_admission)},
      {"tracker_retire_window", "DirtyEvict retiring while a read or SnpInv of its line is in flight", 0, 0.0,
       nullptr, host(directed::kDropHost), directed(body_tracker_retire_window)},
      {"cancel_unissued_evict", "SnpInv of an evict held by D2H Req credits at zero", 0, 0.0,
       configure_clean_evict, host(directed::kDropHost), directed(body_cancel_unissued_evict)},
      {"evict_issue_vs_snoop_cycle", "D2H Req credits returned -3 to +3 cycles around a SnpInv of the evict", 0,
       0.0, configure_clean_evict, host(directed::kDropHost), directed(body_evict_issue_vs_snoop_cycle)},
      {"go_snoop_rsp_stalled", "GO-E for a RdOwn held three cycles with SnpInv behind it", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_go_snoop_rsp_stalled)},
      {"link_down_slverr", "AXI accesses with link_up low after the sweep, then link-up", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_link_down_slverr)},
      {"rmw_snoop_latency", "snoop latency beside partial ownership writes to M lines", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_rmw_snoop_latency)},
      {"wr_cqids_held", "every write CQID held by an orphan, spare write trackers time out unbound", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_wr_cqids_held)},
      {"wr_timeout_bulk", "every write tracker times out on one tick", 0, 0.0, nullptr, host(directed::kExactHost),
       directed(body_wr_timeout_bulk)},
      {"snoop_burst_set", "fills of one set snooped at their GO, with snoops of cached lines of the set", 0, 0.0,
       nullptr, host(directed::kDropHost), directed(body_snoop_burst_set)},
      {"set_stream", "four ports at full rate on 24 lines of one set, with snoops", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_set_stream)},
      {"set_hit_stream", "reads that hit 16 lines of one set from four ports", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_set_hit_stream)},
      {"timeout_rd_any", "RdAny whose GO never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_rd_any)},
      {"timeout_rd_shared", "RdShared whose GO never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_rd_shared)},
      {"timeout_rd_own", "RdOwn whose GO never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_rd_own)},
      {"timeout_rd_own_nodata", "RdOwnNoData whose GO never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_rd_own_nodata)},
      {"timeout_strong_write", "ItoMWr whose GO_WritePull never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_strong_write)},
      {"timeout_weak_write", "WOWrInvF whose ExtCmp never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_weak_write)},
      {"timeout_clflush", "CLFlush whose GO-I never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_clflush)},
      {"timeout_cache_flushed", "CacheFlushed whose GO-I never comes", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_timeout_cache_flushed)},
      {"late_go_m", "GO-M after the timeout of a partial ownership write", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_m)},
      {"late_go_e", "GO-E after the timeout of a read", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_e)},
      {"late_go_s", "GO-S after the timeout of a read", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_s)},
      {"late_go_i", "GO-I after the timeout of a read", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_i)},
      {"late_go_err", "GO-Err after the timeout of a read", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_err)},
      {"late_go_writepull", "GO_WritePull after the timeout of an ItoMWr", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_writepull)},
      {"late_go_writepull_drop", "GO_WritePull_Drop after the timeout of a CleanEvict", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_go_writepull_drop)},
      {"late_extcmp", "ExtCmp after the timeout of a WOWrInvF", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_extcmp)},
      {"late_duplicate", "late GO-E, then a second H2D Data and GO for the retired CQID", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_late_duplicate)},
      {"orphan_count", "three orphans at once, freed one by one by late GOs", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_orphan_count)},
      {"fence_orphan", "ordered write behind an orphaned weak write", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_fence_orphan)},
      {"flush_orphan", "whole-cache flush with an orphaned tracker", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_flush_orphan)},
      {"flush_traffic", "whole-cache flush under traffic and snoops", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_flush_traffic)},
      {"clflush_states", "CLFlush of M, E, S and I lines and of lines with a fill or evict pending", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_clflush_states)},
      {"ecc_single", "single-bit ECC error injected over APB", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_ecc_single)},
      {"ecc_double_hit", "double-bit ECC error on AXI hits", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_ecc_double_hit)},
      {"ecc_double_victim", "double-bit ECC error on a dirty victim", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_ecc_double_victim)},
      {"ecc_double_snoop", "double-bit ECC error on snoop data", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_ecc_double_snoop)},
      {"poison_h2d", "poisoned H2D Data on reads and snoops", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_poison_h2d)},
      {"dirty_lost_sweep", "M lines and an unsent DirtyEvict lost by link-down recovery", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_dirty_lost_sweep)},
      {"apb_registers", "reset values, access types, strobes and unmapped addresses", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_apb_registers)},
      {"irq_event_wins", "an error event on the edge of a W1C of its IRQ_STATUS bit", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_irq_event_wins)},
      {"reset_first_access", "AXI and link accesses in the first cycle after rst_n, the sweep and activation", 0,
       0.0, nullptr, host(directed::kDropHost), directed(body_reset_first_access)},
      {"hit_under_miss_id", "hits on some IDs of a port while a miss on another ID is held", 0, 0.0, nullptr,
       host(directed::kDropHost), directed(body_hit_under_miss_id)},
      {"long_incr_write", "INCR writes of up to 256 beats across several 1 KiB boundaries, then read-back", 0, 0.0,
       nullptr, host(directed::kDropHost), directed(body_long_incr_write)},
      {"victim_beside_pending", "a miss in a set whose way 0 waits for a held fill and ways 1 to 15 are valid", 0,
       0.0, nullptr, host(directed::kDropHost), directed(body_victim_beside_pending)},
      {"link_down_twice", "two link-downs while reads and writes wait in the ports with D2H Req credits at zero", 0,
       0.0, nullptr, host(directed::kExactHost), directed(body_link_down_twice)},
      {"ecc_four_banks", "double-bit and single-bit ECC errors in all four banks, read from every port at once", 0,
       0.0, nullptr, host(directed::kExactHost), directed(body_ecc_four_banks)},
      {"write_timeout_bulk", "64 write-class requests timing out together, then their late answers", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_write_timeout_bulk)},
      {"illegal_rsp_busy", "illegal H2D Rsp opcodes and GO states for busy read and write trackers", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_illegal_rsp_busy)},
      {"rsp_lane_pairs", "two H2D Rsp messages of one write tracker on lanes 0 and 1 in one cycle", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_rsp_lane_pairs)},
      {"rsp_lane_late_pull", "the last answer of a write tracker on H2D Rsp lane 0 and a dropped pull on lane 1", 0,
       0.0, nullptr, host(directed::kExactHost), directed(body_rsp_lane_late_pull)},
      {"victim_burst", "96 dirty victims while every write CQID is bound to a held request", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_victim_burst)},
      {"cancel_unbound_evict", "SnpInv of a victim whose evict holds no CQID yet, dirty and clean", 0, 0.0,
       configure_clean_evict, host(directed::kExactHost), directed(body_cancel_unbound_evict)},
      {"rsp_unbound_cqid", "H2D Rsp and Data for write CQIDs that no request holds", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_rsp_unbound_cqid)},
      {"cqid_rebind_dup", "duplicates of an earlier use of a write CQID, free and bound again", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_cqid_rebind_dup)},
      {"link_down_unbound", "link-down with every write CQID bound and more write entries waiting", 0, 0.0, nullptr,
       host(directed::kExactHost), directed(body_link_down_unbound)},
      {"write_stall_reads", "write-class answers stopped while reads are answered, dirty victims and reads of them",
       0, 0.0, nullptr, host(directed::kExactHost), directed(body_write_stall_reads)},
      {"snoop_trackers_full", "snoops behind GOs whose data is held, more than there are snoop trackers", 0,
       0.0, nullptr, host(directed::kDropHost), directed(body_snoop_trackers_full)},
      {"illegal_drop", "a full-line strong write answered GO_WritePull_Drop ahead of GO_WritePull", 0, 0.0, nullptr,
       host(directed::kExactHost),
       directed(body_illegal_drop)},
      {"illegal_opcode", "H2D Rsp opcode 7 for a busy write tracker", 0, 0.0, nullptr, host(directed::kExactHost),
       directed(body_illegal_opcode)},
      {"illegal_busy_read", "illegal H2D Rsp for a held RdAny beside operations into every bank", 0, 0.0, nullptr,
       host(directed::kPlainHost), directed(body_illegal_busy_read)},
      {"illegal_busy_clflush", "illegal H2D Rsp for a held CLFlush beside operations into every bank", 0, 0.0,
       nullptr, host(directed::kPlainHost), directed(body_illegal_busy_clflush)},
      {"park_chain_read", "reads of a line behind writes parked on its DirtyEvict, around the replay", 0, 0.0,
       nullptr, host(directed::kPlainHost), directed(body_park_chain_read)},
      {"snoop_own_hit", "snoops and a same-set miss around an ownership-write hit, and snoop behind snoop", 0, 0.0,
       nullptr, host(directed::kPlainHost), directed(body_snoop_own_hit)},
      {"illegal_drop_kinds", "GO_WritePull_Drop ahead of the answer to a WOWrInvF, DirtyEvict, RdAny and CLFlush", 0,
       0.0, nullptr,
       host(directed::kPlainHost), directed(body_illegal_drop_kinds)},
      {"link_down_fence", "link-down with a fenced descriptor and a full read port", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_link_down_fence)},
      {"ecc_count_once", "ECC errors read among hits of other banks on one port", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_ecc_count_once)},
      {"illegal_storm", "illegal H2D Rsp every other cycle under streamed reads", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_illegal_storm)},
      {"weak_cap_wake", "weak writes at WEAK_WRITE_CAP, ExtCmp timing and orphaned cap holders", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_weak_cap_wake)},
      {"snoop_rsp_count", "one D2H Rsp per snoop: lone, back to back, tracker reuse, link-down", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_snoop_rsp_count)},
      {"read_tracker_after_hold", "bank 0 misses around an illegal message for a bank 1 read", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_read_tracker_after_hold)},
      {"go_snoop_order", "a GO alone on lane 0 one cycle after another fill's H2D Data behind busy installs, each "
       "line snooped after its window", 0, 0.0, nullptr, host(directed::kReadyHost), directed(body_go_snoop_order)},
      {"fill_same_cycle", "GO and H2D Data of a tracker in one cycle on either lane, three fills of a bank complete "
       "in one cycle, then reuse", 0, 0.0, nullptr, host(directed::kReadyHost), directed(body_fill_same_cycle)},
      {"drop_then_answer", "GO_WritePull_Drop for a DirtyEvict, WrInv, ItoMWr and RdOwn, then the legal answer", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_drop_then_answer)},
      {"drop_free_cqid", "GO_WritePull_Drop and other H2D Rsp for free, retired and out-of-range CQIDs", 0, 0.0,
       nullptr, host(directed::kCleanHost), directed(body_drop_free_cqid)},
      {"err_first_tie", "errors of one class in one cycle: two H2D Rsp lanes, read and CLFlush timeouts on one tick",
       0, 0.0, nullptr, host(directed::kCleanHost), directed(body_err_first_tie)},
      {"wr_timeout_tie", "write trackers with and without a CQID that time out on one tick", 0, 0.0, nullptr,
       host(directed::kCleanHost), directed(body_wr_timeout_tie)},
      {"four_bank_writes", "a victim, a WOWrInvF, an ItoMWr and a flush-hit DirtyEvict in four banks at once", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_four_bank_writes)},
      {"weak_cap_fence", "packets and an ordered descriptor at WEAK_WRITE_CAP 1 to 3, the cap lowered in flight", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_weak_cap_fence)},
      {"flush_idle_dirty", "whole-cache flush after idle traffic and with M lines in every bank", 0, 0.0, nullptr,
       host(directed::kCleanHost), directed(body_flush_idle_dirty)},
      {"idle_tick_writes", "long idles at TIMEOUT_TICK 64, then writes and dirty victims in every bank", 0, 0.0,
       nullptr, host(directed::kCleanHost), directed(body_idle_tick_writes)},
      {"weak_stream_reads", "reads of one bank beside weak writes streamed into it at the cap", 0, 0.0, nullptr,
       host(directed::kCleanHost), directed(body_weak_stream_reads)},
      {"held_entry_cases", "weak writes that evict, park or stride banks, ALLOC_EN changes, flushes under writes", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_held_entry_cases)},
      {"snoop_wake_burst", "32 parked snoops woken together beside a new snoop every cycle", 0, 0.0, nullptr,
       host(directed::kPlainHost), directed(body_snoop_wake_burst)},
      {"snoop_wait_turn", "woken snoops of bank 0 beside a new snoop of the bank every cycle", 0, 0.0, nullptr,
       host(directed::kPlainHost), directed(body_snoop_wait_turn)},
      {"snoop_rsp_credits", "snoops with D2H Rsp credits withheld, then ready low, then both random", 0, 0.0,
       nullptr, host(directed::kRspCreditHost), directed(body_snoop_rsp_credits)},
      {"rsp_wait_turn", "woken snoops queued at D2H Rsp beside fast ones, random ready, a link-down on a held turn", 0,
       0.0, nullptr, host(directed::kPlainHost), directed(body_rsp_wait_turn)},
      {"rd_timeout_bank", "all 64 read trackers of one bank time out on one tick", 0, 0.0, nullptr,
       host(directed::kReadyHost), directed(body_rd_timeout_bank)},
      {"rd_timeout_banks", "all 256 read trackers time out on one tick, four reads on each port and ID", 0, 0.0,
       nullptr, host(directed::kReadyHost), directed(body_rd_timeout_banks)},
      {"rd_timeout_fills", "read timeouts in two banks with fills of every bank completing among them, snooped at "
       "the end of their install windows", 0, 0.0, nullptr, host(directed::kReadyHost), directed(body_rd_timeout_fills)},
      {"rd_timeout_late_fill", "late GO-E and data for the highest of ten orphans of a bank, fills completing behind "
       "it", 0, 0.0, nullptr, host(directed::kReadyHost), directed(body_rd_timeout_late_fill)},
      {"err_first_go_err", "GO-Err and poisoned fills behind eight fills of a bank, with and without timeout installs "
       "due, against a later illegal GO", 0, 0.0, nullptr, host(directed::kReadyHost), directed(body_err_first_go_err)},
      {"rt_tick_orphan_window", "reads of a line whose read tracker is orphaned on a tick shared with others", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_rt_tick_orphan_window)},
      {"clflush_orphan_window", "reads of a line around the timeout and the GO-I of its CLFlush tracker", 0, 0.0,
       nullptr, host(directed::kCleanHost), directed(body_clflush_orphan_window)},
      {"rd_timeout_snoop_parked", "reads and writes of a line whose orphaned read tracker holds a parked snoop", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_rd_timeout_snoop_parked)},
      {"write_host_dead", "writes and reads of a line parked on a DirtyEvict that times out with every write CQID "
       "and tracker held", 0, 0.0, nullptr, host(directed::kCleanHost), directed(body_write_host_dead)},
      {"snoop_pair_data_left", "two snoops of one line, 1 to 3 cycles apart, against an issued DirtyEvict", 0, 0.0,
       nullptr, host(directed::kCleanHost), directed(body_snoop_pair_data_left)},
      {"link_down_tracker_window", "reads and snoops of lines with busy trackers, 0 to 12 cycles before link-down",
       0, 0.0, nullptr, host(directed::kCleanHost), directed(body_link_down_tracker_window)},
      {"link_down_fill_order", "link-down with H2D Data of fills in every bank in flight, then the same trackers "
       "for new lines", 0, 0.0, nullptr, host(directed::kCleanHost), directed(body_link_down_fill_order)},
      {"tracker_window_issue_evict", "snoops and AXI operations around the D2H Req of an evict, on either lane", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_issue_evict)},
      {"tracker_window_issue_write", "snoops and AXI operations around the D2H Req of a write, on either lane", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_issue_write)},
      {"tracker_window_answer_evict", "snoops and AXI operations around each answer to an evict or a CLFlush", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_answer_evict)},
      {"tracker_window_answer_strong", "snoops and AXI operations around each answer to a WrInv or an ItoMWr", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_answer_strong)},
      {"tracker_window_answer_weak", "snoops and AXI operations around each answer to a WOWrInv or a WOWrInvF", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_answer_weak)},
      {"tracker_window_reuse", "snoops and AXI operations around a write tracker retiring and taken again", 0, 0.0,
       nullptr, host(directed::kWindowHost), directed(body_tracker_window_reuse)},
      {"tracker_window_timeout_evict", "snoops and AXI operations around the timeout of an evict", 0, 0.0, nullptr,
       host(directed::kWindowHost), directed(body_tracker_window_timeout_evict)},
      {"tracker_window_timeout_mark", "fresh operations of a line after a snoop cancelled its orphaned evict, with "
       "writes still parked", 0, 0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout_mark)},
      {"tracker_window_timeout", "snoops and AXI operations around the timeout of a write, CLFlush or read", 0, 0.0,
       nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout)},
      {"tracker_window_timeout_clean_evict", "snoops and AXI operations around the timeout of a CleanEvict not issued",
       0, 0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout_clean_evict)},
      {"tracker_window_timeout_clean_nodata",
       "snoops and AXI operations around the timeout of a CleanEvictNoData not issued", 0, 0.0, nullptr,
       host(directed::kWindowHost), directed(body_tracker_window_timeout_clean_nodata)},
      {"tracker_window_timeout_wrinv", "snoops and AXI operations around the timeout of a WrInv not issued", 0, 0.0,
       nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout_wrinv)},
      {"tracker_window_timeout_itomwr", "snoops and AXI operations around the timeout of an ItoMWr not issued", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout_itomwr)},
      {"tracker_window_timeout_weak", "snoops and AXI operations around the timeout of a weak write not issued", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_timeout_weak)},
      {"tracker_window_link", "snoops and AXI operations just ahead of a link-down with a tracker held", 0, 0.0,
       nullptr, host(directed::kWindowHost), directed(body_tracker_window_link)},
      {"tracker_window_read", "snoops and AXI operations around the GO, data and install of a RdAny or RdShared", 0,
       0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_read)},
      {"tracker_window_own", "snoops and AXI operations around the GO, data and install of a RdOwn or RdOwnNoData",
       0, 0.0, nullptr, host(directed::kWindowHost), directed(body_tracker_window_own)},
      {"write_lane_range", "writes with every strobe set over the bytes outside their beats, one shape per class",
       0, 0.0, nullptr, host(directed::kPlainHost), directed(body_write_lane_range)},
      {"write_stray_strobes", "narrow and unaligned INCR, WRAP and FIXED writes with strobes outside the beats", 0,
       0.0, nullptr, host(directed::kPlainHost), directed(body_write_stray_strobes)},
      {"link_pulse_sweep", "link_up high for 1 to 15 cycles during the sweep, after reset and after link-down", 0,
       0.0, nullptr, host(directed::kPlainHost), directed(body_link_pulse_sweep)},
      {"ctrl_read_sweep", "CTRL written from 6 cycles before to 29 after the AR of a read miss", 0, 0.0, nullptr,
       host(directed::kCleanHost), directed(body_ctrl_read_sweep)},
      {"ctrl_victim_sweep", "CTRL written around a miss with a clean victim, RD_SHARED and CLEAN_VICTIM changed", 0,
       0.0, nullptr, host(directed::kCleanHost), directed(body_ctrl_victim_sweep)},
      {"dirty_lost_evict_pull", "1 to 6 DirtyEvicts pulled with d2h_data_ready low, then link-down", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_dirty_lost_evict_pull)},
      {"dirty_lost_write_pull", "strong and weak writes answered OKAY with d2h_data_ready low, some data sent, "
       "then link-down", 0, 0.0, nullptr, host(directed::kExactHost), directed(body_dirty_lost_write_pull)},
      {"perf_pulls_transfer", "PERF_PULLS with pull data held, discarded by recovery and transferred with Bogus", 0,
       0.0, nullptr, host(directed::kExactHost), directed(body_perf_pulls_transfer)},
      {"bogus_tracker_reuse", "Bogus pull data held on D2H Data while weak writes take the evict trackers", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_bogus_tracker_reuse)},
      {"bogus_reuse_traffic", "evicts, snoops and weak writes with d2h_data_ready held low 50 to 600 cycles", 30000,
       0.1, configure_race, host(directed::kPlainHost), directed(body_bogus_reuse_traffic)},
      {"weak_cap_lowered", "WEAK_WRITE_CAP of 2 to 80 written with 0 or 1 under outstanding weak writes", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_weak_cap_lowered)},
      // registers read at the first cycle an event must show
      {"status_edges", "STATUS read in N and N + 1 around a link_up fall and a rise after the sweep", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_status_edges)},
      {"sweep_end_counts", "STATUS and DIRTY_LOST read back to back across the end of the sweep with six M lines",
       0, 0.0, nullptr, host(directed::kExactHost), directed(body_sweep_end_counts)},
      {"perf_port_edge", "PERF_SNOOPS and PERF_PULLS read back to back against the transfers up to the setup edge",
       0, 0.0, nullptr, host(directed::kExactHost), directed(body_perf_port_edge)},
      {"irq_edge", "irq one cycle after IRQ_ENABLE and IRQ_STATUS writes and after each IRQ_STATUS read", 0, 0.0,
       nullptr, host(directed::kExactHost), directed(body_irq_edge)},
  };
  return table;
}

// REPORT
void report_bandwidth(const Context &ctx, const Bench &b) {
  const uint64_t window = std::min(b.host.window_end, b.cycle()) - b.host.window_start;
  if (window == 0 || b.host.window_start >= b.cycle()) {
    printf("bandwidth: no measurement window\n");
    return;
  }
  auto line = [&](const char *dir, uint64_t count) {
    const double per_cycle = static_cast<double>(count) / window;
    const double gbs = per_cycle * kLineBytes / kCycleNs;
    printf("bandwidth %s data: %.2f GB/s over cycles %llu..%llu, %.1f%% of %.1f GB/s, target %.0f%%: %s\n",
           dir, gbs, static_cast<unsigned long long>(b.host.window_start),
           static_cast<unsigned long long>(b.host.window_start + window), per_cycle * 100.0,
           kLineRateGBs, ctx.bw_target * 100.0, per_cycle >= ctx.bw_target ? "PASS" : "MISS");
  };
  line("H2D", b.host.window_h2d);
  if (!ctx.bw_both) return;

  // Little's law bounds from the answer times measured in the window
  const HostStats &s = b.host.stats;
  const uint32_t read_cqids = iny::kCqidReadEnd;
  const uint32_t write_cqids = iny::kCqidClflushBase - iny::kCqidWriteBase;
  if (s.window_reads) {
    const double trip = static_cast<double>(s.window_read_cycles) / s.window_reads;
    printf("bandwidth H2D bound: %u read trackers over a mean read round trip of %.1f cycles (%llu reads), "
           "%.1f%% of line rate\n",
           read_cqids, trip, static_cast<unsigned long long>(s.window_reads), 100.0 * read_cqids / trip);
  }
  // Every dirty victim of a fill holds a write CQID for a write round trip.
  if (s.window_write_trips && s.window_fills && s.window_dirty_victims) {
    const double trip = static_cast<double>(s.window_write_trip_cycles) / s.window_write_trips;
    const double dirty = static_cast<double>(s.window_dirty_victims) / s.window_fills;
    const double fills = write_cqids / trip / dirty;
    printf("bandwidth H2D bound, write side: %u write CQIDs over a mean write round trip of %.1f cycles (%llu writes), "
           "%.1f%% of %llu fills with a dirty victim, %.1f%% of line rate\n",
           write_cqids, trip, static_cast<unsigned long long>(s.window_write_trips), 100.0 * dirty,
           static_cast<unsigned long long>(s.window_fills),
           100.0 * fills * s.window_data_fills / s.window_fills);
  } else {
    printf("bandwidth H2D bound, write side: no dirty victim or write round trip in the window\n");
  }
  line("D2H", b.host.window_d2h);
  if (s.window_writes) {
    const double answer = static_cast<double>(s.window_write_cycles) / s.window_writes;
    const double snoop_data = static_cast<double>(s.window_snoop_data) / window;
    printf("bandwidth D2H bound: %u write CQIDs over a mean write answer of %.1f cycles (%llu writes) plus "
           "snoop data %.1f%%, %.1f%% of line rate\n",
           write_cqids, answer, static_cast<unsigned long long>(s.window_writes), 100.0 * snoop_data,
           100.0 * (write_cqids / answer + snoop_data));
  }
}

void report_coverage(const Bench &b) {
  const HostStats &s = b.host.stats;
  static const char *req[] = {"RdShared", "RdAny", "RdOwn", "RdOwnNoData", "DirtyEvict", "CleanEvict",
                              "CleanEvictNoData", "WrInv", "ItoMWr", "WOWrInv", "WOWrInvF", "CLFlush",
                              "CacheFlushed"};
  static const char *rsp[] = {"GO", "WritePull", "GO_WritePull", "GO_WritePull_Drop", "GO_ERR_WritePull",
                              "Fast_GO_WritePull", "ExtCmp"};
  static const char *go[] = {"I", "S", "E", "M", "Err"};
  static const char *snp[] = {"SnpData", "SnpInv", "SnpCur"};
  static const char *ans[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  printf("coverage D2H Req:");
  for (int i = 0; i < 13; ++i) printf(" %s %llu", req[i], static_cast<unsigned long long>(s.d2h_req_ops[i]));
  printf("\ncoverage H2D Rsp:");
  for (int i = 0; i < 7; ++i) printf(" %s %llu", rsp[i], static_cast<unsigned long long>(s.h2d_rsp_ops[i]));
  printf(", GO states");
  for (int i = 0; i < 5; ++i) printf(" %s %llu", go[i], static_cast<unsigned long long>(s.go_states[i]));
  printf("\ncoverage snoops:");
  for (int o = 0; o < 3; ++o)
    for (int a = 0; a < 6; ++a)
      if (s.snoop_answers[o][a])
        printf(" %s/%s %llu", snp[o], ans[a], static_cast<unsigned long long>(s.snoop_answers[o][a]));
  printf(", Bogus data %llu, snoops sent right behind an evict pull %llu\n", static_cast<unsigned long long>(s.bogus),
         static_cast<unsigned long long>(s.overtakes));
}

// A run that queues the GO of split WrInv answers behind their WritePull must put the two in one cycle often
// enough to have checked the lane order.
void report_pull_go_pairs(const Bench &b) {
  const double chance = b.host.knobs.go_with_pull;
  if (chance <= 0) return;
  const uint64_t pairs = b.host.stats.pull_go_pairs;
  const uint64_t least = static_cast<uint64_t>(kPullGoPairsAtOne * chance);
  printf("WritePull and GO of one WrInv on H2D Rsp lanes 0 and 1 in one cycle: %llu times, at least %llu needed\n",
         static_cast<unsigned long long>(pairs), static_cast<unsigned long long>(least));
  if (pairs < least)
    errors().fail(b.cycle(), "scenario", "WritePull and GO of one WrInv met in one cycle %llu times, fewer than %llu",
                  static_cast<unsigned long long>(pairs), static_cast<unsigned long long>(least));
}

// Each snoop against the bound of its class, failing the test for any over it.
void check_snoop_bounds(const Bench &b) {
  const std::vector<iny::SnoopRecord> &records = b.host.snoop_records();
  if (records.empty()) return;
  const std::vector<iny::SnoopVerdict> verdicts = b.host.judge_snoops();
  struct Tally {
    uint64_t snoops = 0, over = 0;
    uint64_t most = 0;             // counted cycles
    int64_t least_slack = INT64_MAX;
  };
  Tally fast, waiting, either;
  uint64_t lost = 0;
  for (size_t i = 0; i < records.size(); ++i) {
    const iny::SnoopRecord &r = records[i];
    const iny::SnoopVerdict &v = verdicts[i];
    if (!v.judged) {
      lost += r.lost;
      continue;
    }
    Tally &tally = v.cls == iny::SnoopClass::Fast ? fast : (v.cls == iny::SnoopClass::Waiting ? waiting : either);
    ++tally.snoops;
    const bool by_wake = v.cls == iny::SnoopClass::Waiting ||
                         (v.cls == iny::SnoopClass::Either &&
                          static_cast<int64_t>(v.wait_bound) - static_cast<int64_t>(v.wait_seen) >
                              static_cast<int64_t>(v.fast_bound) - static_cast<int64_t>(v.fast_seen));
    const uint64_t seen = by_wake ? v.wait_seen : v.fast_seen;
    const uint64_t bound = by_wake ? v.wait_bound : v.fast_bound;
    tally.most = std::max(tally.most, seen);
    tally.least_slack = std::min(tally.least_slack, static_cast<int64_t>(bound) - static_cast<int64_t>(seen));
    if (!v.over) continue;
    ++tally.over;
    errors().fail(r.first_valid, "snoop",
                  "%s class snoop of line 0x%llx (bank %u) accepted at %llu, D2H Rsp valid at %llu: %llu counted "
                  "cycles against the fast bound %llu (k %u n %u t %u u %u), %llu from the latest wake %llu "
                  "against the waiting bound %llu (w %u v %u)",
                  iny::snoop_class_name(v.cls), static_cast<unsigned long long>(r.line), r.bank,
                  static_cast<unsigned long long>(r.accept), static_cast<unsigned long long>(r.first_valid),
                  static_cast<unsigned long long>(v.fast_seen), static_cast<unsigned long long>(v.fast_bound), v.k,
                  v.n, v.t, v.u, static_cast<unsigned long long>(v.wait_seen),
                  static_cast<unsigned long long>(v.wake), static_cast<unsigned long long>(v.wait_bound), v.w,
                  v.v);
  }
  auto line = [](const char *name, const Tally &t, const char *measure) {
    if (!t.snoops) {
      printf("snoop bound, %s: no snoops\n", name);
      return;
    }
    printf("snoop bound, %s: %llu snoops, at most %llu counted cycles %s, least slack %lld, %llu over the bound\n",
           name, static_cast<unsigned long long>(t.snoops), static_cast<unsigned long long>(t.most), measure,
           static_cast<long long>(t.least_slack), static_cast<unsigned long long>(t.over));
  };
  line("fast class", fast, "from the H2D Req");
  line("waiting class", waiting, "from the latest wake");
  line("class not shown at the ports, either bound", either, "by the looser bound");
  if (lost) printf("snoop bound: %llu snoops lost to a link-down or reset, not judged\n",
                   static_cast<unsigned long long>(lost));
}

void report_snoops(const Bench &b) {
  check_snoop_bounds(b);
  const HostStats &s = b.host.stats;
  if (b.host.knobs.go_snoop > 0)
    printf("GO then snoop: GO-I %llu, GO-S %llu, GO-E %llu, GO-M %llu, GO-Err %llu; snoops held behind an "
           "earlier H2D Rsp %llu\n",
           static_cast<unsigned long long>(s.go_snoop[0]), static_cast<unsigned long long>(s.go_snoop[1]),
           static_cast<unsigned long long>(s.go_snoop[2]), static_cast<unsigned long long>(s.go_snoop[3]),
           static_cast<unsigned long long>(s.go_snoop[4]), static_cast<unsigned long long>(s.held_by_rule));
  if (s.snoop_lat_all.empty()) return;
  // D2H Rsp credits held back by the host stretch the latency, and such runs say so beside the verdict.
  const HostKnobs &k = b.host.knobs;
  const char *throttled = k.credit_delay_max > 0 || k.rsp_depth < 8 ? ", D2H credits throttled" : "";
  std::vector<uint32_t> all = s.snoop_lat_all;
  std::sort(all.begin(), all.end());
  const size_t rank = static_cast<size_t>(std::ceil(0.999 * all.size()));
  const uint32_t p999 = all[std::max<size_t>(rank, 1) - 1];
  std::vector<uint32_t> clear = s.snoop_lat_clear;
  std::sort(clear.begin(), clear.end());
  if (clear.empty()) {
    printf("snoop latency, no fill pending: none of the %zu snoops (limit 16: MISS%s)\n", all.size(), throttled);
  } else {
    const size_t clear_rank = static_cast<size_t>(std::ceil(0.999 * clear.size()));
    const uint32_t clear_max = clear.back();
    printf("snoop latency, no fill pending: %zu snoops, maximum %u cycles (limit 16: %s%s), 99.9th percentile %u "
           "cycles\n",
           clear.size(), clear_max, clear_max <= 16 ? "PASS" : "MISS", throttled,
           clear[std::max<size_t>(clear_rank, 1) - 1]);
  }
  printf("snoop latency, all snoops: %zu snoops, 99.9th percentile %u cycles (limit 64: %s%s)\n", all.size(), p999,
         p999 <= 64 ? "PASS" : "MISS", throttled);
  if (!s.snoop_lat_clear.empty()) printf("snoop latency, no fill pending: minimum %u cycles\n", s.snoop_lat_min);
}

}  // namespace

void list_scenarios(FILE *out) {
  fprintf(out, "scenarios:\n");
  for (const Scenario &s : scenarios()) fprintf(out, "  %-18s %s\n", s.name, s.what);
}

int run_scenario(const SimOptions &options, int argc, char **argv) {
  const Scenario *scenario = nullptr;
  for (const Scenario &s : scenarios())
    if (options.scenario == s.name) scenario = &s;
  if (!scenario) {
    fprintf(stderr, "iny_sim: unknown scenario %s\n", options.scenario.c_str());
    list_scenarios(stderr);
    return 2;
  }

  Context ctx{options, Rng(mix64(options.seed ^ 0xc0ffee)), options.cycles ? options.cycles : scenario->cycles,
              options.ports ? options.ports : kPorts,
              options.snoop_rate >= 0 ? options.snoop_rate : scenario->snoop_rate, false, 0.0, false};
  CsrSettings csr;
  if (scenario->configure) scenario->configure(ctx, csr);
  if (options.timeout_tick >= 0) csr.timeout_tick = static_cast<uint32_t>(options.timeout_tick);

  Bench b(options, csr, argc, argv);
  if (options.measure_bw) perf_watch(&b);
  host_latency(ctx, b);
  b.host.knobs.snoop_rate = ctx.snoop_rate;
  scenario->setup(ctx, b);

  auto phase = [&](const char *name) {
    if (options.verbose) printf("phase %s at cycle %llu\n", name, static_cast<unsigned long long>(b.cycle()));
  };
  const HostKnobs &hk = b.host.knobs;
  printf("host: D2H buffers Req %d Rsp %d Data %d, credit delay up to %d cycles, snoop rate %.3f, latency %s\n",
         hk.req_depth, hk.rsp_depth, hk.data_depth, hk.credit_delay_max, hk.snoop_rate,
         hk.lat_ns >= 0 ? "fixed" : "200 to 900 ns");
  bool ok = b.bring_up(static_cast<int>(ctx.rng.range(4, 24)));
  phase("traffic");
  for (auto &engine : b.engines) engine->stop_traffic = false;
  if (ok) ok = scenario->body ? scenario->body(ctx, b) : run_traffic(ctx, b);
  const uint64_t traffic_end = b.cycle();
  phase("drain");
  if (ok) ok = b.drain(100000);
  if (ok && ctx.drain_snoops) {
    phase("snoop drain");
    b.host.snoop_all_held();
    ok = b.run_until([&] { return b.host.idle(); }, 50000, "the snoop drain");
  }
  phase("flush");
  if (ok) ok = b.flush_cache();
  phase("final drain");
  if (ok) ok = b.drain(50000);
  phase("checks");
  if (ok) b.check_csrs(b.resets > 0 || b.link_drops > 0);
  if (ok) b.final_check();

  if (options.measure_bw && ctx.bw_target > 0) {
    report_bandwidth(ctx, b);
    perf_report(stdout);
  }
  perf_watch(nullptr);
  if (options.verbose)
    for (const auto &engine : b.engines)
      printf("port %d: ar %llu aw %llu, AR waited %llu cycles, AW waited %llu, held by the read limit %llu, "
             "by the write limit %llu\n",
             engine->port(), static_cast<unsigned long long>(engine->stats.ar),
             static_cast<unsigned long long>(engine->stats.aw),
             static_cast<unsigned long long>(engine->stats.ar_waits),
             static_cast<unsigned long long>(engine->stats.aw_waits),
             static_cast<unsigned long long>(engine->stats.read_limited),
             static_cast<unsigned long long>(engine->stats.write_limited));
  report_snoops(b);
  report_coverage(b);
  report_pull_go_pairs(b);
  b.scoreboard.report(stdout);

  const HostStats &h = b.host.stats;
  uint64_t ar = 0, aw = 0, r_err = 0, b_err = 0;
  for (const auto &engine : b.engines) {
    ar += engine->stats.ar;
    aw += engine->stats.aw;
    r_err += engine->stats.r_slverr;
    b_err += engine->stats.b_slverr;
  }
  const int sb_errors = b.scoreboard.errors();
  const bool pass = !b.failed() && ok;
  printf("iny_sim: %s scenario=%s seed=%llu cycles=%llu traffic_end=%llu ar=%llu aw=%llu "
         "r_slverr=%llu b_slverr=%llu d2h_req=%llu snoops=%llu pulls=%llu bogus=%llu "
         "harness_errors=%d scoreboard_errors=%d%s%s\n",
         pass ? "PASS" : "FAIL", scenario->name, static_cast<unsigned long long>(options.seed),
         static_cast<unsigned long long>(b.cycle()), static_cast<unsigned long long>(traffic_end),
         static_cast<unsigned long long>(ar), static_cast<unsigned long long>(aw),
         static_cast<unsigned long long>(r_err), static_cast<unsigned long long>(b_err),
         static_cast<unsigned long long>(h.reads + h.writes), static_cast<unsigned long long>(h.snoops),
         static_cast<unsigned long long>(h.pulls), static_cast<unsigned long long>(h.bogus),
         errors().count(), sb_errors, errors().count() ? " first: " : "",
         errors().count() ? errors().first().c_str() : "");
  return pass ? 0 : 1;
}
