#include "iny_tag_directed.h"

#include <algorithm>
#include <vector>

#include "iny_traffic.h"

namespace {

uint64_t r_total(Bench &b) {
  uint64_t r = 0;
  for (const auto &engine : b.engines) r += engine->stats.r;
  return r;
}

uint32_t pick_snoop_op(Rng &rng) {
  const uint64_t u = rng.below(3);
  return u == 0 ? iny::h2d_req::SnpInv : (u == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
}

}  // namespace

// SNOOP BURST INTO ONE SET
// Each round reads six lines of one set of bank 0 into the cache, then sends ten fills of other lines of that
// set, one per cycle from the four ports. The host snoops every fill at its GO, and for six cycles from the
// first GO of the round it also snoops the six cached lines, one per cycle. The cached lines have no fill
// pending, so their latency is measured against the bound of the specification.
bool body_snoop_burst_set(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  const int rounds = 40;
  const int cached = 6;
  const int fills = 10;
  const size_t clear_before = h.stats.snoop_lat_clear.size();

  for (int round = 0; round < rounds && !b.fatal(); ++round) {
    const int set = round % 48;
    const int group = 10 + round / 48;
    std::vector<uint64_t> resident;
    for (int k = 0; k < cached; ++k) {
      resident.push_back(bank_line(group, 0, set, k));
      b.engines[k % kPorts]->push(read_burst(resident.back(), static_cast<uint8_t>(k)));
    }
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the resident lines")) return false;

    h.knobs.go_snoop = 1.0;
    const uint64_t go_before = h.stats.go_snoop[0] + h.stats.go_snoop[1] + h.stats.go_snoop[2] +
                               h.stats.go_snoop[3] + h.stats.go_snoop[4];
    for (int k = 0; k < fills; ++k)
      b.engines[k % kPorts]->push(read_burst(bank_line(group, 0, set, cached + k), static_cast<uint8_t>(k)));

    int sent = 0;
    for (uint64_t wait = 0; wait < 20000 && sent < cached && !b.fatal(); ++wait) {
      const uint64_t go_now = h.stats.go_snoop[0] + h.stats.go_snoop[1] + h.stats.go_snoop[2] +
                              h.stats.go_snoop[3] + h.stats.go_snoop[4];
      if (go_now != go_before) h.snoop(resident[sent++], pick_snoop_op(rng));
      b.step();
    }
    if (sent < cached) errors().fail(b.cycle(), "directed", "round %d: no GO of the fills seen", round);
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the fills and snoops")) return false;
    h.knobs.go_snoop = 0.0;
  }

  const size_t measured = h.stats.snoop_lat_clear.size() - clear_before;
  printf("snoop burst: %zu snoops with no fill pending over %d rounds\n", measured, rounds);
  if (measured < static_cast<size_t>(rounds * cached / 2))
    errors().fail(b.cycle(), "directed", "only %zu snoops measured with no fill pending", measured);
  return !b.fatal();
}

// SAME-SET STREAMS
// Four ports keep their queues full with reads, ownership writes (some partial), weak, strong and flush writes over
// 24 lines of one set of bank 1, so most ops of the bank meet an older op of the set in S1 to S3. Snoops of
// the same lines arrive at 0.1 per cycle. The scoreboard checks every answer and every line.
bool body_set_stream(Bench &b, Rng &rng) {
  std::vector<uint64_t> lines;
  for (int k = 0; k < 24; ++k) lines.push_back(bank_line(12, 1, 21, k));
  for (int p = 0; p < kPorts; ++p) {
    b.engines[p]->refill = [lines](AxiEngine &e, uint64_t) {
      Rng &r = e.rng();
      const uint64_t line = lines[r.below(lines.size())];
      const uint8_t id = static_cast<uint8_t>(r.below(kAxiIds));
      const uint64_t kind = r.below(10);
      if (kind < 5) {
        if (e.reads_queued() < 4) e.push(read_burst(line, id));
      } else if (e.writes_queued() < 4) {
        // AWUSER write class: ownership 0, weak 1, strong 2, flush 3
        const uint8_t user = kind < 7 ? 0 : static_cast<uint8_t>(kind - 6);
        AxiBurst burst = (kind == 6) ? partial_write(r, line, id) : line_burst(r, true, line, 1, id, user);
        burst.user = user;
        e.push(burst);
      }
    };
  }
  const uint64_t window = 8000;
  for (uint64_t i = 0; i < window && !b.fatal(); ++i) {
    if (rng.chance(0.1)) b.host.snoop(lines[rng.below(lines.size())], pick_snoop_op(rng));
    b.step();
  }
  for (auto &engine : b.engines) engine->refill = nullptr;
  if (!b.run_until([&] { return all_idle(b); }, 60000, "the same-set streams")) return false;
  uint64_t ar = 0, aw = 0;
  for (const auto &engine : b.engines) {
    ar += engine->stats.ar;
    aw += engine->stats.aw;
  }
  printf("set stream: %llu reads and %llu writes to one set over %llu cycles\n",
         static_cast<unsigned long long>(ar), static_cast<unsigned long long>(aw),
         static_cast<unsigned long long>(window));
  if (ar + aw < window / 8)
    errors().fail(b.cycle(), "directed", "only %llu operations to the set in %llu cycles",
                  static_cast<unsigned long long>(ar + aw), static_cast<unsigned long long>(window));
  return !b.fatal();
}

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
