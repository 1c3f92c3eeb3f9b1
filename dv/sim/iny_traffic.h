#ifndef INY_TRAFFIC_H
#define INY_TRAFFIC_H

#include <functional>

#include "iny_axi_engine.h"

struct TrafficKnobs {
  double rate = 1.0;        // chance per cycle to queue a burst while there is room
  int queue = 4;            // bursts queued ahead of the port
  double write = 0.5;       // share of writes
  double cls[4] = {0.55, 0.2, 0.15, 0.1};  // ownership, weak, strong, flush
  double incr = 0.7;        // burst types, the rest FIXED
  double wrap = 0.15;
  double full = 0.5;        // whole-line beats, otherwise narrow
  double unaligned = 0.2;
  double partial = 0.3;     // random strobes within the lanes
  double lock = 0.02;       // exclusive accesses
  int max_beats = 16;
  int ids = 16;             // 1 gives a single ID
  int id_base = 0;
};

using LinePicker = std::function<uint64_t(Rng &, bool write)>;

// Queues random bursts on an engine, one per call at most.
class RandomTraffic {
 public:
  RandomTraffic(const TrafficKnobs &knobs, LinePicker pick) : knobs_(knobs), pick_(pick) {}
  void operator()(AxiEngine &engine, uint64_t cycle);

 private:
  TrafficKnobs knobs_;
  LinePicker pick_;
};

AxiBurst random_burst(Rng &rng, const TrafficKnobs &knobs, bool write, uint64_t line);
AxiBurst line_burst(Rng &rng, bool write, uint64_t line, int lines, uint8_t id, uint8_t user);
void fill_write_data(Rng &rng, AxiBurst &burst, double partial);

// DIRECTED ADDRESS PLAN
// Bits 20 and up of a line address stay out of the bank hash, so a group sits in bits 32 and up and a tag in
// bits 20 to 31, and lines kTagStride apart share a bank and a set. Sets stay below 64 so that the 256 KiB
// build maps them the same way.
constexpr uint64_t kTagStride = 1ull << 20;

int bank_of(uint64_t line);
uint64_t bank_line(uint64_t group, int bank, int set, int tag = 0);
uint64_t set_mate(uint64_t line, int tag);
AxiBurst read_burst(uint64_t line, uint8_t id);
AxiBurst partial_write(Rng &rng, uint64_t line, uint8_t id);

#endif
