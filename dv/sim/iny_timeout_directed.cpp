#include "iny_timeout_directed.h"

#include <algorithm>
#include <deque>
#include <map>
#include <vector>

#include "iny_dcoh_regs.h"
#include "iny_directed_log.h"
#include "iny_log_model.h"
#include "iny_timeout_bound.h"
#include "iny_traffic.h"

namespace {

using iny::ErrorLogModel;

constexpr int kBanks = 4;
constexpr int kTrackersPerBank = 64;
constexpr uint64_t kGroup = 0x41;
constexpr uint64_t kSettle = 2000;   // beyond a bound before a wait gives up

const char *g_test = "rd_timeout";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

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
        by_line_[r.line] = reads.size();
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

struct Frame {
  ReadProbe probe;
  ErrorLogModel log;
};

void begin(Bench &b, Frame &f, const char *name) {
  g_test = name;
  b.host.clear_faults();
  b.host.knobs.hold_answers = true;
  f.probe.attach(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  clear_log(b, f.log);
}

bool wrap_up(Bench &b, Frame &f) {
  if (b.fatal()) return false;
  set_tick(b, 0);
  clear_log(b, f.log);
  ReadProbe::detach(b);
  return !b.fatal();
}

// STEPS
// Slot k reads on port k % 4 with ID k / 4 % 16.
void issue(Bench &b, const std::vector<uint64_t> &lines, int first_slot) {
  for (size_t k = 0; k < lines.size(); ++k) {
    const int slot = first_slot + static_cast<int>(k);
    b.engines[slot % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(slot / kPorts % kAxiIds)));
  }
}

// Waits for the D2H Req of every line and takes its CQID, whose bits 7:6 must name the bank of the line.
bool take_requests(Bench &b, Frame &f, const std::vector<uint64_t> &lines, size_t events_from, const char *what) {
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
void judge_timeouts(Bench &b, Frame &f, const std::vector<uint64_t> &held) {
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
void expect_logged(Bench &b, Frame &f, const std::vector<uint64_t> &held) {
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
bool late_answers(Bench &b, Frame &f, const std::vector<uint64_t> &held) {
  HostModel &h = b.host;
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(held.size()));
  expect_log(b, g_test, f.log, "after the late answers");
  return !b.fatal();
}

bool run_bulk(Bench &b, const char *name, const std::vector<uint64_t> &held, uint32_t tick) {
  Frame f;
  begin(b, f, name);
  HostModel &h = b.host;
  const size_t events_from = h.events.size();
  issue(b, held, 0);
  if (!take_requests(b, f, held, events_from, "the requests of the held reads")) return false;

  // The ticks start once every tracker holds its request, so all of them reach the age limit on one tick.
  set_tick(b, tick);
  const uint64_t bound = 8 * tick + iny::kTimeoutAnswer + iny::kReadBulkStep * (kTrackersPerBank - 1);
  if (!b.run_until([&] { return f.probe.answered(held) == held.size(); }, bound + kSettle, "the SLVERR of every held read"))
    return false;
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

uint32_t any_snoop(Rng &rng) {
  const uint64_t u = rng.below(3);
  return u == 0 ? iny::h2d_req::SnpInv : (u == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
}

}  // namespace

// SETUP
void setup_timeout_directed(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.go_m = 0.0;
  k.data_jitter = 4;
  k.req_ready = 1.0;
  b.host.record = true;
}

// BULK TIMEOUTS
// The host holds the answers of 64 reads of one bank. The ticks start once all 64 requests are out, so every
// tracker of the bank times out on one tick, and each SLVERR must fall inside the window of the bound model,
// 8 tick periods after its request plus 16 and 14 cycles for each of the other 63.
bool body_rd_timeout_bank(Bench &b, Rng &) {
  std::vector<uint64_t> held;
  for (int k = 0; k < kTrackersPerBank; ++k) held.push_back(bank_line(kGroup, 1, k, 0));
  return run_bulk(b, "rd_timeout_bank", held, 64);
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
  Frame f;
  begin(b, f, "rd_timeout_fills");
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
      if (fill.snoop_at && !fill.snooped && b.cycle() >= fill.snoop_at) fill.snooped = h.snoop(fill.line, any_snoop(rng));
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

// LATE FILLS OF ORPHANS
// 16 reads of bank 0 time out on one tick and are answered lowest tracker first. The late GO and data of the four
// highest trackers come right after the first SLVERR, while their own timeout installs are still to go, and 16
// fills of other lines of the bank complete just behind them. A late fill installs only after its own timeout
// install, and it must not hold up the fills that complete after it: each of those is snooped in the first cycle
// after its window and must be judged in the fast class.
bool body_rd_timeout_late_fill(Bench &b, Rng &rng) {
  constexpr uint32_t kTick = 64;
  constexpr int kHeld = 16;
  constexpr int kLate = 4;
  constexpr int kFills = 16;
  constexpr uint64_t kFillSpread = 32;
  Frame f;
  begin(b, f, "rd_timeout_late_fill");
  HostModel &h = b.host;

  std::vector<uint64_t> held, fill_lines;
  for (int k = 0; k < kHeld; ++k) held.push_back(bank_line(kGroup + 3, 0, k, 0));
  for (int k = 0; k < kFills; ++k) fill_lines.push_back(bank_line(kGroup + 3, 0, kHeld + k, 0));

  size_t events_from = h.events.size();
  issue(b, held, 0);
  if (!take_requests(b, f, held, events_from, "the requests of the held reads")) return false;
  set_tick(b, kTick);
  const uint64_t ticks_on = b.cycle();
  if (!b.run_until([&] { return b.cycle() >= ticks_on + 6 * kTick + 8; }, 7 * kTick, "the sixth tick period"))
    return false;
  events_from = h.events.size();
  issue(b, fill_lines, kHeld);
  if (!take_requests(b, f, fill_lines, events_from, "the requests of the fills")) return false;

  std::vector<Fill> fills;
  const std::vector<iny::FillRecord> &records = h.fill_records();
  for (uint64_t line : fill_lines) {
    Fill fill;
    fill.line = line;
    for (size_t i = 0; i < records.size(); ++i)
      if (records[i].line == line) fill.record = i;
    fills.push_back(fill);
  }

  // the late ones are the last of the batch
  std::vector<uint64_t> late = held;
  std::sort(late.begin(), late.end(),
            [&](uint64_t x, uint64_t y) { return f.probe.find(x)->cqid > f.probe.find(y)->cqid; });
  late.resize(kLate);

  if (!b.run_until([&] { return f.probe.answered(held) > 0; }, 3 * kTick + kSettle, "the first SLVERR")) return false;
  const uint64_t first_slverr = b.cycle();
  if (f.probe.answered(late))
    FAIL(b, "a late read was answered with the first SLVERR of the tick, before its answer was sent");
  h.knobs.go_delay = 0;
  h.knobs.data_delay = 0;
  for (size_t n = 0; n < late.size(); ++n)
    if (!h.release_answer(late[n], first_slverr + n))
      FAIL(b, "late read of line 0x%llx was not held", static_cast<unsigned long long>(late[n]));
  for (Fill &fill : fills)
    if (!h.release_answer(fill.line, first_slverr + kLate + rng.below(kFillSpread)))
      FAIL(b, "fill of line 0x%llx was not held", static_cast<unsigned long long>(fill.line));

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
      if (fill.snoop_at && !fill.snooped && b.cycle() >= fill.snoop_at) fill.snooped = h.snoop(fill.line, any_snoop(rng));
    }
    b.step();
  }
  h.knobs.go_delay = -1;
  h.knobs.data_delay = -1;
  if (!b.run_until([&] { return f.probe.answered(fill_lines) == fill_lines.size(); }, 4000, "the R of every fill"))
    return false;
  b.run(200);

  // Every held read ends with SLVERR, the late ones included, and their late messages came before it.
  judge_timeouts(b, f, held);
  uint64_t least_lead = iny::kNever;
  for (uint64_t line : late) {
    const Read *r = f.probe.find(line);
    for (size_t i = 0; i < records.size(); ++i) {
      if (records[i].line != line) continue;
      const uint64_t last = iny::last_message(records[i]);
      if (!last || last >= r->answer)
        FAIL(b, "late read of line 0x%llx: last message at %llu, SLVERR at %llu", static_cast<unsigned long long>(line),
             static_cast<unsigned long long>(last), static_cast<unsigned long long>(r->answer));
      else
        least_lead = std::min(least_lead, r->answer - last);
    }
  }

  const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
  const std::vector<iny::SnoopRecord> &snoops = h.snoop_records();
  int fast = 0;
  for (const Fill &fill : fills) {
    const iny::FillRecord &r = records[fill.record];
    size_t s = snoops.size();
    for (size_t i = 0; i < snoops.size(); ++i)
      if (snoops[i].line == fill.line && snoops[i].accept > iny::last_message(r)) s = i;
    if (s == snoops.size() || !verdicts[s].judged) {
      FAIL(b, "snoop of fill line 0x%llx not answered", static_cast<unsigned long long>(fill.line));
      continue;
    }
    if (verdicts[s].cls != iny::SnoopClass::Fast)
      FAIL(b, "snoop of fill line 0x%llx accepted at %llu, latest install %llu, judged %s",
           static_cast<unsigned long long>(fill.line), static_cast<unsigned long long>(snoops[s].accept),
           static_cast<unsigned long long>(fill.snoop_at), iny::snoop_class_name(verdicts[s].cls));
    fast += verdicts[s].cls == iny::SnoopClass::Fast;
  }
  printf("%s: %d late fills answered at least %llu cycles before their SLVERR, %d of %d fill snoops after the "
         "window judged fast\n", g_test, kLate, static_cast<unsigned long long>(least_lead), fast, kFills);

  // TIMEOUT for every held read, and the late ones already freed
  std::vector<iny::Expired> expired;
  for (uint64_t line : held) {
    iny::Expired e;
    e.cqid = f.probe.find(line)->cqid;
    e.line = line;
    expired.push_back(e);
  }
  f.log.tick_timeouts(iny::err_source::ReadTrackers, 0, expired);
  f.log.orphaned(kHeld);
  f.log.orphan_freed(kLate);
  expect_log(b, g_test, f.log, "after the timeouts and the late fills");

  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the other late answers")) return false;
  b.run(32);
  f.log.orphan_freed(kHeld - kLate);
  expect_log(b, g_test, f.log, "after the other late answers");
  return wrap_up(b, f);
}
