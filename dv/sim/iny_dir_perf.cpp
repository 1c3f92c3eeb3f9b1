#include "iny_dir_perf.h"

#include <cstring>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

// SNOOP LATENCY UNDER READ-MODIFY-WRITE
// Partial ownership writes hit M lines, one bank per port so every bank takes one a cycle, while snoops go
// to other cached lines. The latency of snoops with no fill pending is reported against its 16-cycle
// target as a measured figure.
bool body_rmw_snoop_latency(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  std::vector<uint64_t> snooped;
  for (int k = 0; k < 256; ++k) snooped.push_back(bank_line(8, k % 4, (k / 4) % 16, k / 64));

  // warm-up: each port owns 64 lines of its bank, and the snoop targets are read in
  for (int p = 0; p < kPorts; ++p)
    for (int k = 0; k < 64; ++k)
      b.engines[p]->push(line_burst(rng, true, bank_line(7, p, k % 16, k / 16), 1, static_cast<uint8_t>(k % 16), 0));
  for (size_t k = 0; k < snooped.size(); ++k)
    b.engines[k % 4]->push(read_burst(snooped[k], static_cast<uint8_t>(k % 16)));
  if (!b.run_until([&] { return all_idle(b); }, 60000, "the warm-up")) return false;

  uint64_t aw_before = 0;
  for (int p = 0; p < kPorts; ++p) {
    aw_before += b.engines[p]->stats.aw;
    b.engines[p]->refill = [p](AxiEngine &e, uint64_t) {
      if (e.writes_queued() >= 4) return;
      Rng &r = e.rng();
      e.push(partial_write(r, bank_line(7, p, static_cast<int>(r.below(16)), static_cast<int>(r.below(4))),
                           static_cast<uint8_t>(r.below(kAxiIds))));
    };
  }
  const uint64_t window = 6000;
  for (uint64_t i = 0; i < window && !b.fatal(); ++i) {
    if (rng.chance(0.05))
      h.snoop(snooped[rng.below(snooped.size())], rng.chance(0.5) ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
    b.step();
  }
  uint64_t aw_after = 0;
  for (auto &engine : b.engines) {
    aw_after += engine->stats.aw;
    engine->refill = nullptr;
  }
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the writes and snoops")) return false;
  printf("rmw: %.2f partial ownership writes per cycle over %llu cycles, %zu snoops with no fill pending\n",
         static_cast<double>(aw_after - aw_before) / window, static_cast<unsigned long long>(window),
         h.stats.snoop_lat_clear.size());
  if (h.stats.snoop_lat_clear.size() < 100)
    errors().fail(b.cycle(), "directed", "only %zu snoops measured with no fill pending",
                  h.stats.snoop_lat_clear.size());
  return !b.fatal();
}

namespace {

uint64_t r_total(Bench &b) {
  uint64_t r = 0;
  for (const auto &engine : b.engines) r += engine->stats.r;
  return r;
}

}  // namespace

// HIT STREAM INTO ONE SET
// Sixteen lines of one set of bank 2 are read in, then the four ports read them again and again. The set must
// return one line per cycle once the stream runs.
bool body_set_hit_stream(Bench &b, Rng &) {
  std::vector<uint64_t> lines;
  for (int k = 0; k < 16; ++k) {
    lines.push_back(bank_line(13, 2, 33, k));
    b.engines[k % kPorts]->push(read_burst(lines.back(), static_cast<uint8_t>(k)));
  }
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the warm-up reads")) return false;

  const int per_port = 600;
  for (int p = 0; p < kPorts; ++p) {
    b.engines[p]->knobs.max_reads = 64;
    for (int n = 0; n < per_port; ++n)
      b.engines[p]->push(read_burst(lines[(n * 4 + p) % lines.size()], static_cast<uint8_t>(n % kAxiIds)));
  }
  const uint64_t r_before = r_total(b);
  uint64_t first = 0, last = 0, seen = r_before;
  if (!b.run_until(
          [&] {
            const uint64_t r = r_total(b);
            if (r != seen) {
              if (!first) first = b.cycle();
              last = b.cycle();
              seen = r;
            }
            return all_idle(b);
          },
          60000, "the hit stream"))
    return false;
  const uint64_t got = r_total(b) - r_before;
  const double rate = last > first ? static_cast<double>(got) / static_cast<double>(last - first + 1) : 0.0;
  printf("set hit stream: %llu lines in %llu cycles, %.3f lines per cycle\n", static_cast<unsigned long long>(got),
         static_cast<unsigned long long>(last - first + 1), rate);
  if (got != static_cast<uint64_t>(per_port) * kPorts)
    errors().fail(b.cycle(), "directed", "%llu of %d reads returned", static_cast<unsigned long long>(got),
                  per_port * kPorts);
  if (rate < 0.95) errors().fail(b.cycle(), "directed", "one set returns %.3f lines per cycle, not one", rate);
  return !b.fatal();
}
