#include "iny_snoop_class_directed.h"

#include <algorithm>
#include <vector>

#include "iny_traffic.h"

namespace {

uint64_t gos_seen(const HostModel &h) { return h.stats.h2d_rsp_ops[iny::h2d_rsp::GO]; }

bool read_in(Bench &b, const std::vector<uint64_t> &lines, const char *what) {
  for (size_t k = 0; k < lines.size(); ++k)
    b.engines[k % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(k % kAxiIds)));
  return b.run_until([&] { return all_idle(b); }, 40000, what);
}

// Reads of the lines, answered with the GO at once and the H2D Data `hold` cycles later. Returns once every GO
// has been accepted.
bool fills_with_data_held(Bench &b, const std::vector<uint64_t> &lines, int hold, uint64_t *first_go) {
  HostModel &h = b.host;
  h.knobs.go_delay = 0;
  h.knobs.data_delay = hold;
  const uint64_t before = gos_seen(h);
  for (size_t k = 0; k < lines.size(); ++k)
    b.engines[k % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(k % kAxiIds)));
  uint64_t first = 0;
  const bool ok = b.run_until(
      [&] {
        if (!first && gos_seen(h) > before) first = b.cycle();
        return gos_seen(h) >= before + lines.size();
      },
      4000, "the GOs of the fills with held data");
  h.knobs.go_delay = -1;
  h.knobs.data_delay = -1;
  *first_go = first;
  return ok;
}

uint32_t any_snoop(Rng &rng) {
  const uint64_t u = rng.below(3);
  return u == 0 ? iny::h2d_req::SnpInv : (u == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
}

// One new snoop of a cached line, skipping lines with a snoop still open. SnpData and SnpCur keep the lines
// cached, so every such snoop finds no fill.
bool stream_one(HostModel &h, Rng &rng, const std::vector<uint64_t> &lines, size_t *next) {
  for (size_t tries = 0; tries < lines.size(); ++tries) {
    const uint64_t line = lines[*next];
    *next = (*next + 1) % lines.size();
    if (h.snoop(line, rng.chance(0.5) ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur)) return true;
  }
  return false;
}

struct Outcome {
  uint64_t data = 0;       // H2D Data of the line's fill
  uint64_t response = 0;   // D2H Rsp of its snoop
};

Outcome outcome_of(const HostModel &h, size_t from, uint64_t line) {
  Outcome o;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.line != line) continue;
    if (e.channel == Link::H2dData && !o.data) o.data = e.cycle;
    if (e.channel == Link::D2hRsp && !o.response) o.response = e.cycle;
  }
  return o;
}

// Class of the snoop of the line accepted at or after `since`.
const iny::SnoopVerdict *verdict_of(const HostModel &h, const std::vector<iny::SnoopVerdict> &verdicts,
                                    uint64_t line, uint64_t since) {
  const std::vector<iny::SnoopRecord> &records = h.snoop_records();
  for (size_t i = 0; i < records.size(); ++i)
    if (records[i].line == line && records[i].accept >= since) return &verdicts[i];
  return nullptr;
}

// Each parked snoop must be answered after its line's H2D Data, before `deadline`, and in the waiting class.
int check_parked(Bench &b, size_t from, uint64_t since, const std::vector<uint64_t> &parked, uint64_t deadline,
                 const char *what) {
  HostModel &h = b.host;
  const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
  int waiting = 0;
  for (uint64_t line : parked) {
    const Outcome o = outcome_of(h, from, line);
    const iny::SnoopVerdict *v = verdict_of(h, verdicts, line, since);
    if (!o.data || !o.response || !v) {
      errors().fail(b.cycle(), "directed", "%s: line 0x%llx has no H2D Data, D2H Rsp or snoop record", what,
                    static_cast<unsigned long long>(line));
      continue;
    }
    if (o.response <= o.data)
      errors().fail(o.response, "directed", "%s: snoop of line 0x%llx answered at %llu, before its H2D Data at %llu",
                    what, static_cast<unsigned long long>(line), static_cast<unsigned long long>(o.response),
                    static_cast<unsigned long long>(o.data));
    if (o.response >= deadline)
      errors().fail(o.response, "directed", "%s: parked snoop of line 0x%llx answered at %llu, after the new snoops "
                    "stopped at %llu", what, static_cast<unsigned long long>(line),
                    static_cast<unsigned long long>(o.response), static_cast<unsigned long long>(deadline));
    if (v->cls == iny::SnoopClass::Waiting)
      ++waiting;
    else
      errors().fail(o.response, "directed", "%s: parked snoop of line 0x%llx judged %s", what,
                    static_cast<unsigned long long>(line), iny::snoop_class_name(v->cls));
  }
  return waiting;
}

}  // namespace

// SETUP
void setup_snoop_class(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.data_jitter = 4;
  b.host.record = true;
}

void setup_snoop_rsp_credits(Bench &b) {
  setup_snoop_class(b);
  b.host.knobs.rsp_depth = 4;
}

// WAKE BURST
// 32 snoops, eight per bank, park on fills whose GO has come and whose H2D Data the host holds for 400 cycles.
// The data then arrives back to back and wakes them all within about 40 cycles, while new snoops of cached lines
// of every bank arrive one per cycle from 20 cycles before the first data to 200 cycles after it. Every snoop is
// judged against the bound of its class at the end of the run.
bool body_snoop_wake_burst(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  std::vector<uint64_t> cached, parked;
  for (int k = 0; k < 64; ++k) cached.push_back(bank_line(30, k % 4, k / 4, 0));
  for (int k = 0; k < 32; ++k) parked.push_back(bank_line(31, k % 4, 20 + k / 4, 0));
  if (!read_in(b, cached, "the cached lines")) return false;

  const int hold = 400;
  const size_t from = h.events.size();
  const uint64_t since = b.cycle();
  uint64_t first_go = 0;
  if (!fills_with_data_held(b, parked, hold, &first_go)) return false;
  for (uint64_t line : parked)
    if (!h.snoop(line, any_snoop(rng))) errors().fail(b.cycle(), "directed", "host refused a snoop of a fill");

  size_t next = 0;
  uint64_t streamed = 0;
  const uint64_t start = first_go + hold - 20, stop = first_go + hold + 200;
  while (b.cycle() < stop && !b.fatal()) {
    if (b.cycle() >= start) streamed += stream_one(h, rng, cached, &next);
    b.step();
  }
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the parked and new snoops")) return false;

  const int waiting = check_parked(b, from, since, parked, ~0ull, "wake burst");
  printf("wake burst: %d of %zu parked snoops in the waiting class, %llu new snoops beside them\n", waiting,
         parked.size(), static_cast<unsigned long long>(streamed));
  if (streamed < 200)
    errors().fail(b.cycle(), "directed", "only %llu new snoops sent beside the woken ones",
                  static_cast<unsigned long long>(streamed));
  return !b.fatal();
}

// WAITING TURN
// Bank 0 gets a new snoop of a cached line every cycle. In each of three rounds eight snoops of bank 0 park on
// fills whose H2D Data comes 200 cycles after the GO. Woken, they are never the only snoops
// offered, so each is taken by S0 and sent on D2H Rsp only on the turns of the waiting class. Each must be answered
// within its waiting bound, and so before the new snoops stop 300 cycles after the first data.
bool body_snoop_wait_turn(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  std::vector<uint64_t> cached;
  for (int k = 0; k < 64; ++k) cached.push_back(bank_line(32, 0, k % 32, k / 32));
  if (!read_in(b, cached, "the cached lines")) return false;

  size_t next = 0;
  uint64_t streamed = 0;
  int waiting = 0;
  const int hold = 200;
  for (int round = 0; round < 3 && !b.fatal(); ++round) {
    std::vector<uint64_t> parked;
    for (int k = 0; k < 8; ++k) parked.push_back(bank_line(33, 0, 40 + k, round));
    const size_t from = h.events.size();
    const uint64_t since = b.cycle();

    // New snoops would keep the reads out of S0, so they pause until the reads have gone out. The GOs arrive
    // while they run again.
    h.knobs.go_delay = 0;
    h.knobs.data_delay = hold;
    const uint64_t reads = h.stats.reads, gos = gos_seen(h);
    for (size_t k = 0; k < parked.size(); ++k)
      b.engines[k % kPorts]->push(read_burst(parked[k], static_cast<uint8_t>(k)));
    if (!b.run_until([&] { return h.stats.reads >= reads + parked.size(); }, 4000, "the reads of the parked lines"))
      return false;
    uint64_t first_go = 0;
    for (uint64_t wait = 0; gos_seen(h) < gos + parked.size() && !b.fatal(); ++wait) {
      if (wait > 4000) {
        errors().fail(b.cycle(), "directed", "round %d: the GOs of the parked lines did not come", round);
        return false;
      }
      if (!first_go && gos_seen(h) > gos) first_go = b.cycle();
      streamed += stream_one(h, rng, cached, &next);
      b.step();
    }
    h.knobs.go_delay = -1;
    h.knobs.data_delay = -1;
    for (uint64_t line : parked)
      if (!h.snoop(line, any_snoop(rng))) errors().fail(b.cycle(), "directed", "host refused a snoop of a fill");

    const uint64_t stop = first_go + hold + 300;
    while (b.cycle() < stop && !b.fatal()) {
      streamed += stream_one(h, rng, cached, &next);
      b.step();
    }
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the parked and new snoops")) return false;
    waiting += check_parked(b, from, since, parked, stop, "waiting turn");
  }
  printf("waiting turn: %d of 24 parked snoops in the waiting class beside %llu new snoops of bank 0\n", waiting,
         static_cast<unsigned long long>(streamed));
  if (streamed < 1000)
    errors().fail(b.cycle(), "directed", "only %llu new snoops sent to bank 0", static_cast<unsigned long long>(streamed));
  return !b.fatal();
}

// D2H RSP CREDITS WITHHELD
// The host gives the block four D2H Rsp credits. With credit returns held back it sends four snoops that park on
// fills and 24 of cached lines, one per cycle, holds for 300 cycles and then returns the credits. Cycles without a
// credit do not count toward the bounds. Once the credits come back, the fast-class responses must leave oldest
// first. Later phases hold d2h_rsp_ready low for 200 cycles, then for 0 to 20 cycles while four woken snoops
// become ready and new ones arrive at the end of the stall, and last mix random ready with late credit returns
// under a snoop stream.
bool body_snoop_rsp_credits(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  std::vector<uint64_t> cached, parked;
  for (int k = 0; k < 32; ++k) cached.push_back(bank_line(34, k % 4, k / 4, 0));
  for (int k = 0; k < 4; ++k) parked.push_back(bank_line(35, k, 50, 0));
  if (!read_in(b, cached, "the cached lines")) return false;

  // credits withheld
  const size_t first_record = h.snoop_records().size();
  uint64_t first_go = 0;
  h.knobs.hold_rsp_credits = true;
  if (!fills_with_data_held(b, parked, 150, &first_go)) return false;
  for (uint64_t line : parked)
    if (!h.snoop(line, any_snoop(rng))) errors().fail(b.cycle(), "directed", "host refused a snoop of a fill");
  for (int k = 0; k < 24; ++k) h.snoop(cached[k], rng.chance(0.5) ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
  b.run(300);
  const uint64_t released = b.cycle();
  h.knobs.hold_rsp_credits = false;
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the snoops held by credits")) return false;

  const std::vector<iny::SnoopRecord> &records = h.snoop_records();
  const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
  int stretched = 0, fast = 0;
  uint64_t last_accept = 0, last_sent = 0;
  for (size_t i = first_record; i < records.size(); ++i) {
    const iny::SnoopRecord &r = records[i];
    if (!r.answered) continue;
    const uint64_t counted = h.counted_rsp_cycles(r.accept, r.first_valid);
    if (r.first_valid - r.accept >= counted + 100) ++stretched;
    if (verdicts[i].cls != iny::SnoopClass::Fast || r.accept + 40 > released) continue;
    ++fast;
    if (r.accept > last_accept && r.sent < last_sent)
      errors().fail(r.sent, "directed", "fast-class response of the snoop accepted at %llu sent at %llu, after that "
                    "of a younger snoop", static_cast<unsigned long long>(r.accept),
                    static_cast<unsigned long long>(r.sent));
    last_accept = r.accept;
    last_sent = r.sent;
  }
  printf("credits withheld: %d snoops waited 100 cycles or more without a credit, %d fast-class responses ordered\n",
         stretched, fast);
  if (stretched < 20)
    errors().fail(b.cycle(), "directed", "only %d snoops waited for D2H Rsp credits", stretched);
  if (fast < 16) errors().fail(b.cycle(), "directed", "only %d fast-class snoops waited for the credits", fast);

  // ready held low
  h.knobs.rsp_ready = 0.0;
  for (int k = 0; k < 16; ++k) {
    h.snoop(cached[8 + k], rng.chance(0.5) ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
    b.step();
  }
  b.run(200);
  h.knobs.rsp_ready = 1.0;
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the snoops held by ready")) return false;

  // short stalls with woken snoops queued and new ones arriving at their end
  size_t next = 0;
  for (int stall = 0, round = 0; stall <= 20 && !b.fatal(); stall += 4, ++round) {
    std::vector<uint64_t> lines;
    for (int k = 0; k < 4; ++k) lines.push_back(bank_line(36, k, 10 + round, 0));
    const int hold = 60;
    if (!fills_with_data_held(b, lines, hold, &first_go)) return false;
    for (uint64_t line : lines) h.snoop(line, any_snoop(rng));
    const uint64_t low = first_go + hold, high = low + stall;
    while (b.cycle() < high + 4 && !b.fatal()) {
      h.knobs.rsp_ready = b.cycle() >= low && b.cycle() < high ? 0.0 : 1.0;
      if (b.cycle() + 4 >= high && b.cycle() < high) stream_one(h, rng, cached, &next);
      b.step();
    }
    h.knobs.rsp_ready = 1.0;
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the snoops around a short stall")) return false;
  }

  // random ready and late credits under a stream
  h.knobs.rsp_ready = 0.6;
  h.knobs.credit_delay_max = 24;
  for (int cycle = 0; cycle < 2000 && !b.fatal(); ++cycle) {
    if (rng.chance(0.3)) stream_one(h, rng, cached, &next);
    b.step();
  }
  h.knobs.rsp_ready = 1.0;
  h.knobs.credit_delay_max = 0;
  return b.run_until([&] { return all_idle(b); }, 40000, "the snoop stream") && !b.fatal();
}
