#include "iny_mutant_directed.h"

#include <vector>

#include "iny_traffic.h"

namespace {

// PAGES
// Each port writes its own 4 KiB pages, well away from the address ranges of the other scenarios.
constexpr uint64_t kPageBytes = 4096;
constexpr int kBoundaryShift = 10;
constexpr int kWriteClasses = 4;

uint64_t page_addr(int port, int page) {
  return (static_cast<uint64_t>(0x50 + port) << 28) + static_cast<uint64_t>(page) * kPageBytes;
}

// Beat size and first byte of a burst inside its page. The burst runs to the end of the page, or to
// 256 beats, so it crosses two or three 1 KiB boundaries.
struct Shape {
  uint8_t size;
  uint32_t start;
};

constexpr Shape kShapes[] = {
    {6, 0x000},  // 64 full beats
    {5, 0x000},  // 128 beats of 32 bytes
    {4, 0x000},  // 256 beats of 16 bytes
    {6, 0x1c5},  // unaligned first beat
    {3, 0x3f8},  // 256 beats of 8 bytes from just below the first boundary
    {6, 0x3c0},  // 49 full beats from one line below the first boundary
};
constexpr int kShapeCount = sizeof(kShapes) / sizeof(kShapes[0]);

AxiBurst long_burst(Rng &rng, bool write, uint64_t page, const Shape &shape, uint8_t id, uint8_t user,
                    double partial) {
  AxiBurst burst;
  burst.write = write;
  burst.id = id;
  burst.addr = page + shape.start;
  burst.size = shape.size;
  burst.burst = 1;
  burst.user = user;
  const uint64_t bytes = 1ull << shape.size;
  const uint64_t room = (kPageBytes - (shape.start & ~(bytes - 1))) / bytes;
  burst.len = static_cast<uint8_t>((room < 256 ? room : 256) - 1);
  if (write) fill_write_data(rng, burst, partial);
  return burst;
}

int boundaries_crossed(const AxiBurst &burst) {
  int crossed = 0;
  for (int n = 1; n <= burst.len; ++n)
    crossed += (axi_beat_addr(burst, n) >> kBoundaryShift) != (axi_beat_addr(burst, n - 1) >> kBoundaryShift);
  return crossed;
}

constexpr int kWays = 16;

AxiBurst read_line(uint64_t line, int id) {
  AxiBurst burst;
  burst.id = static_cast<uint8_t>(id % kAxiIds);
  burst.addr = line << 6;
  return burst;
}

}  // namespace

// LONG INCR WRITES
// Every port writes whole pages with INCR bursts of every beat size and write class, first to lines that
// miss, then again over the same pages with another shape, mostly as hits, and reads each page back. The
// scoreboard checks the read data and, after the flush, host memory against the reference model.
bool body_long_incr_write(Bench &b, Rng &rng) {
  b.host.knobs.go_m = 0.5;
  for (auto &engine : b.engines) {
    engine->knobs.max_writes = 8;
    engine->knobs.max_reads = 8;
  }

  int bursts = 0;
  int multiple = 0;
  int crossings = 0;
  uint64_t slverr_before = 0;
  for (const auto &engine : b.engines) slverr_before += engine->stats.b_slverr + engine->stats.r_slverr;

  // writes, two rounds over the same pages
  const int pages = kWriteClasses * kShapeCount;
  for (int round = 0; round < 2; ++round) {
    for (int p = 0; p < kPorts; ++p) {
      for (int page = 0; page < pages; ++page) {
        const Shape &shape = kShapes[(page + round * 2) % kShapeCount];
        const uint8_t user = static_cast<uint8_t>(page / kShapeCount);
        AxiBurst burst = long_burst(rng, true, page_addr(p, page), shape, static_cast<uint8_t>(rng.below(kAxiIds)),
                                    user, round == 0 ? 0.0 : 0.5);
        const int crossed = boundaries_crossed(burst);
        crossings += crossed;
        multiple += crossed >= 2;
        ++bursts;
        b.engines[p]->push(burst);
      }
    }
    if (!b.run_until([&] { return all_idle(b); }, 400000, "the long writes")) return false;
  }

  // read-back, full beats and then the narrow shapes
  for (int p = 0; p < kPorts; ++p) {
    for (int page = 0; page < pages; ++page) {
      b.engines[p]->push(long_burst(rng, false, page_addr(p, page), kShapes[0], static_cast<uint8_t>(page % kAxiIds),
                                    0, 0.0));
      b.engines[p]->push(long_burst(rng, false, page_addr(p, page), kShapes[page % kShapeCount],
                                    static_cast<uint8_t>(rng.below(kAxiIds)), 0, 0.0));
    }
  }
  if (!b.run_until([&] { return all_idle(b); }, 400000, "the read-back")) return false;

  uint64_t slverr_after = 0;
  for (const auto &engine : b.engines) slverr_after += engine->stats.b_slverr + engine->stats.r_slverr;
  printf("long incr: %d write bursts, %d crossing two or more 1 KiB boundaries, %d crossings, %llu SLVERR\n",
         bursts, multiple, crossings, static_cast<unsigned long long>(slverr_after - slverr_before));
  if (multiple != bursts)
    errors().fail(b.cycle(), "directed", "only %d of %d write bursts cross two 1 KiB boundaries", multiple, bursts);
  if (slverr_after != slverr_before)
    errors().fail(b.cycle(), "directed", "%llu SLVERR answers with no error injected",
                  static_cast<unsigned long long>(slverr_after - slverr_before));
  return !b.fatal();
}

// VICTIM BESIDE A PENDING WAY
// Way 0 of a set waits for a held fill while ways 1 to 15 hold valid lines. A miss in the set must take one
// of those as its victim and reach the host at once, not wait for the install into way 0.
bool body_victim_beside_pending(Bench &b, Rng &) {
  HostModel &h = b.host;
  AxiEngine &held_port = *b.engines[0];
  AxiEngine &port = *b.engines[1];
  const uint64_t first = bank_line(12, 1, 5);

  h.knobs.hold_answers = true;
  const uint64_t reads = h.stats.reads;
  held_port.push(read_line(first, 0));
  if (!b.run_until([&] { return h.stats.reads > reads; }, 5000, "the held read")) return false;
  h.knobs.hold_answers = false;

  for (int tag = 1; tag < kWays; ++tag) port.push(read_line(first + tag * kTagStride, tag));
  if (!b.run_until([&] { return port.idle(); }, 20000, "the reads of ways 1 to 15")) return false;
  b.run(200);

  // the miss, with the fill of way 0 still held
  port.push(read_line(first + kWays * kTagStride, 0));
  if (!b.run_until([&] { return port.idle(); }, 3000, "the miss beside the pending way")) return false;
  if (held_port.idle())
    errors().fail(b.cycle(), "directed", "the held read of way 0 completed before its answer was released");
  printf("victim beside pending: miss completed at cycle %llu with the fill of way 0 held\n",
         static_cast<unsigned long long>(b.cycle()));

  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the released read")) return false;
  return !b.fatal();
}
