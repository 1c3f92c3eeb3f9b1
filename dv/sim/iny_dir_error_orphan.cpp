#include "iny_dir_error_orphan.h"

#include <algorithm>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

namespace {

// TIMING
constexpr uint32_t kTick = 16;
constexpr uint64_t kTimeoutEarliest = 7 * kTick;     // after the tick is written, ages start at 0
constexpr uint64_t kTimeoutLatest = 8 * kTick + 16;  // after the request shows valid, or the tick is written
constexpr uint64_t kPerReadTracker = 14;             // each other read tracker of the bank on the same tick
constexpr uint64_t kServe = 600;                     // a miss served by the host
constexpr uint64_t kLateAnswers = 8 * kTick + 1500;  // from the tick write to the release of held answers

// ADDRESS PLAN
constexpr uint64_t kGroupHit = 0x1A0;
constexpr uint64_t kGroupOrphanTick = 0x1A1;
constexpr uint64_t kGroupRetire = 0x1A2;
constexpr int kHitSet = 60;

size_t op_index(const WindowFrame &f, bool write, uint64_t line, size_t from) {
  const Op *op = f.probe.find(write, line, from);
  return op ? static_cast<size_t>(op - f.probe.ops.data()) : f.probe.ops.size();
}

// Caches one line per port for the reads that follow the probes, then times the push of a read hit.
bool cache_hits(Bench &b, WindowFrame &f) {
  for (int p = 0; p < kPorts; ++p) {
    f.hit[p] = bank_line(kGroupHit, p, kHitSet, 0);
    b.engines[p]->push(read_burst(f.hit[p], 0));
  }
  if (!settle(b, 20000, "the reads that cache the follower lines")) return false;
  const size_t from = f.probe.ops.size();
  const uint64_t pushed = b.cycle();
  b.engines[0]->push(read_burst(f.hit[0], 0));
  if (!settle(b, 2000, "a read hit")) return false;
  f.lead = f.probe.ops[from].accept - pushed;
  return !b.fatal();
}

// The read on the follower line shares its port and ID with the probe, so it must come back after the probe and
// soon after it.
void expect_follower(Bench &b, const WindowFrame &f, size_t probe, size_t follower, const char *what) {
  if (!answered(f, follower)) {
    FAIL(b, "%s: the read behind the probe on its ID was never answered", what);
    return;
  }
  const Op &p = f.probe.ops[probe];
  const Op &n = f.probe.ops[follower];
  if (n.resp != iny::axi_resp::OKAY) FAIL(b, "%s: the read hit behind the probe answered SLVERR", what);
  if (p.answered && n.answer <= p.answer)
    FAIL(b, "%s: the read behind the probe on its ID answered at %llu, the probe at %llu", what, ull(n.answer),
         ull(p.answer));
  const uint64_t limit = std::max(n.accept, p.answer) + kAtOnce;
  if (n.answer > limit)
    FAIL(b, "%s: the read behind the probe answered at %llu, later than %llu", what, ull(n.answer), ull(limit));
}

// OFFSET REPORT
struct Reached {
  int shape = 0;
  int probe = 0;        // order of the probe within its round
  int64_t offset = 0;
  uint64_t latency = 0;
  uint64_t answer = 0;  // from the tick write
};

// Probes parked on the tracker are woken by its orphaning and all answer in one cycle. The edge is the first
// offset, counted up from the earliest probe, whose answer comes in another cycle: the first read failed by its own
// lookup. At least two parked probes must come first.
bool edge_of(const std::vector<Reached> &list, int shape, int64_t *edge) {
  std::map<int64_t, uint64_t> answers;
  for (const Reached &r : list)
    if (r.shape == shape && r.probe == 0) answers[r.offset] = r.answer;
  if (answers.size() < 3) return false;
  auto it = answers.begin();
  const uint64_t parked = it->second;
  if ((++it)->second != parked) return false;
  for (; it != answers.end(); ++it)
    if (it->second != parked) {
      *edge = it->first;
      return true;
    }
  return false;
}

// Counts the offsets from -span to +span around the edge that a probe reached, and fails below all of them.
int report_edge(Bench &b, const std::vector<Reached> &list, int shape, const char *what, int span) {
  int64_t edge = 0;
  if (!edge_of(list, shape, &edge)) {
    FAIL(b, "%s: no change from parked probes to probes failed by their own lookup was seen", what);
    return 0;
  }
  std::set<int64_t> seen;
  std::map<int64_t, uint64_t> latency;
  for (const Reached &r : list) {
    if (r.shape != shape || r.offset - edge < -span || r.offset - edge > span) continue;
    seen.insert(r.offset - edge);
    latency[r.offset - edge] = std::max(latency[r.offset - edge], r.latency);
  }
  std::string text;
  for (const auto &entry : latency) text += " " + std::to_string(entry.first) + ":" + std::to_string(entry.second);
  printf("%s: %s: the first read failed by its own lookup was accepted %lld cycles from the first timeout answer; "
         "%zu of the %d offsets from -%d to +%d around it reached; latency by offset%s\n",
         g_test, what, sll(edge), seen.size(), 2 * span + 1, span, span, text.c_str());
  if (static_cast<int>(seen.size()) < 2 * span + 1)
    FAIL(b, "%s: only %zu of the %d offsets around the tick were reached", what, seen.size(), 2 * span + 1);
  return static_cast<int>(seen.size());
}

// TRACKERS ORPHANED ON ONE TICK
enum class Kind { Read, ClFlush };

struct Held {
  uint64_t line = 0;
  int group = 0;  // bank of a read tracker, 0 for every CLFlush tracker
  uint32_t cqid = 0;
  uint64_t valid = 0;
  size_t op = 0;
};

struct Probe {
  size_t target = 0;  // index in the held list
  int port = 0;
  size_t op = 0;
  size_t follower = 0;
  uint64_t bound = 0;
};

// Read shapes: two or three trackers of one bank, or two in each of two banks. CLFlush shapes: two, three or four
// trackers, one probe.
void shape_of(Kind kind, int shape, int round, std::vector<int> *banks, int *per_bank) {
  const int bank = round % 4;
  if (kind == Kind::ClFlush) {
    *per_bank = 1;
    for (int n = 0; n < 2 + shape; ++n) banks->push_back((bank + n) % 4);
    return;
  }
  *per_bank = shape == 1 ? 3 : 2;
  banks->push_back(bank);
  if (shape == 2) banks->push_back((bank + 1) % 4);
}

const char *shape_name(Kind kind, int shape) {
  static const char *reads[] = {"two read trackers of one bank", "three read trackers of one bank",
                                "two read trackers in each of two banks"};
  static const char *flushes[] = {"two CLFlush trackers", "three CLFlush trackers", "four CLFlush trackers"};
  return kind == Kind::Read ? reads[shape] : flushes[shape];
}

// Trackers allocated while TIMEOUT_TICK is 0 keep age 0, so all of them time out on the eighth tick after the
// write. With probe set, a read of the line of the highest CQID of each group has its AR handshake at
// `reference + offset` cycles after that write. Without it the round measures the reference: the first timeout
// answer, counted from the write.
bool orphan_round(Bench &b, WindowFrame &f, Rng &rng, Kind kind, int shape, int round, bool probe, int64_t offset,
                  uint64_t *reference, std::vector<Reached> &reached) {
  HostModel &h = b.host;
  const bool read = kind == Kind::Read;
  std::vector<int> banks;
  int per_bank = 0;
  shape_of(kind, shape, round, &banks, &per_bank);
  char what[96];
  snprintf(what, sizeof what, "round %d, %s", round, shape_name(kind, shape));

  // held requests
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_answers = true;
  std::vector<Held> held;
  for (int bank : banks)
    for (int k = 0; k < per_bank; ++k) {
      Held t;
      t.line = fresh_line(f, kGroupOrphanTick, bank);
      t.group = read ? bank : 0;
      const int n = static_cast<int>(held.size());
      const uint8_t id = static_cast<uint8_t>(1 + n / kPorts);
      b.engines[n % kPorts]->push(read ? read_burst(t.line, id)
                                       : line_burst(rng, true, t.line, 1, id, iny::write_class::Flush));
      held.push_back(t);
    }
  if (!b.run_until([&] {
        for (const Held &t : held)
          if (!first_event(h, from, Link::D2hReq, t.line)) return false;
        return true;
      },
                   4000, "the held requests"))
    return false;
  h.knobs.hold_answers = false;
  const uint32_t want = read ? iny::d2h_req::RdAny : iny::d2h_req::CLFlush;
  for (Held &t : held) {
    const LinkEvent *request = first_event(h, from, Link::D2hReq, t.line);
    if (request->opcode != want)
      FAIL(b, "%s: line 0x%llx sent D2H opcode %u, expected %u", what, ull(t.line), request->opcode, want);
    t.cqid = request->id;
    t.valid = request->cycle;
    t.op = op_index(f, !read, t.line, ops_from);
  }

  // the highest CQID of each group is the target
  std::map<int, size_t> target;
  for (size_t i = 0; i < held.size(); ++i) {
    auto it = target.find(held[i].group);
    if (it == target.end() || held[i].cqid > held[it->second].cqid) target[held[i].group] = i;
  }
  std::map<int, int> in_group;
  for (const Held &t : held) ++in_group[t.group];

  b.run(16);
  clear_log(b, f.log);
  set_tick(b, kTick);
  const uint64_t ticking = b.cycle();
  auto own_bound = [&](const Held &t) {
    const uint64_t growth = read ? kPerReadTracker * static_cast<uint64_t>(in_group[t.group] - 1) : 0;
    return std::max(t.valid, ticking) + kTimeoutLatest + growth + kAnswerSlack;
  };

  // probes, and a read hit behind each on its port and ID
  std::vector<Probe> probes;
  const size_t probe_events = h.events.size();
  if (probe) {
    const uint64_t at = ticking + *reference + static_cast<uint64_t>(offset);
    run_to(b, at - f.lead);
    const size_t probe_from = f.probe.ops.size();
    int port = 0;
    for (const auto &entry : target) {
      Probe p;
      p.target = entry.second;
      p.port = port++;
      b.engines[p.port]->push(read_burst(held[p.target].line, 0));
      b.engines[p.port]->push(read_burst(f.hit[p.port], 0));
      probes.push_back(p);
    }
    b.run(4);
    for (Probe &p : probes) {
      p.op = op_index(f, false, held[p.target].line, probe_from);
      p.follower = op_index(f, false, f.hit[p.port], probe_from);
      if (p.op >= f.probe.ops.size() || p.follower >= f.probe.ops.size()) {
        FAIL(b, "%s: a probe or its follower was not accepted", what);
        return false;
      }
      p.bound = std::max(f.probe.ops[p.op].accept + kAtOnce, own_bound(held[p.target]));
    }
  }

  // every answer must come before the held answers are released
  const uint64_t release = ticking + kLateAnswers;
  auto all_answered = [&] {
    for (const Held &t : held)
      if (!answered(f, t.op)) return false;
    for (const Probe &p : probes)
      if (!answered(f, p.op) || !answered(f, p.follower)) return false;
    return true;
  };
  while (!all_answered() && b.cycle() < release && !b.fatal()) b.step();
  if (b.fatal()) return false;

  // the timeouts
  uint64_t first_answer = ~0ull;
  for (const Held &t : held) {
    const Op &op = f.probe.ops[t.op];
    if (!op.answered) {
      FAIL(b, "%s: the operation of CQID %u (line 0x%llx) was not answered by its timeout", what, t.cqid,
           ull(t.line));
      continue;
    }
    first_answer = std::min(first_answer, op.answer);
    if (op.resp != iny::axi_resp::SLVERR)
      FAIL(b, "%s: the operation of CQID %u answered OKAY, expected SLVERR from its timeout", what, t.cqid);
    if (read && !zero_line(op.data)) FAIL(b, "%s: the timed-out read of CQID %u returned nonzero data", what, t.cqid);
    if (op.answer < ticking + kTimeoutEarliest || op.answer > own_bound(t))
      FAIL(b, "%s: CQID %u timed out and answered %llu cycles after the tick was written, outside %llu to %llu", what,
           t.cqid, ull(op.answer - ticking), ull(kTimeoutEarliest), ull(own_bound(t) - ticking));
  }
  if (!probe && first_answer != ~0ull) *reference = first_answer - ticking;

  // the probes
  for (const Probe &p : probes) {
    const Held &t = held[p.target];
    const Op &op = f.probe.ops[p.op];
    Reached r;
    r.shape = shape;
    r.probe = static_cast<int>(&p - probes.data());
    r.offset = static_cast<int64_t>(op.accept) - static_cast<int64_t>(ticking + *reference);
    if (!op.answered) {
      FAIL(b, "%s: the read of line 0x%llx (CQID %u, offset %+lld) waited past %llu cycles after the tick was "
              "written, for the late answer",
           what, ull(t.line), t.cqid, sll(r.offset), ull(kLateAnswers));
      continue;
    }
    r.latency = op.answer - op.accept;
    r.answer = op.answer - ticking;
    reached.push_back(r);
    printf("%s: %s: read of CQID %u's line accepted %llu cycles after the tick write (offset %+lld), answered %llu "
           "cycles later, first timeout answer at %llu\n",
           g_test, what, t.cqid, ull(op.accept - ticking), sll(r.offset), ull(r.latency), ull(first_answer - ticking));
    if (op.resp != iny::axi_resp::SLVERR)
      FAIL(b, "%s: the read of line 0x%llx at offset %+lld answered OKAY, its tracker CQID %u is orphaned", what,
           ull(t.line), sll(r.offset), t.cqid);
    if (!zero_line(op.data)) FAIL(b, "%s: the read of line 0x%llx at offset %+lld returned nonzero data", what,
                                  ull(t.line), sll(r.offset));
    if (op.answer > p.bound)
      FAIL(b, "%s: the read of line 0x%llx at offset %+lld answered at %llu, later than %llu (at once, or with the "
              "timeout of CQID %u)",
           what, ull(t.line), sll(r.offset), ull(op.answer), ull(p.bound), t.cqid);
    if (!events_of(h, probe_events, Link::D2hReq, t.line).empty())
      FAIL(b, "%s: the read of line 0x%llx at offset %+lld sent a D2H request", what, ull(t.line), sll(r.offset));
    expect_follower(b, f, p.op, p.follower, what);
  }

  // the log, then the late answers free the orphans
  set_tick(b, 0);
  b.run(40);
  std::vector<iny::Expired> expired;
  for (const Held &t : held) expired.push_back({t.cqid, true, t.line});
  const uint64_t source = read ? iny::err_source::ReadTrackers : iny::err_source::ClflushTrackers;
  f.log.tick_timeouts(source, ticking, expired);
  f.log.orphaned(static_cast<int>(held.size()));
  expect_log(b, g_test, f.log, what);
  clear_log(b, f.log);
  release_all(b);
  if (!settle(b, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(held.size()));
  expect_log(b, g_test, f.log, "after the late answers");
  clear_log(b, f.log);
  return !b.fatal();
}

// A coarse pass of shape 0 finds the edge to within kCoarse cycles, counted from the first timeout answer. Each
// shape then takes a probe at every offset from kBefore cycles ahead of the coarse edge to kAfter past it.
constexpr int64_t kCoarseFirst = -48;
constexpr int64_t kCoarse = 4;
constexpr int64_t kBefore = 10;
constexpr int64_t kAfter = 5;
constexpr int kSpan = 4;

bool orphan_sweep(Bench &b, WindowFrame &f, Rng &rng, Kind kind) {
  if (!cache_hits(b, f)) return false;
  uint64_t reference = 0;
  int round = 0;
  std::vector<Reached> coarse;
  if (!orphan_round(b, f, rng, kind, 0, round++, false, 0, &reference, coarse)) return false;
  printf("%s: first timeout answer %llu cycles after the tick was written, a push takes %llu cycles to its AR\n",
         g_test, ull(reference), ull(f.lead));
  for (int64_t offset = kCoarseFirst; offset <= 0; offset += kCoarse)
    if (!orphan_round(b, f, rng, kind, 0, round++, true, offset, &reference, coarse)) return false;
  int64_t edge = 0;
  if (!edge_of(coarse, 0, &edge)) {
    FAIL(b, "%s: the coarse pass found no change from parked probes to probes failed by their own lookup",
         shape_name(kind, 0));
    return false;
  }
  std::vector<Reached> reached;
  for (int shape = 0; shape < 3; ++shape)
    for (int64_t offset = edge - kBefore; offset <= edge + kAfter; ++offset)
      if (!orphan_round(b, f, rng, kind, shape, round++, true, offset, &reference, reached)) return false;
  int total = 0;
  for (int shape = 0; shape < 3; ++shape) total += report_edge(b, reached, shape, shape_name(kind, shape), kSpan);
  printf("%s: %d rounds, %zu probes, %d offsets reached within %d cycles of the edge over three shapes\n", g_test,
         round, coarse.size() + reached.size(), total, kSpan);
  return !b.fatal();
}

// CLFLUSH RETIREMENT AT GO-I
// X is flushed while uncached, so the CLFlush goes out at once and the host holds its GO-I. A read of X then has its
// AR handshake at `offset` cycles from the GO-I transfer. Before the retirement the read waits on the tracker, after
// it the line is I, so either way the read misses once the CLFlush has retired and returns the host's line with
// OKAY.
bool retire_round(Bench &b, WindowFrame &f, Rng &rng, int round, bool probe, int64_t offset, uint64_t *go_lag,
                  std::vector<Reached> &reached) {
  HostModel &h = b.host;
  const uint64_t x = fresh_line(f, kGroupRetire, round % 4);
  const int port = (round + 1) % kPorts;
  char what[64];
  snprintf(what, sizeof what, "round %d, offset %+lld", round, sll(offset));

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_answers = true;
  b.engines[round % kPorts]->push(line_burst(rng, true, x, 1, 1, iny::write_class::Flush));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 4000,
                   "the CLFlush"))
    return false;
  if (request->opcode != iny::d2h_req::CLFlush)
    FAIL(b, "%s: flush write of an uncached line sent D2H opcode %u", what, request->opcode);
  const uint32_t cqid = request->id;
  h.knobs.hold_answers = false;
  const size_t flush_op = op_index(f, true, x, ops_from);
  b.run(8);

  const uint64_t release = b.cycle() + 40;
  h.release_answer(x, release);
  size_t op = f.probe.ops.size(), follower = op;
  const size_t probe_from = f.probe.ops.size();
  if (probe) {
    run_to(b, static_cast<uint64_t>(static_cast<int64_t>(release + *go_lag) + offset) - f.lead);
    b.engines[port]->push(read_burst(x, 0));
    b.engines[port]->push(read_burst(f.hit[port], 0));
  }
  const LinkEvent *go = nullptr;
  auto go_seen = [&] {
    for (size_t i = from; i < h.events.size() && !go; ++i)
      if (h.events[i].channel == Link::H2dRsp && h.events[i].id == cqid) go = &h.events[i];
    return go != nullptr;
  };
  if (!b.run_until(go_seen, 2000, "the GO-I of the CLFlush")) return false;
  if (!probe) {
    *go_lag = go->cycle - release;
    return settle(b, 4000, "the flush write");
  }
  const uint64_t go_cycle = go->cycle;
  if (go->opcode != iny::h2d_rsp::GO) FAIL(b, "%s: the host answered the CLFlush with opcode %u", what, go->opcode);
  b.run(4);
  op = op_index(f, false, x, probe_from);
  follower = op_index(f, false, f.hit[port], probe_from);
  if (op >= f.probe.ops.size() || follower >= f.probe.ops.size()) {
    FAIL(b, "%s: the probe or its follower was not accepted", what);
    return false;
  }
  const uint64_t accept = f.probe.ops[op].accept;
  const uint64_t limit = std::max(accept, go_cycle) + kServe;
  while (!(answered(f, op) && answered(f, follower) && answered(f, flush_op)) && b.cycle() < limit && !b.fatal())
    b.step();
  if (b.fatal()) return false;

  Reached r;
  r.offset = static_cast<int64_t>(accept) - static_cast<int64_t>(go_cycle);
  const Op &flush = f.probe.ops[flush_op];
  if (!flush.answered || flush.resp != iny::axi_resp::OKAY || flush.answer < go_cycle)
    FAIL(b, "%s: the flush write of line 0x%llx %s", what, ull(x),
         !flush.answered ? "was not answered" : (flush.resp ? "answered SLVERR" : "answered before its GO-I"));
  const Op &read = f.probe.ops[op];
  if (!read.answered) {
    FAIL(b, "%s: the read of line 0x%llx, accepted %+lld cycles from the GO-I, was not answered within %llu cycles",
         what, ull(x), sll(r.offset), ull(kServe));
  } else {
    r.latency = read.answer - read.accept;
    reached.push_back(r);
    if (read.resp != iny::axi_resp::OKAY)
      FAIL(b, "%s: the read of line 0x%llx around the GO-I answered SLVERR", what, ull(x));
  }
  const auto fills = events_of(h, from, Link::D2hReq, x, iny::d2h_req::RdAny);
  if (fills.size() != 1 || fills.front()->cycle <= go_cycle)
    FAIL(b, "%s: %zu RdAny of line 0x%llx, expected one after the GO-I at %llu%s", what, fills.size(), ull(x),
         ull(go_cycle), fills.empty() ? "" : (fills.front()->cycle <= go_cycle ? ", the first came before it" : ""));
  if (events_of(h, from, Link::D2hReq, x).size() != 1 + fills.size())
    FAIL(b, "%s: line 0x%llx sent D2H requests other than its CLFlush and RdAny", what, ull(x));
  expect_follower(b, f, op, follower, what);
  return settle(b, 4000, "the end of the round");
}

}  // namespace

// READ TRACKERS ORPHANED ON ONE TICK
// Two or three read trackers of one bank, or two in each of two banks, time out on one tick while the host holds
// their answers. A read of the line of the highest CQID of each bank is accepted at every cycle across the tick.
// It must fail with SLVERR and zero data, at once or together with its tracker's timeout, with no D2H request and
// long before the late answers, and a read hit behind it on its ID must follow it.
bool body_rt_tick_orphan_window(Bench &b, Rng &rng) {
  WindowFrame f;
  begin(b, f, "rt_tick_orphan_window", kLogEnd);
  if (!orphan_sweep(b, f, rng, Kind::Read)) return false;
  return wrap_up(b, f);
}

// CLFLUSH TRACKERS ORPHANED ON ONE TICK, AND RETIRING AT GO-I
// The same sweep with two to four CLFlush trackers timing out on one tick. Then reads of a flushed line are
// accepted from 8 cycles before to 24 after its GO-I, and each must miss once the CLFlush has retired and return
// OKAY within a host round trip.
bool body_clflush_orphan_window(Bench &b, Rng &rng) {
  WindowFrame f;
  begin(b, f, "clflush_orphan_window", kLogEnd);
  if (!orphan_sweep(b, f, rng, Kind::ClFlush)) return false;

  uint64_t go_lag = 0;
  std::vector<Reached> reached;
  int round = 0;
  if (!retire_round(b, f, rng, round++, false, 0, &go_lag, reached)) return false;
  std::set<int64_t> seen;
  for (int64_t offset = -8; offset <= 24; ++offset)
    if (!retire_round(b, f, rng, round++, true, offset, &go_lag, reached)) return false;
  std::string latencies;
  for (const Reached &r : reached) {
    seen.insert(r.offset);
    latencies += " " + std::to_string(r.offset) + ":" + std::to_string(r.latency);
  }
  printf("%s: retirement: %zu offsets reached from the GO-I transfer (%s); latency by offset%s\n", g_test, seen.size(),
         offsets(seen).c_str(), latencies.c_str());
  if (seen.size() < 33) FAIL(b, "retirement: only %zu of the 33 offsets were reached", seen.size());
  return wrap_up(b, f);
}
