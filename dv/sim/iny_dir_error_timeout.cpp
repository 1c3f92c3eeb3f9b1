#include "iny_dir_error_timeout.h"

#include <algorithm>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "iny_dir_common.h"
#include "iny_dir_write_window.h"

using namespace directed;
using iny::ErrorLogModel;
using iny::LogRegisters;
namespace err_class = iny::err_class;

namespace {

constexpr int kBanks = 4;
constexpr int kTrackersPerBank = 64;
constexpr uint64_t kGroup = 0x41;
constexpr uint64_t kSettle = 2000;   // beyond a bound before a wait gives up

// READS
// Every read is one line in one beat, so its R beat is its answer.
struct Read {
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;
  uint64_t accept = 0;
  uint64_t answer = 0;
  uint32_t resp = 0;
  uint32_t cqid = 0;
  uint64_t request = 0;   // D2H Req transfer, which is its first valid cycle while the host keeps ready high
};

class ReadProbe {
 public:
  void attach(Bench &b) {
    reads.clear();
    by_line_.clear();
    for (auto &port : beats) port.clear();
    for (auto &port : open_)
      for (auto &id : port) id.clear();
    for (auto &engine : b.engines) {
      const int port = engine->port();
      engine->on_ar = [this, port](const AxiBurst &burst, uint64_t c) {
        Read r;
        r.port = port;
        r.id = burst.id;
        r.line = burst.addr >> 6;
        r.accept = c;
        open_[port][burst.id & (kAxiIds - 1)].push_back(reads.size());
        by_line_.emplace(r.line, reads.size());
        reads.push_back(r);
      };
      engine->on_r = [this](const AxiR &beat) {
        beats[beat.port].push_back(beat.cycle);
        auto &queue = open_[beat.port][beat.id & (kAxiIds - 1)];
        if (queue.empty()) return;
        Read &r = reads[queue.front()];
        r.answer = beat.cycle;
        r.resp = beat.resp;
        if (beat.last) queue.pop_front();
      };
    }
  }

  static void detach(Bench &b) {
    for (auto &engine : b.engines) {
      engine->on_ar = nullptr;
      engine->on_r = nullptr;
    }
  }

  Read *find(uint64_t line) {
    auto it = by_line_.find(line);
    return it == by_line_.end() ? nullptr : &reads[it->second];
  }

  size_t answered(const std::vector<uint64_t> &lines) {
    size_t n = 0;
    for (uint64_t line : lines) {
      const Read *r = find(line);
      n += r && r->answer;
    }
    return n;
  }

  std::vector<Read> reads;
  std::vector<std::vector<uint64_t>> beats = std::vector<std::vector<uint64_t>>(kPorts);  // R transfers per port

 private:
  std::map<uint64_t, size_t> by_line_;
  std::deque<size_t> open_[kPorts][kAxiIds];
};

using ReadFrame = ProbeFrame<ReadProbe>;

// STEPS
// Slot k reads on port k % 4 with ID k / 4 % 16.
void issue(Bench &b, const std::vector<uint64_t> &lines, int first_slot) {
  for (size_t k = 0; k < lines.size(); ++k) {
    const int slot = first_slot + static_cast<int>(k);
    b.engines[slot % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(slot / kPorts % kAxiIds)));
  }
}

// Waits for the D2H Req of every line and takes its CQID, whose bits 7:6 must name the bank of the line.
bool take_requests(Bench &b, ReadFrame &f, const std::vector<uint64_t> &lines, size_t events_from, const char *what) {
  HostModel &h = b.host;
  auto requests = [&] {
    size_t n = 0;
    for (size_t i = events_from; i < h.events.size(); ++i) n += h.events[i].channel == Link::D2hReq;
    return n;
  };
  if (!b.run_until([&] { return requests() >= lines.size(); }, 4000, what)) return false;
  for (uint64_t line : lines) {
    const LinkEvent *req = directed::first_event(h, events_from, Link::D2hReq, line);
    Read *r = f.probe.find(line);
    if (!req || !r) {
      FAIL(b, "line 0x%llx has no read or no D2H Req", static_cast<unsigned long long>(line));
      continue;
    }
    r->cqid = req->id;
    r->request = req->cycle;
    if (req->opcode != iny::d2h_req::RdAny)
      FAIL(b, "read of line 0x%llx sent D2H Req opcode %u", static_cast<unsigned long long>(line), req->opcode);
    if (req->id >= iny::kCqidReadEnd || static_cast<int>(req->id >> 6) != bank_of(line))
      FAIL(b, "read of line 0x%llx in bank %d took CQID %u", static_cast<unsigned long long>(line), bank_of(line),
           req->id);
  }
  return !b.fatal();
}

// Each SLVERR against the window the bound model gives its read tracker.
void judge_timeouts(Bench &b, ReadFrame &f, const std::vector<uint64_t> &held) {
  std::vector<iny::ReadTimeout> trackers;
  for (uint64_t line : held) {
    const Read *r = f.probe.find(line);
    if (r->resp != iny::axi_resp::SLVERR)
      FAIL(b, "held read of line 0x%llx answered resp %u", static_cast<unsigned long long>(line), r->resp);
    iny::ReadTimeout t;
    t.bank = r->cqid >> 6;
    t.port = r->port;
    t.id = r->id;
    t.accept = r->accept;
    t.valid = r->request;
    t.answer = r->resp == iny::axi_resp::SLVERR ? r->answer : 0;
    trackers.push_back(t);
  }
  const std::vector<iny::ReadTimeoutVerdict> verdicts = iny::judge_read_timeouts(trackers, b.host.ticks(), f.probe.beats);

  struct Tally {
    int count = 0;
    uint32_t sharing = 0;
    uint64_t aged = iny::kNever;   // 8 tick periods after the earliest request
    uint64_t first = iny::kNever, last = 0;
    int64_t least_slack = INT64_MAX;
  };
  Tally banks[kBanks];
  for (size_t i = 0; i < trackers.size(); ++i) {
    const iny::ReadTimeout &t = trackers[i];
    const iny::ReadTimeoutVerdict &v = verdicts[i];
    if (v.early)
      FAIL(b, "read of line 0x%llx (CQID %u) answered SLVERR at %llu, before 7 tick periods ran from its AR at "
           "%llu (%llu)", static_cast<unsigned long long>(held[i]), f.probe.find(held[i])->cqid,
           static_cast<unsigned long long>(t.answer), static_cast<unsigned long long>(t.accept),
           static_cast<unsigned long long>(v.earliest));
    if (v.late)
      FAIL(b, "read of line 0x%llx (CQID %u, bank %u) answered at %llu, request valid at %llu: bound %llu for %u "
           "trackers of the bank on its tick, %llu with R order and port", static_cast<unsigned long long>(held[i]),
           f.probe.find(held[i])->cqid, t.bank, static_cast<unsigned long long>(t.answer),
           static_cast<unsigned long long>(t.valid), static_cast<unsigned long long>(v.latest), v.sharing,
           static_cast<unsigned long long>(v.due));
    Tally &tally = banks[t.bank & 3];
    ++tally.count;
    tally.sharing = std::max(tally.sharing, v.sharing);
    if (v.latest != iny::kNever)
      tally.aged = std::min(tally.aged, v.latest - iny::kTimeoutAnswer - iny::kReadBulkStep * (v.sharing - 1));
    if (!t.answer) continue;
    tally.first = std::min(tally.first, t.answer);
    tally.last = std::max(tally.last, t.answer);
    tally.least_slack = std::min(tally.least_slack, static_cast<int64_t>(v.due) - static_cast<int64_t>(t.answer));
  }
  for (int bank = 0; bank < kBanks; ++bank) {
    const Tally &t = banks[bank];
    if (!t.count) continue;
    printf("%s: bank %d: %d timeouts sharing a tick (at most %u), SLVERR from %llu to %llu (%.1f cycles apart), "
           "the first %lld cycles after 8 tick periods from the earliest request, least slack %lld\n", g_test, bank,
           t.count, t.sharing, static_cast<unsigned long long>(t.first), static_cast<unsigned long long>(t.last),
           t.count > 1 ? double(t.last - t.first) / (t.count - 1) : 0.0,
           static_cast<long long>(t.first) - static_cast<long long>(t.aged), static_cast<long long>(t.least_slack));
  }
}

// TIMEOUT for every held read, lowest CQID recorded, each one an orphan.
void expect_logged(Bench &b, ReadFrame &f, const std::vector<uint64_t> &held) {
  std::vector<iny::Expired> expired;
  for (uint64_t line : held) {
    iny::Expired e;
    e.cqid = f.probe.find(line)->cqid;
    e.line = line;
    expired.push_back(e);
  }
  f.log.tick_timeouts(iny::err_source::ReadTrackers, 0, expired);
  f.log.orphaned(static_cast<int>(held.size()));
  b.run(32);
  expect_log(b, g_test, f.log, "after the timeouts");
}

// The late GOs install the lines and free every orphan.
bool late_answers(Bench &b, ReadFrame &f, const std::vector<uint64_t> &held) {
  HostModel &h = b.host;
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(held.size()));
  expect_log(b, g_test, f.log, "after the late answers");
  return !b.fatal();
}

// With `probe`, a read of the line of the highest CQID is accepted just after the tick that orphans every tracker,
// long before that tracker's TIMEOUT reaches the log. It finds the tracker orphaned, so it must fail before the late
// answers come.
bool run_bulk(Bench &b, const char *name, const std::vector<uint64_t> &held, uint32_t tick, bool probe = false) {
  ReadFrame f;
  begin(b, f, name, kHeldStart);
  HostModel &h = b.host;
  const size_t events_from = h.events.size();
  issue(b, held, 0);
  if (!take_requests(b, f, held, events_from, "the requests of the held reads")) return false;

  // The ticks start once every tracker holds its request, so all of them reach the age limit on one tick.
  set_tick(b, tick);
  const uint64_t bound = 8 * tick + iny::kTimeoutAnswer + iny::kReadBulkStep * (kTrackersPerBank - 1);
  const Read *highest = &f.probe.reads[0];
  for (const Read &r : f.probe.reads)
    if (r.cqid > highest->cqid) highest = &r;
  const uint64_t probe_line = highest->line;
  const uint64_t orphaned_by = iny::read_orphaned_by(h.ticks(), highest->request);
  if (probe) {
    if (!b.run_until([&] { return b.cycle() >= orphaned_by + 8; }, 9 * tick, "the tick that orphans the reads"))
      return false;
    b.engines[(highest->port + 1) % kPorts]->push(read_burst(probe_line, 15));
  }
  if (!b.run_until([&] { return f.probe.answered(held) == held.size(); }, bound + kSettle, "the SLVERR of every held read"))
    return false;
  if (probe) {
    b.run(iny::kTimeoutAnswer);
    const Read *p = nullptr;
    for (const Read &r : f.probe.reads)
      if (r.line == probe_line && r.accept > orphaned_by) p = &r;
    const Read *last = f.probe.find(probe_line);
    if (!p)
      FAIL(b, "the read of line 0x%llx after the tick was not accepted", ull(probe_line));
    else if (!p->answer || p->resp != iny::axi_resp::SLVERR)
      FAIL(b, "read of line 0x%llx (CQID %u) accepted at %llu, after the tick at %llu that orphaned its tracker and "
           "before its TIMEOUT, %s", ull(probe_line), last->cqid, ull(p->accept), ull(orphaned_by),
           p->answer ? "answered OKAY" : "not answered before the late answers");
    else
      printf("%s: read of the line of CQID %u accepted %llu cycles after the orphaning tick, SLVERR at %llu, the "
             "tracker's own SLVERR at %llu\n", g_test, last->cqid, ull(p->accept - orphaned_by), ull(p->answer),
             ull(last->answer));
  }
  judge_timeouts(b, f, held);
  expect_logged(b, f, held);
  if (!late_answers(b, f, held)) return false;
  return wrap_up(b, f);
}

// FILLS BESIDE THE TIMEOUTS
struct Fill {
  uint64_t line = 0;
  size_t record = 0;          // entry in the host's fill log
  uint64_t snoop_at = 0;      // the latest install, 0 until the fill is complete
  bool snooped = false;
};

}  // namespace

// BULK TIMEOUTS
// The host holds the answers of 64 reads of one bank. The ticks start once all 64 requests are out, so every
// tracker of the bank times out on one tick, and each SLVERR must fall inside the window of the bound model,
// 8 tick periods after its request plus 16 and 14 cycles for each of the other 63. A read of the line of the highest
// CQID follows the tick.
bool body_rd_timeout_bank(Bench &b, Rng &) {
  std::vector<uint64_t> held;
  for (int k = 0; k < kTrackersPerBank; ++k) held.push_back(bank_line(kGroup, 1, k, 0));
  return run_bulk(b, "rd_timeout_bank", held, 64, true);
}

// The same with every read tracker of the four banks, four reads on each port and ID, so the model also allows
// for R order within an ID.
bool body_rd_timeout_banks(Bench &b, Rng &) {
  std::vector<uint64_t> held;
  for (int k = 0; k < kTrackersPerBank; ++k)
    for (int bank = 0; bank < kBanks; ++bank) held.push_back(bank_line(kGroup + 1, bank, k, 0));
  return run_bulk(b, "rd_timeout_banks", held, 64);
}

// 48 reads of banks 0 and 1 time out on one tick. Each bank also has 16 fills of other lines, allocated 6 tick
// periods later, that the host answers at random in the 96 cycles from the first SLVERR, so they complete while
// the timeout installs of banks 0 and 1 are due. Banks 2 and 3 get fills at the same times and no timeouts. Each
// fill line is snooped in the first cycle after its latest install, which the snoop-bound model gives as
// 15 + 10 r cycles after its last message while its bank has timeout installs due and 10 + 5 r otherwise. An
// install a few cycles later than that parks the snoop, which then misses the fast-class bound. It goes unseen
// when it is the install that S0 offers as the snoop arrives, because a new snoop lets its own line go first.
bool body_rd_timeout_fills(Bench &b, Rng &rng) {
  constexpr uint32_t kTick = 256;
  constexpr int kHeld = 48;
  constexpr int kFills = 16;
  constexpr uint64_t kFillSpread = 96;
  constexpr int kTimeoutBanks = 2;
  ReadFrame f;
  begin(b, f, "rd_timeout_fills", kHeldStart);
  HostModel &h = b.host;

  std::vector<uint64_t> held;
  for (int k = 0; k < kHeld; ++k)
    for (int bank = 0; bank < kTimeoutBanks; ++bank) held.push_back(bank_line(kGroup + 2, bank, k, 0));
  std::vector<uint64_t> fill_lines;
  for (int k = 0; k < kFills; ++k)
    for (int bank = 0; bank < kBanks; ++bank) fill_lines.push_back(bank_line(kGroup + 2, bank, kHeld + k, 0));

  size_t events_from = h.events.size();
  issue(b, held, 0);
  if (!take_requests(b, f, held, events_from, "the requests of the held reads")) return false;
  set_tick(b, kTick);
  const uint64_t ticks_on = b.cycle();

  // Allocated after the sixth tick, the fills time out 6 tick periods after the held reads at the earliest.
  if (!b.run_until([&] { return b.cycle() >= ticks_on + 6 * kTick + 8; }, 7 * kTick, "the sixth tick period"))
    return false;
  events_from = h.events.size();
  issue(b, fill_lines, static_cast<int>(held.size()));
  if (!take_requests(b, f, fill_lines, events_from, "the requests of the fills")) return false;
  if (f.probe.answered(held)) FAIL(b, "a held read was answered before the fills were requested");

  std::vector<Fill> fills;
  const std::vector<iny::FillRecord> &records = h.fill_records();
  for (uint64_t line : fill_lines) {
    Fill fill;
    fill.line = line;
    for (size_t i = 0; i < records.size(); ++i)
      if (records[i].line == line) fill.record = i;
    fills.push_back(fill);
  }

  if (!b.run_until([&] { return f.probe.answered(held) > 0; }, 3 * kTick + kSettle, "the first SLVERR")) return false;
  const uint64_t first_slverr = b.cycle();
  h.knobs.go_delay = 0;
  h.knobs.data_delay = 0;
  for (size_t n = 0; n < fills.size(); ++n)
    if (!h.release_answer(fills[n].line, first_slverr + rng.below(kFillSpread)))
      FAIL(b, "fill of line 0x%llx was not held", static_cast<unsigned long long>(fills[n].line));

  // Each fill is snooped once its window has closed.
  auto settled = [&] {
    for (const Fill &fill : fills)
      if (!fill.snooped) return false;
    return f.probe.answered(held) == held.size();
  };
  const uint64_t limit = b.cycle() + 8 * kTick;
  while (!settled() && !b.fatal()) {
    if (b.cycle() > limit) {
      FAIL(b, "fills not all snooped or held reads not all answered by cycle %llu",
           static_cast<unsigned long long>(limit));
      return false;
    }
    for (Fill &fill : fills) {
      if (!fill.snoop_at && iny::last_message(records[fill.record]))
        fill.snoop_at = iny::installs_latest(records, h.timeout_dues())[fill.record];
      if (fill.snoop_at && !fill.snooped && b.cycle() >= fill.snoop_at) fill.snooped = h.snoop(fill.line, pick_snoop_op(rng));
    }
    b.step();
  }
  h.knobs.go_delay = -1;
  h.knobs.data_delay = -1;
  if (!b.run_until([&] { return f.probe.answered(fill_lines) == fill_lines.size(); }, 4000, "the R of every fill"))
    return false;
  b.run(200);

  judge_timeouts(b, f, held);

  // the windows the model gave, and the snoops at their ends
  const std::vector<iny::TimeoutDue> dues = h.timeout_dues();
  std::vector<bool> widened_by_timeouts;
  const std::vector<uint64_t> latest = iny::installs_latest(records, dues, &widened_by_timeouts);
  const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
  const std::vector<iny::SnoopRecord> &snoops = h.snoop_records();
  int widened[kBanks] = {}, fast[kBanks] = {};
  uint64_t most_seen[kBanks] = {}, widest[kBanks] = {}, latest_accept[kBanks] = {};
  for (const Fill &fill : fills) {
    const int bank = bank_of(fill.line);
    const iny::FillRecord &r = records[fill.record];
    widened[bank] += widened_by_timeouts[fill.record];
    if (latest[fill.record] != fill.snoop_at)
      FAIL(b, "fill of line 0x%llx: latest install %llu at the end, %llu when it completed",
           static_cast<unsigned long long>(fill.line), static_cast<unsigned long long>(latest[fill.record]),
           static_cast<unsigned long long>(fill.snoop_at));
    size_t s = snoops.size();
    for (size_t i = 0; i < snoops.size(); ++i)
      if (snoops[i].line == fill.line && snoops[i].accept > iny::last_message(r)) s = i;
    if (s == snoops.size() || !verdicts[s].judged) {
      FAIL(b, "snoop of fill line 0x%llx not answered", static_cast<unsigned long long>(fill.line));
      continue;
    }
    const iny::SnoopVerdict &v = verdicts[s];
    if (v.cls != iny::SnoopClass::Fast)
      FAIL(b, "snoop of fill line 0x%llx accepted at %llu, latest install %llu, judged %s", 
           static_cast<unsigned long long>(fill.line), static_cast<unsigned long long>(snoops[s].accept),
           static_cast<unsigned long long>(latest[fill.record]), iny::snoop_class_name(v.cls));
    fast[bank] += v.cls == iny::SnoopClass::Fast;
    most_seen[bank] = std::max(most_seen[bank], v.fast_seen);
    widest[bank] = std::max(widest[bank], latest[fill.record] - iny::last_message(r));
    latest_accept[bank] = std::max(latest_accept[bank], snoops[s].accept - latest[fill.record]);
  }
  for (int bank = 0; bank < kBanks; ++bank) {
    printf("%s: bank %d: %d fills, %d with the window widened by timeout installs, widest %llu cycles, %d snoops "
           "after the window judged fast, accepted at most %llu cycles after it, at most %llu counted cycles\n",
           g_test, bank, kFills, widened[bank], static_cast<unsigned long long>(widest[bank]), fast[bank],
           static_cast<unsigned long long>(latest_accept[bank]), static_cast<unsigned long long>(most_seen[bank]));
    if (bank < kTimeoutBanks && widened[bank] < kFills / 2)
      FAIL(b, "bank %d: only %d of %d fills completed while timeout installs were due", bank, widened[bank], kFills);
    if (bank >= kTimeoutBanks && widened[bank])
      FAIL(b, "bank %d has no timeouts, yet %d fill windows were widened", bank, widened[bank]);
  }

  expect_logged(b, f, held);
  if (!late_answers(b, f, held)) return false;
  return wrap_up(b, f);
}

namespace {

// FIRST-ERROR TIES
// The H2D input passes its events to the log one a cycle, in the order the messages were accepted, and messages of
// one cycle in the order H2D Rsp lane 0, lane 1, H2D Data. The record therefore takes the message accepted first,
// whatever the classes. The model sees each event at its transfer cycle times four plus its place in that order.
constexpr uint64_t kGroupTie = 0xA9;

enum TieKind : int { kTieFreeFree, kTieFreeDrop, kTieDropFree, kTieRspData, kTieKinds };

const char *tie_kind_name(int kind) {
  static const char *names[] = {"free CQIDs on both lanes", "free CQID on lane 0, illegal drop on lane 1",
                                "illegal drop on lane 0, free CQID on lane 1", "free CQIDs on lane 0 and H2D Data"};
  return names[kind];
}

uint64_t arrival(uint64_t cycle, int place) { return cycle * 4 + static_cast<uint64_t>(place); }

// Returns whether the two messages met in one cycle.
bool tie_round(Bench &b, Frame &f, Rng &rng, int round, int kind, bool *met) {
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  h.knobs.h2d_rsp_stall = h.knobs.h2d_data_stall = 0.0;

  // a busy RdAny for the drops
  uint32_t busy = 0;
  uint64_t busy_line = 0;
  const size_t ops_from = f.probe.ops.size();
  if (kind == kTieFreeDrop || kind == kTieDropFree) {
    busy_line = bank_line(kGroupTie, round % 4, 24 + round, 0);
    const size_t from = h.events.size();
    h.knobs.hold_answers = true;
    b.engines[round % kPorts]->push(read_burst(busy_line, 11));
    const LinkEvent *request = nullptr;
    if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, busy_line)) != nullptr; }, 3000,
                     "the held RdAny"))
      return false;
    busy = request->id;
  }
  const uint32_t free_a = (busy + 64 + static_cast<uint32_t>(rng.below(64))) % iny::kCqidReadEnd;
  const uint32_t free_b = iny::kCqidWriteBase + static_cast<uint32_t>(rng.below(68));

  b.run(40);
  clear_log(b, f.log);
  const size_t from = h.events.size();
  struct Sent {
    uint32_t cqid;
    int cls;
    uint64_t line;
    Link channel;
  };
  std::vector<Sent> sent;
  switch (kind) {
    case kTieFreeFree: {
      const bool low_first = (round / kTieKinds) & 1;
      const uint32_t first = low_first ? free_a : free_b, second = low_first ? free_b : free_a;
      h.send_raw_rsp(iny::h2d_rsp::GO, first, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, second, iny::go_state::I, 0);
      sent = {{first, err_class::IllegalMessage, 0, Link::H2dRsp}, {second, err_class::IllegalMessage, 0, Link::H2dRsp}};
      break;
    }
    case kTieFreeDrop:
      h.send_raw_rsp(iny::h2d_rsp::ExtCmp, free_b, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, busy, iny::go_state::I, 0);
      sent = {{free_b, err_class::IllegalMessage, 0, Link::H2dRsp}, {busy, err_class::IllegalDrop, busy_line, Link::H2dRsp}};
      break;
    case kTieDropFree:
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, busy, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO, free_a, iny::go_state::S, 0);
      sent = {{busy, err_class::IllegalDrop, busy_line, Link::H2dRsp}, {free_a, err_class::IllegalMessage, 0, Link::H2dRsp}};
      break;
    default: {
      uint8_t junk[kLineBytes];
      for (int i = 0; i < kLineBytes; ++i) junk[i] = static_cast<uint8_t>(rng.next());
      h.send_raw_data(free_a, junk, false);
      h.send_raw_rsp(iny::h2d_rsp::GO, free_b, iny::go_state::E, 0);
      sent = {{free_b, err_class::IllegalMessage, 0, Link::H2dRsp}, {free_a, err_class::IllegalMessage, 0, Link::H2dData}};
      break;
    }
  }
  if (!b.run_until([&] { return h.events.size() >= from + 2; }, 200, "the two messages")) return false;

  // the order of acceptance at the ports
  std::vector<std::pair<uint64_t, size_t>> order;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    for (size_t n = 0; n < sent.size(); ++n)
      if (e.channel == sent[n].channel && e.id == sent[n].cqid) order.push_back({e.cycle, n});
  }
  if (order.size() != 2) {
    FAIL(b, "tie round %d (%s): %zu of the two messages seen", round, tie_kind_name(kind), order.size());
    return false;
  }
  *met = order[0].first == order[1].first;
  for (size_t k = 0; k < order.size(); ++k) {
    const Sent &m = sent[order[k].second];
    // lane 0 before lane 1, and H2D Rsp before H2D Data, in one cycle
    const int place = static_cast<int>(order[k].second);
    f.log.event(m.cls, arrival(order[k].first, place), m.cqid, false, m.line, iny::err_source::H2dInput);
  }
  b.run(40);
  const std::string when = "tie round " + std::to_string(round) + ", " + tie_kind_name(kind) +
                           (*met ? ", one cycle" : ", two cycles");
  expect_log(b, g_test, f.log, when.c_str());

  // the drop changed nothing, so the held RdAny completes
  release_all(b);
  if (!settle(b, 20000, "the held read")) return false;
  expect_okay(b, f, ops_from, when.c_str());
  return !b.fatal();
}

// TIMEOUTS ON ONE TICK
// Trackers allocated while TIMEOUT_TICK is 0 keep age 0, so all of them time out on the first eighth tick once it is
// written. A part of the first batch is answered before the second batch is issued, so the second batch reuses
// freed CQIDs and the CQID order differs from the allocation order.
constexpr uint64_t kGroupTick = 0xAA;

struct Issued {
  int port;
  AxiBurst burst;
};

struct TickCase {
  const char *what;
  uint64_t source;
  uint32_t tick;
  bool writes_only;  // the host answers reads and holds write-tracker requests
  std::vector<Issued> first;
  int retire = 0;
  std::vector<Issued> second;
};

struct TickResult {
  int held = 0;
  int on_tick = 0;
  uint32_t recorded = 0;
  uint32_t expected = 0;
};

int g_serial = 0;

// A line no earlier step has touched.
uint64_t fresh_line(int bank) {
  const int n = g_serial++;
  return bank_line(kGroupTick, bank, n % 64, 1 + n / 64);
}

uint64_t line_of(const Issued &op) { return op.burst.addr >> 6; }

uint32_t first_id(const iny::LogRegisters &r) {
  return (r.first_class & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
}

bool wait_requests(Bench &b, size_t from, const std::vector<Issued> &ops, const char *what) {
  return b.run_until([&] {
    for (const Issued &op : ops)
      if (!first_event(b.host, from, Link::D2hReq, line_of(op))) return false;
    return true;
  },
                     4000, what);
}

// Operations since `from` on the given lines, answered SLVERR within half a tick of the first such answer.
int count_on_tick(Bench &b, const Frame &f, size_t from, const std::vector<uint64_t> &lines, bool write,
                  uint32_t tick, const char *what) {
  uint64_t first = ~0ull;
  std::vector<const Op *> ops;
  for (uint64_t line : lines) {
    const Op *op = f.probe.find(write, line, from);
    if (!op || !op->answered || op->resp != iny::axi_resp::SLVERR) {
      FAIL(b, "%s: operation on line 0x%llx %s", what, ull(line),
           !op || !op->answered ? "not answered" : "answered OKAY, expected SLVERR from its timeout");
      continue;
    }
    ops.push_back(op);
    first = std::min(first, op->answer);
  }
  int n = 0;
  for (const Op *op : ops) n += op->answer - first < tick / 2;
  return n;
}

void report_tick(Bench &b, const char *what, const TickResult &r, const std::vector<iny::Expired> &order) {
  constexpr size_t kShown = 12;
  std::string cqids;
  for (size_t n = 0; n < order.size() && n < kShown; ++n)
    cqids += (n ? " " : "") + (order[n].bound ? std::to_string(order[n].cqid) : std::string("unbound"));
  if (order.size() > kShown) cqids += " and " + std::to_string(order.size() - kShown) + " more";
  printf("%s: %s: %d of %d trackers timed out on one tick (logged order %s), ERR_FIRST ID %u, expected %u\n",
         g_test, what, r.on_tick, r.held, cqids.c_str(), r.recorded, r.expected);
  if (r.on_tick < r.held) FAIL(b, "%s: %d of %d trackers timed out on one tick", what, r.on_tick, r.held);
  if (r.on_tick < 2) FAIL(b, "%s: fewer than two trackers timed out on one tick, so no tie was checked", what);
}

bool tick_case(Bench &b, Frame &f, Rng &rng, const TickCase &c, TickResult *out) {
  HostModel &h = b.host;
  const bool write = c.first.front().burst.write;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  (c.writes_only ? h.knobs.hold_writes : h.knobs.hold_answers) = true;

  // first batch, then a part of it answered
  for (const Issued &op : c.first) b.engines[op.port]->push(op.burst);
  if (!wait_requests(b, from, c.first, "the first batch of requests")) return false;
  std::vector<Issued> held = c.first;
  std::vector<uint64_t> retired;
  for (int n = 0; n < c.retire; ++n) {
    // the lowest CQID goes first, so a tracker of the second batch is likely to take it
    size_t pick = rng.below(held.size());
    if (n == 0)
      for (size_t k = 0; k < held.size(); ++k)
        if (first_event(h, from, Link::D2hReq, line_of(held[k]))->id <
            first_event(h, from, Link::D2hReq, line_of(held[pick]))->id)
          pick = k;
    retired.push_back(line_of(held[pick]));
    h.release_answer(retired.back(), b.cycle());
    held.erase(held.begin() + static_cast<std::ptrdiff_t>(pick));
  }
  if (!b.run_until([&] {
        for (uint64_t line : retired) {
          const Op *op = f.probe.find(write, line, ops_from);
          if (!op || !op->answered) return false;
        }
        return true;
      },
                   6000, "the answered part of the first batch"))
    return false;
  for (uint64_t line : retired) {
    const Op *op = f.probe.find(write, line, ops_from);
    if (op->resp != iny::axi_resp::OKAY)
      FAIL(b, "%s: answered operation on line 0x%llx failed", c.what, ull(line));
  }

  // second batch
  b.run(32);
  const size_t second_from = h.events.size();
  for (const Issued &op : c.second) b.engines[op.port]->push(op.burst);
  if (!wait_requests(b, second_from, c.second, "the second batch of requests")) return false;
  held.insert(held.end(), c.second.begin(), c.second.end());

  // the tick
  b.run(200);
  clear_log(b, f.log);
  set_tick(b, c.tick);
  const uint64_t ticking = b.cycle();
  std::vector<uint64_t> lines;
  for (const Issued &op : held) lines.push_back(line_of(op));
  if (!b.run_until([&] {
        for (uint64_t line : lines) {
          const Op *op = f.probe.find(write, line, ops_from);
          if (!op || !op->answered) return false;
        }
        return true;
      },
                   9 * c.tick + 600, "the timeouts"))
    return false;
  set_tick(b, 0);
  b.run(40);

  std::vector<iny::Expired> trackers;
  for (uint64_t line : lines) {
    const LinkEvent *request = first_event(h, from, Link::D2hReq, line);
    trackers.push_back({request->id, true, line});
  }
  const std::vector<iny::Expired> order = f.log.tick_timeouts(c.source, ticking, trackers);
  f.log.orphaned(static_cast<int>(trackers.size()));
  out->held = static_cast<int>(trackers.size());
  out->on_tick = count_on_tick(b, f, ops_from, lines, write, c.tick, c.what);
  out->expected = order.front().cqid;
  out->recorded = first_id(read_log(b));
  report_tick(b, c.what, *out, order);
  expect_log(b, g_test, f.log, c.what);

  // the late answers free the orphans
  clear_log(b, f.log);
  release_all(b);
  if (!settle(b, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(trackers.size()));
  expect_log(b, g_test, f.log, (std::string(c.what) + ", after the late answers").c_str());
  return !b.fatal();
}

// Two to four banks take one to three read misses each. The CQIDs of one tick then span the banks and several
// trackers of one bank.
TickCase read_case(Rng &rng) {
  TickCase c{"read trackers", iny::err_source::ReadTrackers, 300, false, {}, 0, {}};
  std::vector<int> banks = {0, 1, 2, 3};
  for (int n = 3; n > 0; --n) std::swap(banks[n], banks[rng.below(n + 1)]);
  banks.resize(2 + rng.below(3));
  int n = 0;
  auto add = [&](std::vector<Issued> &batch, int bank) {
    batch.push_back({n % kPorts, read_burst(fresh_line(bank), static_cast<uint8_t>(4 + n / kPorts))});
    ++n;
  };
  for (int bank : banks)
    for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.first, bank);
  c.retire = static_cast<int>(rng.below(c.first.size()));
  for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.second, banks[rng.below(banks.size())]);
  return c;
}

// Three or four CLFlush writes of lines in I, one or two of them answered, then as many more as there are free
// CLFlush trackers.
TickCase clflush_case(Rng &rng) {
  TickCase c{"CLFlush trackers", iny::err_source::ClflushTrackers, 300, false, {}, 0, {}};
  const int first = 3 + static_cast<int>(rng.below(2));
  for (int n = 0; n < first; ++n)
    c.first.push_back({n % kPorts, write_of(rng, fresh_line(static_cast<int>(rng.below(4))), 8,
                                            iny::write_class::Flush)});
  c.retire = 1 + static_cast<int>(rng.below(2));
  const int second = 1 + static_cast<int>(rng.below(4 - first + c.retire));
  for (int n = 0; n < second; ++n)
    c.second.push_back({(first + n) % kPorts, write_of(rng, fresh_line(static_cast<int>(rng.below(4))), 9,
                                                       iny::write_class::Flush)});
  return c;
}

// Three to six strong and weak writes, full and partial, some of them answered, then one to three more.
TickCase write_case(Rng &rng) {
  TickCase c{"write trackers", iny::err_source::WriteTrackers, 512, true, {}, 0, {}};
  int n = 0;
  auto add = [&](std::vector<Issued> &batch) {
    const uint32_t cls = rng.below(2) ? iny::write_class::Strong : iny::write_class::Weak;
    const uint64_t line = fresh_line(static_cast<int>(rng.below(4)));
    batch.push_back({n % kPorts, write_of(rng, line, static_cast<uint8_t>(n / kPorts), cls, rng.below(2) != 0)});
    ++n;
  };
  for (int k = 3 + static_cast<int>(rng.below(4)); k > 0; --k) add(c.first);
  c.retire = 1 + static_cast<int>(rng.below(c.first.size() - 1));
  for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.second);
  return c;
}

// BOUND AND UNBOUND WRITE TRACKERS
// Full strong writes beyond the 64 write CQIDs leave trackers that hold no CQID. The host holds every write
// answer, so the 64 bound ones stay bound.
constexpr uint32_t kWriteTick = 1024;
constexpr int kWriteCqids = 64;

uint64_t w_beats(const Bench &b) {
  uint64_t w = 0;
  for (const auto &engine : b.engines) w += engine->stats.w;
  return w;
}

// Pushes full strong writes and waits for every W beat and the allocation allowance after it.
bool push_strong(Bench &b, Rng &rng, int count, std::vector<uint64_t> *lines) {
  const uint64_t before = w_beats(b);
  for (int n = 0; n < count; ++n) {
    lines->push_back(fresh_line((n / kPorts) % 4));
    const uint8_t id = static_cast<uint8_t>((n / kPorts) % kAxiIds);
    b.engines[n % kPorts]->push(write_of(rng, lines->back(), id, iny::write_class::Strong));
  }
  if (!b.run_until([&] { return w_beats(b) >= before + static_cast<uint64_t>(count); }, 6000, "the W beats"))
    return false;
  b.run(200);
  return true;
}

bool all_answered(const Frame &f, size_t from, const std::vector<uint64_t> &lines) {
  for (uint64_t line : lines) {
    const Op *op = f.probe.find(true, line, from);
    if (!op || !op->answered) return false;
  }
  return true;
}

// Eight strong writes, four of them answered, so the writes pushed next take the freed CQIDs out of order. The
// four still held are added to the lines.
bool churn_strong(Bench &b, Frame &f, Rng &rng, std::vector<uint64_t> *lines) {
  HostModel &h = b.host;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> pushed;
  if (!push_strong(b, rng, 8, &pushed)) return false;
  if (!b.run_until([&] {
        for (uint64_t line : pushed)
          if (!first_event(h, from, Link::D2hReq, line)) return false;
        return true;
      },
                   4000, "the eight write requests"))
    return false;
  std::vector<uint64_t> answered;
  for (int n = 0; n < 4; ++n) {
    const size_t pick = rng.below(pushed.size());
    answered.push_back(pushed[pick]);
    h.release_answer(pushed[pick], b.cycle());
    pushed.erase(pushed.begin() + static_cast<std::ptrdiff_t>(pick));
  }
  if (!b.run_until([&] { return all_answered(f, ops_from, answered); }, 6000, "the four answered writes"))
    return false;
  lines->insert(lines->end(), pushed.begin(), pushed.end());
  b.run(32);
  return true;
}

size_t with_request(const HostModel &h, size_t from, const std::vector<uint64_t> &lines) {
  size_t n = 0;
  for (uint64_t line : lines) n += first_event(h, from, Link::D2hReq, line) != nullptr;
  return n;
}

std::vector<iny::Expired> expired_writes(const HostModel &h, size_t from, const std::vector<uint64_t> &lines) {
  std::vector<iny::Expired> list;
  for (uint64_t line : lines) {
    const LinkEvent *request = first_event(h, from, Link::D2hReq, line);
    list.push_back({request ? request->id : 0, request != nullptr, line});
  }
  return list;
}

// The held requests are answered, every unbound tracker then takes a CQID and sends its request once, and the
// orphans leave ORPHAN_COUNT.
bool free_writes(Bench &b, Frame &f, const std::vector<uint64_t> &unbound, int orphans, const char *what) {
  HostModel &h = b.host;
  clear_log(b, f.log);
  const size_t late_from = h.events.size();
  release_all(b);
  if (!settle(b, 60000, "the late write answers")) return false;
  b.run(32);
  for (uint64_t line : unbound) {
    const size_t sent = events_of(h, late_from, Link::D2hReq, line, iny::d2h_req::ItoMWr).size();
    if (sent != 1) FAIL(b, "%s: timed-out write without a CQID on line 0x%llx sent %zu requests once CQIDs were free",
                        what, ull(line), sent);
  }
  f.log.orphan_freed(orphans);
  expect_log(b, g_test, f.log, (std::string(what) + ", after the late answers").c_str());
  return !b.fatal();
}

// 64 bound and 4 to 8 unbound write trackers time out on one tick. The lowest bound CQID is recorded.
bool mixed_tick(Bench &b, Frame &f, Rng &rng, TickResult *out) {
  HostModel &h = b.host;
  const char *what = "bound and unbound write trackers";
  h.knobs.hold_writes = true;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> lines;
  if (!churn_strong(b, f, rng, &lines) ||
      !push_strong(b, rng, kWriteCqids + static_cast<int>(rng.below(5)), &lines))
    return false;
  if (!b.run_until([&] { return with_request(h, from, lines) >= static_cast<size_t>(kWriteCqids); }, 4000,
                   "the 64 write requests"))
    return false;
  b.run(100);
  const std::vector<iny::Expired> trackers = expired_writes(h, from, lines);
  std::vector<uint64_t> unbound;
  for (const iny::Expired &t : trackers)
    if (!t.bound) unbound.push_back(t.line);
  if (lines.size() - unbound.size() != static_cast<size_t>(kWriteCqids))
    FAIL(b, "%s: %zu of %zu strong writes sent a request, expected %d", what, lines.size() - unbound.size(),
         lines.size(), kWriteCqids);

  clear_log(b, f.log);
  set_tick(b, kWriteTick);
  const uint64_t ticking = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, lines); }, 9 * kWriteTick + 800, "the write timeouts"))
    return false;
  set_tick(b, 0);
  b.run(40);

  const std::vector<iny::Expired> order = f.log.tick_timeouts(iny::err_source::WriteTrackers, ticking, trackers);
  f.log.orphaned(static_cast<int>(trackers.size()));
  out->held = static_cast<int>(trackers.size());
  out->on_tick = count_on_tick(b, f, ops_from, lines, true, kWriteTick, what);
  out->expected = order.front().bound ? order.front().cqid : iny::kUnboundId;
  out->recorded = first_id(read_log(b));
  report_tick(b, what, *out, order);
  expect_log(b, g_test, f.log, what);
  return free_writes(b, f, unbound, out->held, what);
}

// 64 bound trackers are aged four or five ticks before 2 to 6 unbound ones are allocated, so the bound ones time
// out three or four ticks ahead of the unbound ones. The second tick has only unbound trackers, and records
// ID 4095 with the line of one of them.
bool unbound_tick(Bench &b, Frame &f, Rng &rng, TickResult *bound_out, TickResult *unbound_out) {
  HostModel &h = b.host;
  h.knobs.hold_writes = true;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> bound_lines, unbound_lines;
  if (!churn_strong(b, f, rng, &bound_lines) || !push_strong(b, rng, kWriteCqids - 4, &bound_lines)) return false;
  if (!b.run_until([&] { return with_request(h, from, bound_lines) == bound_lines.size(); }, 4000,
                   "the 64 write requests"))
    return false;
  set_tick(b, kWriteTick);
  b.run(4 * kWriteTick + kWriteTick / 2);
  set_tick(b, 0);
  if (!push_strong(b, rng, 2 + static_cast<int>(rng.below(5)), &unbound_lines)) return false;
  if (with_request(h, from, unbound_lines) != 0)
    FAIL(b, "a strong write sent its request while every write CQID was held");

  // the bound trackers
  const char *bound_what = "bound write trackers aged ahead";
  clear_log(b, f.log);
  set_tick(b, kWriteTick);
  const uint64_t ticking = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, bound_lines); }, 5 * kWriteTick + 800,
                   "the timeouts of the bound writes"))
    return false;
  b.run(40);
  for (uint64_t line : unbound_lines)
    if (const Op *op = f.probe.find(true, line, ops_from); op && op->answered)
      FAIL(b, "write to line 0x%llx without a CQID timed out with the aged trackers", ull(line));
  const std::vector<iny::Expired> bound = expired_writes(h, from, bound_lines);
  const std::vector<iny::Expired> order = f.log.tick_timeouts(iny::err_source::WriteTrackers, ticking, bound);
  f.log.orphaned(static_cast<int>(bound.size()));
  bound_out->held = static_cast<int>(bound.size());
  bound_out->on_tick = count_on_tick(b, f, ops_from, bound_lines, true, kWriteTick, bound_what);
  bound_out->expected = order.front().cqid;
  bound_out->recorded = first_id(read_log(b));
  report_tick(b, bound_what, *bound_out, order);
  expect_log(b, g_test, f.log, bound_what);

  // the unbound trackers, on a later tick
  const char *unbound_what = "unbound write trackers";
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();
  const uint64_t later = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, unbound_lines); }, 6 * kWriteTick + 800,
                   "the timeouts of the unbound writes"))
    return false;
  set_tick(b, 0);
  b.run(40);
  std::vector<iny::Expired> unbound;
  for (uint64_t line : unbound_lines) unbound.push_back({0, false, line});
  f.log.orphaned(static_cast<int>(unbound.size()));

  // the order among unbound trackers is not specified, so any of them may be recorded
  const iny::LogRegisters seen = read_log(b);
  std::vector<iny::ErrorLogModel> candidates;
  std::vector<iny::Expired> logged;
  for (size_t k = 0; k < unbound.size(); ++k) {
    std::vector<iny::Expired> rotated = unbound;
    std::rotate(rotated.begin(), rotated.begin() + static_cast<std::ptrdiff_t>(k), rotated.end());
    candidates.push_back(f.log);
    logged = candidates.back().tick_timeouts(iny::err_source::WriteTrackers, later, rotated);
  }
  unbound_out->held = static_cast<int>(unbound.size());
  unbound_out->on_tick = count_on_tick(b, f, ops_from, unbound_lines, true, kWriteTick, unbound_what);
  unbound_out->expected = iny::kUnboundId;
  unbound_out->recorded = first_id(seen);
  report_tick(b, unbound_what, *unbound_out, logged);
  bool matched = false;
  for (size_t k = 0; k < candidates.size() && !matched; ++k)
    if (!iny::ErrorLogModel::differs(candidates[k].registers(), seen, nullptr)) {
      matched = true;
      f.log = candidates[k];
    }
  if (!matched) {
    FAIL(b, "%s: the log matches none of the %zu unbound trackers", unbound_what, unbound.size());
    print_log(g_test, "expected one of", candidates[0].registers());
    print_log(g_test, "seen", seen);
    f.log = candidates[0];
  }
  return free_writes(b, f, unbound_lines, bound_out->held + unbound_out->held, unbound_what);
}

}  // namespace

// FIRST-ERROR TIES
// Two illegal H2D messages of one class in one cycle, on both H2D Rsp lanes and on H2D Rsp and Data, and an
// illegal drop for a held RdAny beside an illegal message for a free CQID on the other lane, in both lane orders.
// ERR_FIRST must hold the message accepted first, lane 0 ahead of lane 1 ahead of H2D Data. Then read trackers
// of several banks and CLFlush trackers time out on one tick, and ERR_FIRST must hold the lowest CQID.
bool body_err_first_tie(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "err_first_tie", kSettingsEnd);
  int round = 0, met = 0;
  for (int repeat = 0; repeat < 2; ++repeat)
    for (int kind = 0; kind < kTieKinds; ++kind) {
      bool one_cycle = false;
      if (!tie_round(b, f, rng, round++, kind, &one_cycle)) return false;
      met += one_cycle;
    }
  if (met == 0) FAIL(b, "no pair of messages met in one cycle, so no tie was checked");

  std::string ticks;
  for (int k = 0; k < 5; ++k) {
    const TickCase c = k < 3 ? read_case(rng) : clflush_case(rng);
    TickResult r;
    if (!tick_case(b, f, rng, c, &r)) return false;
    ticks += std::string(ticks.empty() ? "" : ", ") + (k < 3 ? "read " : "CLFlush ") + std::to_string(r.recorded) +
             "/" + std::to_string(r.expected);
  }
  printf("%s: %d message pairs, %d in one cycle; ticks recorded/expected CQID %s\n", g_test, round, met,
         ticks.c_str());
  return wrap_up(b, f);
}

// WRITE TRACKERS THAT TIME OUT ON ONE TICK
// Strong and weak writes whose requests the host holds time out on one tick, and ERR_FIRST must hold the lowest
// CQID. With more writes than write CQIDs, the bound trackers must be recorded ahead of the unbound ones of the
// same tick, and a tick of unbound trackers alone must record ID 4095.
bool body_wr_timeout_tie(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "wr_timeout_tie", kSettingsEnd);
  std::string ticks;
  auto note = [&](const char *what, const TickResult &r) {
    ticks += std::string(ticks.empty() ? "" : ", ") + what + " " + std::to_string(r.recorded) + "/" +
             std::to_string(r.expected);
  };
  for (int k = 0; k < 2; ++k) {
    TickResult r;
    if (!tick_case(b, f, rng, write_case(rng), &r)) return false;
    note("bound", r);
  }
  TickResult mixed, aged, later;
  if (!mixed_tick(b, f, rng, &mixed)) return false;
  note("mixed", mixed);
  if (!unbound_tick(b, f, rng, &aged, &later)) return false;
  note("aged", aged);
  note("unbound", later);
  printf("%s: ticks recorded/expected ID %s\n", g_test, ticks.c_str());
  return wrap_up(b, f);
}

// WRITE TIMEOUTS IN BULK
// 48 strong and 16 weak writes are issued within one tick period while the host holds every write-class
// answer, so they time out together. Each write answers SLVERR inside the timeout window, TIMEOUT counts 64,
// and ORPHAN_COUNT reads 64. The late answers then free every orphan and each line reaches host memory once.
bool body_write_timeout_bulk(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "write_timeout_bulk", kTickEnd);
  HostModel &h = b.host;
  constexpr uint32_t kTick = 256;
  // two cycles for every other write tracker timing out on the same tick
  constexpr uint64_t kBound = 8 * kTick + 16 + 2 * 63 + kAnswerSlack;
  set_tick(b, kTick);
  h.knobs.hold_writes = true;
  const size_t events_from = h.events.size();
  std::map<uint64_t, std::vector<uint8_t>> written;
  for (int n = 0; n < 64; ++n) {
    const uint64_t line = fresh(0x35, n);
    AxiBurst w = line_burst(rng, true, line, 1, static_cast<uint8_t>(n / kPorts), n < 48 ? 2 : 1);
    written[line].assign(w.beats[0].data, w.beats[0].data + kLineBytes);
    b.engines[n % kPorts]->push(w);
  }
  if (!b.run_until([&] { return f.probe.answered() == 64; }, 10 * kTick + 2000, "the 64 write answers"))
    return false;

  std::map<uint32_t, uint64_t> cqid_line;
  uint64_t first_valid = ~0ull, last_valid = 0;
  for (const Op &op : f.probe.ops) {
    const LinkEvent *req = first_event(h, events_from, Link::D2hReq, op.line);
    if (!req) {
      FAIL(b, "write to line 0x%llx never sent its request", static_cast<unsigned long long>(op.line));
      continue;
    }
    cqid_line[req->id] = op.line;
    first_valid = std::min(first_valid, req->cycle);
    last_valid = std::max(last_valid, req->cycle);
    if (op.resp != iny::axi_resp::SLVERR)
      FAIL(b, "timed-out write to line 0x%llx answered OKAY", static_cast<unsigned long long>(op.line));
    if (op.answer < op.accept + 7 * kTick)
      FAIL(b, "write to line 0x%llx answered %llu cycles after its AW, a timeout needs %u",
           static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.answer - op.accept),
           7 * kTick);
    if (op.answer > req->cycle + kBound)
      FAIL(b, "write to line 0x%llx answered %llu cycles after its request was valid, bound %llu",
           static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.answer - req->cycle),
           static_cast<unsigned long long>(kBound));
  }
  printf("%s: 64 requests valid from %llu to %llu, answers from %llu to %llu\n", g_test,
         static_cast<unsigned long long>(first_valid), static_cast<unsigned long long>(last_valid),
         static_cast<unsigned long long>(f.probe.ops.front().answer),
         static_cast<unsigned long long>(f.probe.ops.back().answer));
  if (cqid_line.size() != 64) FAIL(b, "%zu distinct write CQIDs for 64 requests", cqid_line.size());

  // The record takes one of the trackers that timed out on the first tick. The order among trackers that time
  // out in one cycle is not specified, so the model is given the one the block recorded when it is a candidate.
  b.run(8);
  const uint32_t first = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  const uint32_t recorded = (first & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
  auto pick = cqid_line.find(recorded);
  if (pick == cqid_line.end()) {
    FAIL(b, "ERR_FIRST_CLASS ID %u is none of the timed-out write CQIDs", recorded);
    pick = cqid_line.begin();
  }
  f.log.event(err_class::Timeout, 0, pick->first, false, pick->second);
  for (const auto &entry : cqid_line)
    if (entry.first != pick->first) f.log.event(err_class::Timeout, 0, entry.first, false, entry.second);
  f.log.orphaned(static_cast<int>(cqid_line.size()));
  expect_log(b, g_test, f.log, "after the timeouts");

  // operations on orphaned lines fail at once
  for (int n = 0; n < 4; ++n) {
    const uint64_t line = fresh(0x35, n * 7);
    const size_t at = f.probe.ops.size();
    b.engines[n]->push(n % 2 ? read_burst(line, 15) : line_burst(rng, true, line, 1, 15, 0));
    if (!b.run_until([&] { return f.probe.ops.size() > at && f.probe.ops[at].answered; }, kAtOnce,
                     "the answer to an operation on an orphaned line"))
      return false;
    if (f.probe.ops[at].resp != iny::axi_resp::SLVERR)
      FAIL(b, "operation on orphaned line 0x%llx answered OKAY", static_cast<unsigned long long>(line));
  }

  // late answers
  const size_t late_from = h.events.size();
  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(cqid_line.size()));
  expect_log(b, g_test, f.log, "after the late answers");
  int landed = 0;
  for (const auto &entry : written) {
    const auto pulls = events_of(h, late_from, Link::D2hData, entry.first, 0);
    if (pulls.size() != 1 || pulls.front()->bogus || !same(pulls.front()->data, entry.second)) {
      FAIL(b, "line 0x%llx: %zu pull data messages after the late answer, expected one with the written line",
           static_cast<unsigned long long>(entry.first), pulls.size());
      continue;
    }
    uint8_t memory[kLineBytes];
    h.line(entry.first, memory);
    if (!same(memory, entry.second))
      FAIL(b, "host memory of line 0x%llx is not the written line", static_cast<unsigned long long>(entry.first));
    else
      ++landed;
  }
  printf("%s: %d of 64 late pulls reached host memory\n", g_test, landed);
  return wrap_up(b, f);
}

// LATE FILL OF AN ORPHAN AMONG TIMEOUT INSTALLS
// Ten reads of bank 0 time out on one tick. The highest of their trackers gets a late GO-E and H2D Data 2 to 200
// cycles after the tick, and eight other fills of the bank complete right behind it. A timed-out tracker joins the
// install order only once S0 has taken its timeout install, which is before its SLVERR, so the fills behind it keep
// the windows the snoop-bound model gives them, and the late fill installs within 15 + 10 r cycles of the later of
// its last message and its SLVERR. Every line is snooped just after its window and must meet the fast-class bound.
bool body_rd_timeout_late_fill(Bench &b, Rng &rng) {
  constexpr uint32_t kTick = 64;
  constexpr int kHeld = 10;
  constexpr int kBehind = 8;
  const int delays[] = {2, 6, 12, 25, 50, 100, 200};
  ReadFrame f;
  begin(b, f, "rd_timeout_late_fill", kHeldStart);
  HostModel &h = b.host;
  int serial = 0, slot = 0;
  auto next_line = [&] {
    const int n = serial++;
    return bank_line(kGroup + 3, 0, n % 64, 1 + n / 64);
  };

  for (int round = 0; round < static_cast<int>(sizeof delays / sizeof delays[0]) && !b.fatal(); ++round) {
    std::vector<uint64_t> held, behind;
    for (int k = 0; k < kHeld; ++k) held.push_back(next_line());
    for (int k = 0; k < kBehind; ++k) behind.push_back(next_line());
    h.knobs.hold_answers = true;
    size_t events_from = h.events.size();
    issue(b, held, slot);
    slot += kHeld;
    if (!take_requests(b, f, held, events_from, "the requests of the held reads")) return false;
    set_tick(b, kTick);
    const uint64_t ticks_on = b.cycle();

    // the fills behind are allocated late enough never to time out
    if (!b.run_until([&] { return b.cycle() >= ticks_on + 6 * kTick + 8; }, 7 * kTick, "the sixth tick period"))
      return false;
    events_from = h.events.size();
    issue(b, behind, slot);
    slot += kBehind;
    if (!take_requests(b, f, behind, events_from, "the requests of the fills behind")) return false;

    uint64_t late_line = held[0];
    for (uint64_t line : held)
      if (f.probe.find(line)->cqid > f.probe.find(late_line)->cqid) late_line = line;
    const uint64_t tick = h.ticks().after_periods(f.probe.find(late_line)->request, iny::kAgeLimit);
    const uint64_t late_at = tick + static_cast<uint64_t>(delays[round]);
    h.knobs.hold_answers = false;
    h.knobs.go_delay = h.knobs.data_delay = 0;
    while (b.cycle() < late_at && !b.fatal()) b.step();
    h.release_answer(late_line, b.cycle());
    for (int k = 0; k < kBehind && !b.fatal(); ++k) {
      b.run(3);
      h.release_answer(behind[k], b.cycle());
    }

    // snoops at the window ends, the late fill's once its SLVERR is seen
    const std::vector<iny::FillRecord> &records = h.fill_records();
    auto record_of = [&](uint64_t line) {
      for (size_t i = records.size(); i-- > 0;)
        if (records[i].line == line) return i;
      return records.size();
    };
    std::vector<uint64_t> lines = behind;
    lines.push_back(late_line);
    std::map<uint64_t, uint64_t> snoop_after;
    std::set<uint64_t> snooped;
    const uint64_t limit = b.cycle() + 4000;
    while (snooped.size() < lines.size() && !b.fatal()) {
      if (b.cycle() > limit) {
        FAIL(b, "round %d: %zu of %zu fill lines snooped by cycle %llu", round, snooped.size(), lines.size(),
             ull(limit));
        return false;
      }
      const std::vector<uint64_t> latest = iny::installs_latest(records, h.timeout_dues());
      for (uint64_t line : lines) {
        if (snoop_after.count(line)) continue;
        const size_t r = record_of(line);
        const uint64_t last = iny::last_message(records[r]);
        if (!last) continue;
        if (line != late_line) {
          snoop_after[line] = latest[r];
          continue;
        }
        const Read *late = f.probe.find(late_line);
        if (!late->answer) continue;
        const uint64_t join = std::max(last, late->answer);
        uint64_t ahead = 0;
        for (uint64_t other : behind) {
          const size_t o = record_of(other);
          const uint64_t other_last = iny::last_message(records[o]);
          ahead += other_last && other_last <= join && latest[o] >= last;
        }
        snoop_after[line] = join + iny::install_window(ahead, true);
      }
      for (const auto &entry : snoop_after)
        if (!snooped.count(entry.first) && b.cycle() > entry.second && h.snoop(entry.first, pick_snoop_op(rng)))
          snooped.insert(entry.first);
      b.step();
    }
    h.knobs.go_delay = h.knobs.data_delay = -1;
    if (!b.run_until([&] { return f.probe.answered(held) == held.size() && f.probe.answered(behind) == behind.size(); },
                     20 * kTick, "the held and the late reads"))
      return false;
    b.run(200);

    for (uint64_t line : held) {
      const Read *r = f.probe.find(line);
      if (r->resp != iny::axi_resp::SLVERR)
        FAIL(b, "round %d: timed-out read of line 0x%llx (CQID %u) answered resp %u", round, ull(line), r->cqid,
             r->resp);
    }
    for (uint64_t line : behind) {
      const Read *r = f.probe.find(line);
      if (r->resp != iny::axi_resp::OKAY)
        FAIL(b, "round %d: read of line 0x%llx (CQID %u) behind the late fill answered resp %u", round, ull(line),
             r->cqid, r->resp);
    }
    const std::vector<iny::SnoopRecord> &snoops = h.snoop_records();
    const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
    for (uint64_t line : lines) {
      size_t s = snoops.size();
      for (size_t i = 0; i < snoops.size() && s == snoops.size(); ++i)
        if (snoops[i].line == line && snoops[i].accept > snoop_after[line]) s = i;
      if (s == snoops.size() || !verdicts[s].judged) {
        FAIL(b, "round %d: the snoop of line 0x%llx was not answered", round, ull(line));
        continue;
      }
      const iny::SnoopVerdict &v = verdicts[s];
      if (v.fast_seen > v.fast_bound)
        FAIL(b, "round %d: %s line 0x%llx, late fill %d cycles after the tick at %llu: snoop accepted at %llu after "
             "the latest install %llu took %llu counted cycles against the fast bound %llu", round,
             line == late_line ? "late-filled" : "fill", ull(line), delays[round], ull(tick), ull(snoops[s].accept),
             ull(snoop_after[line]), ull(v.fast_seen), ull(v.fast_bound));
    }
    printf("%s: round %d: late GO-E and data %d cycles after the tick for CQID %u, its SLVERR at %llu, snooped "
           "after %llu\n", g_test, round, delays[round], f.probe.find(late_line)->cqid,
           ull(f.probe.find(late_line)->answer), ull(snoop_after[late_line]));

    // TIMEOUT for each held read, one orphan freed by the late fill, then the rest
    std::vector<iny::Expired> expired;
    for (uint64_t line : held) expired.push_back({f.probe.find(line)->cqid, true, line});
    f.log.tick_timeouts(iny::err_source::ReadTrackers, 0, expired);
    f.log.orphaned(kHeld);
    f.log.orphan_freed(1);
    expect_log(b, g_test, f.log, "after the late fill");
    set_tick(b, 0);
    std::vector<uint64_t> still_held;
    for (uint64_t line : held)
      if (line != late_line) still_held.push_back(line);
    if (!late_answers(b, f, still_held)) return false;
    clear_log(b, f.log);
  }
  return wrap_up(b, f);
}

namespace {

struct Candidate {
  int cls;
  uint32_t id;
  uint64_t line;
  const char *what;
};

uint32_t want_first(const Candidate &c) {
  return INY_ERR_FIRST_VALID_MASK | static_cast<uint32_t>(c.cls) | (c.id << INY_ERR_FIRST_ID_SHIFT);
}

bool is_first(const LogView &v, const Candidate &c) {
  const uint64_t addr = c.line << 6;
  return v.first == want_first(c) && v.addr_lo == static_cast<uint32_t>(addr) &&
         v.addr_hi == (static_cast<uint32_t>(addr >> 32) & INY_ERR_FIRST_ADDR_HI_MASK);
}

}  // namespace

// GO-ERR AND POISON LOGGED WITH THE INSTALL
// GO_ERR and POISON_RECEIVED of a read fill are logged when its install enters the bank, which can be as late as the
// end of its install window. Fill F0 of one bank completes behind eight other fills of that bank, with GO-Err or
// with poisoned data, and in half the rounds with timeout installs of that bank due. In half the rounds fill F1 of
// the next bank completes 35 cycles after F0 with the same error, and either may then be recorded. An illegal GO
// for a free read CQID is accepted 33 cycles after the latest install of F0, so the causes of the two events are
// more than 32 cycles apart and F0 (or F1, or a TIMEOUT that its bank logged first) must be recorded, never the
// illegal message.
bool body_err_first_go_err(Bench &b, Rng &) {
  constexpr int kAhead = 8;
  constexpr int kTimeouts = 4;
  constexpr uint32_t kTickShort = 16;
  constexpr uint64_t kApart = 33;
  ReadFrame f;
  begin(b, f, "err_first_go_err", kHeldStart);
  HostModel &h = b.host;
  int serial = 0, slot = 0, widened = 0;
  auto next_line = [&](int bank) {
    const int n = serial++;
    return bank_line(kGroup + 4, bank, n % 64, 1 + n / 64);
  };
  const std::vector<iny::FillRecord> &records = h.fill_records();
  auto record_of = [&](uint64_t line) {
    for (size_t i = records.size(); i-- > 0;)
      if (records[i].line == line) return i;
    return records.size();
  };

  for (int round = 0; round < 16 && !b.fatal(); ++round) {
    const bool poison = round & 1, timeouts = round & 2, second = round & 4;
    const int bank = round % 4, next_bank = (bank + 1) % 4;
    const int cls = poison ? INY_ERR_POISON_RECEIVED : INY_ERR_GO_ERR;
    clear_log(b);
    h.knobs.hold_answers = true;

    std::vector<uint64_t> held;
    if (timeouts) {
      for (int k = 0; k < kTimeouts; ++k) held.push_back(next_line(bank));
      const size_t from = h.events.size();
      issue(b, held, slot);
      slot += kTimeouts;
      if (!take_requests(b, f, held, from, "the reads that time out")) return false;
      set_tick(b, kTickShort);
      b.run(7 * kTickShort - 40);
    }
    std::vector<uint64_t> ahead;
    for (int k = 0; k < kAhead; ++k) ahead.push_back(next_line(bank));
    const uint64_t f0 = next_line(bank), f1 = next_line(next_bank);
    std::vector<uint64_t> lines = ahead;
    lines.push_back(f0);
    lines.push_back(f1);
    const size_t from = h.events.size();
    issue(b, lines, slot);
    slot += static_cast<int>(lines.size());
    if (!take_requests(b, f, lines, from, "the fills")) return false;

    // the fills ahead, then F0 with its data last
    h.knobs.hold_answers = false;
    h.knobs.go_delay = h.knobs.data_delay = 0;
    for (uint64_t line : ahead) h.release_answer(line, b.cycle());
    if (!second) h.release_answer(f1, b.cycle());
    b.step();
    h.knobs.data_delay = kAhead + 1;
    (poison ? h.knobs.poison : h.knobs.go_err) = 1.0;
    h.release_answer(f0, b.cycle());
    b.step();
    h.knobs.poison = h.knobs.go_err = 0.0;
    h.knobs.data_delay = 0;
    const size_t r0 = record_of(f0);
    if (!b.run_until([&] { return iny::last_message(records[r0]) != 0; }, 400, "the messages of F0")) return false;
    const uint64_t last0 = iny::last_message(records[r0]);
    std::vector<bool> wide;
    uint64_t latest0 = iny::installs_latest(records, h.timeout_dues(), &wide)[r0];
    widened += wide[r0];

    if (second) {
      while (b.cycle() < last0 + 35 && !b.fatal()) b.step();
      (poison ? h.knobs.poison : h.knobs.go_err) = 1.0;
      h.release_answer(f1, b.cycle());
      b.step();
      h.knobs.poison = h.knobs.go_err = 0.0;
    }

    // the window may still widen while timeout installs fall due
    latest0 = std::max(latest0, iny::installs_latest(records, h.timeout_dues())[r0]);
    const uint32_t free_cqid = static_cast<uint32_t>(((bank + 2) % 4) << 6 | 63);
    while (b.cycle() < latest0 + kApart && !b.fatal()) b.step();
    h.send_raw_rsp(iny::h2d_rsp::GO, free_cqid, iny::go_state::I, 0);
    const LinkEvent *illegal = nullptr;
    if (!b.run_until([&] { return (illegal = rsp_for(h, from, free_cqid)) != nullptr; }, 200, "the illegal GO"))
      return false;
    const uint64_t illegal_at = illegal->cycle;
    b.run(200);

    const LogView v = read_view(b);
    std::map<int, uint32_t> counts = {{cls, second ? 2u : 1u}, {INY_ERR_ILLEGAL_MESSAGE, 1}};
    if (timeouts) counts[INY_ERR_TIMEOUT] = kTimeouts;
    expect_counts(b, v, counts, "after F0 and the illegal GO");
    std::vector<Candidate> allowed = {{cls, f.probe.find(f0)->cqid, f0, "F0"}};
    if (second) allowed.push_back({cls, f.probe.find(f1)->cqid, f1, "F1"});
    if (timeouts) {
      uint32_t lowest = f.probe.find(held[0])->cqid;
      uint64_t lowest_line = held[0];
      for (uint64_t line : held)
        if (f.probe.find(line)->cqid < lowest) {
          lowest = f.probe.find(line)->cqid;
          lowest_line = line;
        }
      allowed.push_back({INY_ERR_TIMEOUT, lowest, lowest_line, "the first TIMEOUT"});
    }
    const Candidate *recorded = nullptr;
    for (const Candidate &c : allowed)
      if (is_first(v, c)) recorded = &c;
    if (!recorded)
      FAIL(b, "round %d: ERR_FIRST_CLASS 0x%08x, ADDR 0x%05x_%08x: F0 (CQID %u, %s, last message %llu, latest install "
           "%llu%s) was not recorded ahead of the illegal GO accepted at %llu", round, v.first, v.addr_hi,
           v.addr_lo, f.probe.find(f0)->cqid, kClassNames[cls], ull(last0), ull(latest0),
           timeouts ? " with timeout installs due" : "", ull(illegal_at));
    else
      printf("%s: round %d: %s F0 %s, timeouts %s: %s recorded, illegal GO %llu cycles after F0's latest install\n",
             g_test, round, kClassNames[cls], second ? "and F1" : "alone", timeouts ? "due" : "none",
             recorded->what, ull(illegal_at - latest0));

    // late answers and a clean log for the next round
    set_tick(b, 0);
    h.release_answers(b.cycle());
    if (!b.run_until([&] { return all_idle(b); }, 20000, "the late answers")) return false;
    h.knobs.go_delay = h.knobs.data_delay = -1;
  }
  printf("%s: %d rounds with F0's window widened by timeout installs\n", g_test, widened);
  if (!widened) FAIL(b, "no round had timeout installs due in F0's window");
  clear_log(b);
  clear_log(b, f.log);
  h.stats.poison = h.stats.go_err = 0;
  return wrap_up(b, f);
}

// REQUESTS HELD BACK AT THEIR TIMEOUT
// With TIMEOUT_TICK at 16 and no D2H Req credit, X's request waits until its tracker times out: the CleanEvict or
// CleanEvictNoData that a strong, weak or flush write of X in E makes, or the WrInv, ItoMWr, WOWrInv or WOWrInvF of
// a write of X in I with a second write of X parked behind it. A snoop of X or an AXI operation of X lands in every
// cycle from 20 before to 8 after the SLVERR that shows the timeout. Once TIMEOUT is logged the writes parked on the
// tracker must fail, whatever the snoop does after it. A snoop cancels an evict, and then neither TIMEOUT nor a
// failure may follow, but no other write tracker.
bool body_tracker_window_timeout_clean_evict(Bench &b, Rng &rng) {
  namespace wc = iny::write_class;
  const uint32_t evict = iny::d2h_req::CleanEvict;
  return held_write_timeouts(b, rng, "tracker_window_timeout_clean_evict", 0x1CB,
                             {{"CleanEvict not issued, strong write parked", evict, wc::Strong, false},
                              {"CleanEvict not issued, weak write parked", evict, wc::Weak, false},
                              {"CleanEvict not issued, flush write parked", evict, wc::Flush, false}});
}

bool body_tracker_window_timeout_clean_nodata(Bench &b, Rng &rng) {
  namespace wc = iny::write_class;
  const uint32_t evict = iny::d2h_req::CleanEvictNoData;
  return held_write_timeouts(b, rng, "tracker_window_timeout_clean_nodata", 0x1CC,
                             {{"CleanEvictNoData not issued, strong write parked", evict, wc::Strong, false},
                              {"CleanEvictNoData not issued, weak write parked", evict, wc::Weak, false},
                              {"CleanEvictNoData not issued, flush write parked", evict, wc::Flush, false}});
}

bool body_tracker_window_timeout_wrinv(Bench &b, Rng &rng) {
  return held_write_timeouts(b, rng, "tracker_window_timeout_wrinv", 0x1CD,
                             {{"WrInv not issued, second write parked", iny::d2h_req::WrInv,
                               iny::write_class::Strong, true}});
}

bool body_tracker_window_timeout_itomwr(Bench &b, Rng &rng) {
  return held_write_timeouts(b, rng, "tracker_window_timeout_itomwr", 0x1CE,
                             {{"ItoMWr not issued, second write parked", iny::d2h_req::ItoMWr,
                               iny::write_class::Strong, true}});
}

bool body_tracker_window_timeout_weak(Bench &b, Rng &rng) {
  namespace wc = iny::write_class;
  return held_write_timeouts(b, rng, "tracker_window_timeout_weak", 0x1CF,
                             {{"WOWrInv not issued, second write parked", iny::d2h_req::WOWrInv, wc::Weak, true},
                              {"WOWrInvF not issued, second write parked", iny::d2h_req::WOWrInvF, wc::Weak, true}});
}
