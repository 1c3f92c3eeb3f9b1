#include "iny_traffic.h"

#include <algorithm>

void fill_write_data(Rng &rng, AxiBurst &burst, double partial) {
  burst.beats.resize(burst.len + 1u);
  const bool sparse = rng.chance(partial);
  for (int n = 0; n <= burst.len; ++n) {
    WriteBeat &beat = burst.beats[n];
    for (int i = 0; i < kLineBytes; i += 8) {
      const uint64_t v = rng.next();
      memcpy(beat.data + i, &v, 8);
    }
    const uint64_t lanes = axi_beat_lanes(burst, n);
    beat.strb = sparse ? (lanes & rng.next()) : lanes;
  }
}

AxiBurst line_burst(Rng &rng, bool write, uint64_t line, int lines, uint8_t id, uint8_t user) {
  AxiBurst burst;
  burst.write = write;
  burst.id = id;
  burst.addr = line << 6;
  burst.len = static_cast<uint8_t>(lines - 1);
  burst.size = 6;
  burst.burst = 1;
  burst.user = user;
  if (write) fill_write_data(rng, burst, 0.0);
  return burst;
}

AxiBurst random_burst(Rng &rng, const TrafficKnobs &knobs, bool write, uint64_t line) {
  AxiBurst burst;
  burst.write = write;
  burst.id = static_cast<uint8_t>(knobs.id_base + rng.below(std::max(1, knobs.ids)));
  if (write) {
    const double u = rng.unit();
    double sum = 0;
    burst.user = 3;
    for (int c = 0; c < 4; ++c) {
      sum += knobs.cls[c];
      if (u < sum) {
        burst.user = static_cast<uint8_t>(c);
        break;
      }
    }
  }
  const uint64_t base = line << 6;

  // exclusive: total size a power of two up to 128 bytes, aligned to it
  if (rng.chance(knobs.lock)) {
    burst.lock = true;
    burst.burst = 1;
    burst.size = static_cast<uint8_t>(rng.range(0, 6));
    const int max_log_beats = std::min(4, 7 - burst.size);
    const int log_beats = static_cast<int>(rng.range(0, max_log_beats));
    burst.len = static_cast<uint8_t>((1 << log_beats) - 1);
    const uint64_t total = 1ull << (burst.size + log_beats);
    burst.addr = (base + rng.below(64)) & ~(total - 1);
    if (write) fill_write_data(rng, burst, knobs.partial);
    return burst;
  }

  const double kind = rng.unit();
  burst.burst = kind < knobs.incr ? 1 : (kind < knobs.incr + knobs.wrap ? 2 : 0);
  burst.size = rng.chance(knobs.full) ? 6 : static_cast<uint8_t>(rng.range(0, 5));
  const uint64_t bytes = 1ull << burst.size;
  switch (burst.burst) {
    case 2: {
      static const int beats[] = {2, 4, 8, 16};
      int n = beats[rng.below(4)];
      while (n > knobs.max_beats && n > 2) n /= 2;
      burst.len = static_cast<uint8_t>(n - 1);
      burst.addr = (base + rng.below(64)) & ~(bytes - 1);
      break;
    }
    case 0:
      burst.len = static_cast<uint8_t>(rng.below(std::min(16, knobs.max_beats)));
      burst.addr = base + (rng.chance(knobs.unaligned) ? rng.below(64) : 0);
      if (!rng.chance(knobs.unaligned)) burst.addr &= ~(bytes - 1);
      break;
    default: {
      burst.addr = base + (rng.chance(knobs.unaligned) ? rng.below(64) : 0);
      if (burst.addr & (bytes - 1) && !rng.chance(knobs.unaligned)) burst.addr &= ~(bytes - 1);
      // stay inside the 4 KiB page
      const uint64_t aligned = burst.addr & ~(bytes - 1);
      const uint64_t room = (4096 - (aligned & 4095)) / bytes;
      const uint64_t most = std::min<uint64_t>({room, static_cast<uint64_t>(knobs.max_beats), 256});
      burst.len = static_cast<uint8_t>(rng.below(most));
      break;
    }
  }
  if (write) fill_write_data(rng, burst, knobs.partial);
  return burst;
}

void RandomTraffic::operator()(AxiEngine &engine, uint64_t) {
  if (!engine.rng().chance(knobs_.rate)) return;
  // reads and writes queue apart, so a stalled AW channel never starves AR
  const bool write = engine.rng().chance(knobs_.write);
  if ((write ? engine.writes_queued() : engine.reads_queued()) >= knobs_.queue) return;
  const uint64_t line = pick_(engine.rng(), write);
  engine.push(random_burst(engine.rng(), knobs_, write, line));
}

// DIRECTED ADDRESS PLAN
int bank_of(uint64_t line) {
  int bank = 0;
  for (int pair = 0; pair < 10; ++pair) bank ^= static_cast<int>(line >> (2 * pair)) & 3;
  return bank;
}

uint64_t bank_line(uint64_t group, int bank, int set, int tag) {
  const uint64_t base = (group << 32) + static_cast<uint64_t>(tag) * kTagStride + (static_cast<uint64_t>(set) << 2);
  return base + static_cast<uint64_t>(bank ^ bank_of(base));
}

uint64_t set_mate(uint64_t line, int tag) { return line + static_cast<uint64_t>(tag) * kTagStride; }

// BURSTS
AxiBurst read_burst(uint64_t line, uint8_t id) {
  AxiBurst burst;
  burst.id = id;
  burst.addr = line << 6;
  return burst;
}

AxiBurst partial_write(Rng &rng, uint64_t line, uint8_t id) {
  AxiBurst burst = line_burst(rng, true, line, 1, id, 0);
  uint64_t strb = rng.next();
  strb &= ~(1ull << rng.below(64));
  strb |= 1ull << rng.below(64);
  burst.beats[0].strb = strb;
  return burst;
}
