#include "iny_dir_axi.h"

#include "iny_dir_common.h"

using namespace directed;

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
