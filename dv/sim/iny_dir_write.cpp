#include "iny_dir_write.h"

#include <algorithm>
#include <cstring>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;
using iny::ErrorLogModel;
using iny::LogRegisters;
namespace err_class = iny::err_class;

// TRACKER RETIRE WINDOW
// A DirtyEvict of X retires while a read of X, or a SnpInv of X, is in the bank pipeline. The dirty data
// must reach the host once, the read must see it and nothing may hang.
namespace {

bool retire_window_run(Bench &b, Rng &rng, int index, bool snoop_variant, int offset) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(2, index % 4, 8 + index, 0);
  uint8_t written[kLineBytes];
  if (!own_line_m(b, rng, x, true, written)) return false;
  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  if (!fill_ways(b, x)) return false;
  b.engines[1]->push(read_burst(set_mate(x, 16), 0));
  if (!b.run_until([&] { return seen(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict); }, 5000,
                   "the DirtyEvict of X"))
    return false;
  b.run(20);

  AxiEngine &engine = *b.engines[2];
  uint8_t returned[kLineBytes];
  bool read_back = false;
  uint64_t start = 0;
  if (!snoop_variant) {
    engine.on_r = [&](const AxiR &r) {
      memcpy(returned, r.data, kLineBytes);
      read_back = r.resp == 0;
    };
    const uint64_t ar = engine.stats.ar;
    engine.push(read_burst(x, 3));
    if (!b.run_until([&] { return engine.stats.ar > ar; }, 1000, "the AR of X")) return false;
    start = b.cycle() - 1;
    b.run(offset);
    h.release_answer(x, b.cycle());
  } else if (offset >= 0) {
    // The host sends the pull without waiting for the snoop answer, a race the block must not rely on
    // the host to avoid.
    h.knobs.pull_behind_snoop = true;
    if (!h.snoop(x, iny::h2d_req::SnpInv)) errors().fail(b.cycle(), "directed", "host refused the snoop");
    start = b.cycle();
    b.run(offset);
    h.release_answer(x, b.cycle());
  } else {
    h.release_answer(x, b.cycle());
    start = b.cycle();
    b.run(-offset);
    if (!h.snoop(x, iny::h2d_req::SnpInv, true)) errors().fail(b.cycle(), "directed", "host refused the snoop");
  }
  if (!b.run_until([&] { return !events_of(h, from, Link::D2hData, x, 0).empty(); }, 5000, "the pull data of X"))
    return false;
  if (!finish(b, "the end of the retire window run")) return false;
  engine.on_r = nullptr;
  h.knobs.pull_behind_snoop = false;

  const auto pull_rsp = events_of(h, from, Link::H2dRsp, x, iny::h2d_rsp::GO_WritePull);
  const auto pulls = events_of(h, from, Link::D2hData, x, 0);
  const auto snoop_data = events_of(h, from, Link::D2hData, x, 1);
  const auto answers = events_of(h, from, Link::D2hRsp, x);
  int real_copies = 0;
  for (const auto *e : pulls) real_copies += !e->bogus;
  for (const auto *e : snoop_data) real_copies += !e->bogus;
  const long long pull_at = pull_rsp.empty() ? -1 : static_cast<long long>(pull_rsp.front()->cycle - start);
  const auto snoops = events_of(h, from, Link::H2dReq, x);
  const long long pull_after_snoop = pull_rsp.empty() || snoops.empty()
                                         ? 0
                                         : static_cast<long long>(pull_rsp.front()->cycle) -
                                               static_cast<long long>(snoops.front()->cycle);

  if (pulls.size() != 1)
    errors().fail(b.cycle(), "directed", "run %d: %zu pull data messages for X, expected 1", index, pulls.size());
  if (real_copies != 1)
    errors().fail(b.cycle(), "directed", "run %d: %d copies of the dirty data of X with Bogus 0, expected 1",
                  index, real_copies);
  for (const auto *e : pulls)
    if (!e->bogus && memcmp(e->data, written, kLineBytes))
      errors().fail(e->cycle, "directed", "run %d: pull data of X is not the written line", index);
  for (const auto *e : snoop_data)
    if (memcmp(e->data, written, kLineBytes))
      errors().fail(e->cycle, "directed", "run %d: snoop data of X is not the written line", index);

  if (!snoop_variant) {
    const auto evicts = events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
    bool refetch = false;
    for (const auto *e : events_of(h, from, Link::D2hReq, x, iny::d2h_req::RdAny))
      refetch = refetch || e->cycle > evicts.front()->cycle;
    if (!refetch) errors().fail(b.cycle(), "directed", "run %d: no RdAny of X after its DirtyEvict", index);
    if (!read_back)
      errors().fail(b.cycle(), "directed", "run %d: the read of X did not return OKAY", index);
    else if (memcmp(returned, written, kLineBytes))
      errors().fail(b.cycle(), "directed", "run %d: the read of X did not return the written line", index);
    printf("retire window: read run %d, GO_WritePull %lld cycles after the AR, pulls %zu, RdAny of X %s\n",
           index, pull_at, pulls.size(), refetch ? "after the evict" : "missing");
    return true;
  }

  if (answers.size() != 1) {
    errors().fail(b.cycle(), "directed", "run %d: %zu snoop answers for X", index, answers.size());
    return true;
  }
  const uint32_t answer = answers.front()->opcode;
  const bool pull_bogus = !pulls.empty() && pulls.front()->bogus;
  if (answer == iny::d2h_rsp::RspIFwdM) {
    if (snoop_data.size() != 1 || !pull_bogus)
      errors().fail(b.cycle(), "directed", "run %d: RspIFwdM with %zu snoop data messages and pull Bogus %d",
                    index, snoop_data.size(), pull_bogus);
  } else if (answer == iny::d2h_rsp::RspIHitI) {
    if (!snoop_data.empty() || pull_bogus)
      errors().fail(b.cycle(), "directed", "run %d: RspIHitI with snoop data or a Bogus pull", index);
  } else {
    errors().fail(b.cycle(), "directed", "run %d: SnpInv of an evict answered %s", index, rsp_name(answer));
  }
  printf("retire window: snoop run %d, GO_WritePull %lld cycles after the SnpInv, answer %s, pull Bogus %d\n",
         index, pull_after_snoop, rsp_name(answer), pull_bogus);
  return true;
}

}  // namespace

bool body_tracker_retire_window(Bench &b, Rng &rng) {
  int index = 0;
  for (int offset = 0; offset <= 6; ++offset)
    if (!retire_window_run(b, rng, index++, false, offset)) return false;
  for (int offset = -3; offset <= 4; ++offset)
    if (!retire_window_run(b, rng, index++, true, offset)) return false;
  return !b.fatal();
}

namespace {

// SIZES AND BOUNDS
// The interface specification gives 80 write trackers and 64 write CQIDs, a timeout 7 to 8 ticks after
// allocation and an answer no later than 8 ticks and 16 cycles after it, plus two cycles for every other
// write tracker that times out on the same tick.
constexpr int kWrTrackers = 80;
constexpr int kWrCqids = 64;
constexpr uint32_t kCqidWriteBase = 256;
constexpr uint32_t kNoCqid = 4095;
constexpr uint64_t kTimeoutLatest = 16;   // plus 8 ticks
constexpr uint64_t kBulkPerTracker = 2;   // per other write tracker timing out on the same tick
constexpr uint64_t kAllocSlack = 64;      // from the last W handshake to the allocation of an idle bank
constexpr int kVictimReserve = 4;        // write trackers the banks keep for their victims while one is free

// AXI ANSWERS
struct Answer {
  bool write;
  int port;
  uint32_t id;
  uint32_t resp;
  uint64_t cycle;
};

std::vector<Answer> g_answers;

void watch(Bench &b) {
  g_answers.clear();
  for (auto &engine : b.engines) {
    engine->on_r = [](const AxiR &r) {
      if (r.last) g_answers.push_back({false, r.port, r.id, r.resp, r.cycle});
    };
    engine->on_b = [](const AxiB &beat) { g_answers.push_back({true, beat.port, beat.id, beat.resp, beat.cycle}); };
  }
}

void unwatch(Bench &b) {
  for (auto &engine : b.engines) {
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
}

int count_answers(size_t from, bool write, int port, uint32_t id) {
  int n = 0;
  for (size_t i = from; i < g_answers.size(); ++i)
    n += g_answers[i].write == write && g_answers[i].port == port && g_answers[i].id == id;
  return n;
}

// The n-th answer (from 1) for a port and ID after a mark.
const Answer *nth_answer(size_t from, bool write, int port, uint32_t id, int n) {
  for (size_t i = from; i < g_answers.size(); ++i) {
    const Answer &a = g_answers[i];
    if (a.write == write && a.port == port && a.id == id && --n == 0) return &a;
  }
  return nullptr;
}

// LINK EVENTS
int count_requests(const HostModel &h, size_t from, uint64_t line, uint32_t opcode) {
  int n = 0;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    n += e.channel == Link::D2hReq && e.line == line && e.opcode == opcode;
  }
  return n;
}

int count_opcode(const HostModel &h, size_t from, uint32_t opcode) {
  int n = 0;
  for (size_t i = from; i < h.events.size(); ++i)
    n += h.events[i].channel == Link::D2hReq && h.events[i].opcode == opcode;
  return n;
}

const LinkEvent *find_request(const HostModel &h, size_t from, uint64_t line, uint32_t opcode) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && e.line == line && e.opcode == opcode) return &e;
  }
  return nullptr;
}

void begin_answers(Bench &b, const char *name, uint32_t tick) {
  g_test = name;
  watch(b);
  b.host.clear_faults();
  set_tick(b, tick);
  clear_log(b);
}

bool wrap_up_answers(Bench &b) {
  if (b.fatal()) return false;
  b.host.clear_faults();
  set_tick(b, 0);
  clear_log(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  unwatch(b);
  return !b.fatal();
}

// One strong write per entry, spread over the ports and IDs, each to its own line of one group.
struct Write {
  int port;
  uint8_t id;
  uint64_t line;
  int nth;  // answer number on its port and ID
};

std::vector<Write> strong_writes(int count, uint64_t group) {
  std::vector<Write> writes;
  int per_id[kPorts][16] = {};
  for (int k = 0; k < count; ++k) {
    Write w;
    w.port = k % kPorts;
    w.id = static_cast<uint8_t>((k / kPorts) % 16);
    w.line = bank_line(group, k % 4, 8 + (k / 4) % 48, k / 192);
    w.nth = ++per_id[w.port][w.id];
    writes.push_back(w);
  }
  return writes;
}

void push_all(Bench &b, Rng &rng, const std::vector<Write> &writes) {
  for (const Write &w : writes) b.engines[w.port]->push(line_burst(rng, true, w.line, 1, w.id, 2));
}

}  // namespace

// WRITE CQIDS HELD BY ORPHANS
// The host holds back GO_WritePull for 64 strong writes well past their timeout, so every write CQID stays
// bound to an orphan. Four more strong writes and the DirtyEvict of an M line then sit in spare trackers
// without a CQID. They must time out from allocation: the writes answer SLVERR, a read of the evicted line is
// answered SLVERR instead of waiting, and TIMEOUT is logged with ID 4095. Once the late answers free the CQIDs,
// each of them is still sent exactly once, and the dirty data reaches the host.
bool body_wr_cqids_held(Bench &b, Rng &rng) {
  constexpr uint32_t kTick = 64;
  constexpr uint64_t kHold = 3000;
  constexpr int kExtra = 4;
  HostModel &h = b.host;
  begin_answers(b, "wr_cqids_held", kTick);

  // an M line whose set holds nothing else
  const uint64_t x = bank_line(7, 1, 40, 0);
  uint8_t expect[kLineBytes];
  h.line(x, expect);
  const AxiBurst own = line_burst(rng, true, x, 1, 0, 0);
  merge(expect, own.beats[0]);
  size_t mark = g_answers.size();
  push_op(b, 0, own);
  if (!b.run_until([&] { return count_answers(mark, true, 0, 0) > 0; }, 5000, "the ownership write of X"))
    return false;
  if (g_answers.back().resp != iny::axi_resp::OKAY) FAIL(b, "ownership write of X answered SLVERR");

  HostFault hold;
  hold.action = FaultAction::Delay;
  hold.message = iny::h2d_rsp::GO_WritePull;
  hold.count = kWrCqids;
  hold.delay = kHold;
  h.add_fault(hold);

  const size_t events_from = h.events.size();
  mark = g_answers.size();
  const std::vector<Write> writes = strong_writes(kWrCqids + kExtra, 9);
  const uint64_t pushed = b.cycle();
  push_all(b, rng, writes);
  if (!b.run_until([&] { return count_opcode(h, events_from, iny::d2h_req::ItoMWr) >= kWrCqids; }, 5000,
                   "64 ItoMWr requests"))
    return false;
  b.run(200);
  if (count_opcode(h, events_from, iny::d2h_req::ItoMWr) != kWrCqids)
    FAIL(b, "%d ItoMWr requests sent with every write CQID bound, expected %d",
         count_opcode(h, events_from, iny::d2h_req::ItoMWr), kWrCqids);

  // every write answers by its timeout, bound or not
  if (!b.run_until([&] {
        for (const Write &w : writes)
          if (!nth_answer(mark, true, w.port, w.id, w.nth)) return false;
        return true;
      },
                   8 * kTick + 2000, "the timeouts of the strong writes"))
    return false;
  uint64_t last_timeout = 0;
  for (const Write &w : writes) {
    const Answer *a = nth_answer(mark, true, w.port, w.id, w.nth);
    if (a->resp != iny::axi_resp::SLVERR) FAIL(b, "strong write with its pull held answered resp %u", a->resp);
    last_timeout = std::max(last_timeout, a->cycle);
  }
  if (last_timeout >= pushed + kHold) FAIL(b, "strong writes answered only after their held pulls");
  printf("%s: %d strong writes timed out by cycle %llu\n", g_test, kWrCqids + kExtra,
         static_cast<unsigned long long>(last_timeout));
  b.run(16);
  clear_log(b);

  // fill the set of X until the pseudo-LRU picks X
  uint64_t last_read = 0;
  for (int tag = 1; tag <= 16; ++tag) {
    const size_t read_mark = g_answers.size();
    push_op(b, 1 + tag % 3, read_burst(set_mate(x, tag), static_cast<uint8_t>(tag - 1)));
    if (!b.run_until([&] { return count_answers(read_mark, false, 1 + tag % 3, static_cast<uint32_t>(tag - 1)) > 0; },
                     5000, "a read of a set mate of X"))
      return false;
    last_read = b.cycle();
  }

  // the read of X waits for the unbound evict only until it times out
  mark = g_answers.size();
  push_op(b, 1, read_burst(x, 0));
  if (!b.run_until([&] { return count_answers(mark, false, 1, 0) > 0; }, 8 * kTick + kTimeoutLatest + 200,
                   "the read of X behind its unbound evict"))
    return false;
  const Answer *read_x = nth_answer(mark, false, 1, 0, 1);
  if (read_x->resp != iny::axi_resp::SLVERR)
    FAIL(b, "read of X answered resp %u, expected SLVERR from its timed-out evict (X not evicted?)", read_x->resp);
  if (read_x->cycle >= pushed + kHold) FAIL(b, "read of X answered only after the write CQIDs came back");
  if (find_request(h, events_from, x, iny::d2h_req::DirtyEvict))
    FAIL(b, "DirtyEvict of X sent while every write CQID was bound");
  printf("%s: read of X answered SLVERR %llu cycles after the last set-mate read\n", g_test,
         static_cast<unsigned long long>(read_x->cycle - last_read));

  b.run(16);
  const uint32_t first = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  const uint32_t want = INY_ERR_FIRST_VALID_MASK | INY_ERR_TIMEOUT | (kNoCqid << INY_ERR_FIRST_ID_SHIFT);
  if (first != want) FAIL(b, "ERR_FIRST_CLASS is 0x%08x after the evict timed out, expected 0x%08x", first, want);
  const uint64_t addr = x << 6;
  if (csr_read(b, INY_REG_ERR_FIRST_ADDR_LO) != static_cast<uint32_t>(addr) ||
      csr_read(b, INY_REG_ERR_FIRST_ADDR_HI) != (static_cast<uint32_t>(addr >> 32) & INY_ERR_FIRST_ADDR_HI_MASK))
    FAIL(b, "ERR_FIRST_ADDR is not the line of the timed-out evict");
  const uint32_t orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  if (orphans != kWrCqids + kExtra + 1)
    FAIL(b, "ORPHAN_COUNT is %u with every strong write and the evict timed out, expected %d", orphans,
         kWrCqids + kExtra + 1);

  // the late pulls free the CQIDs and the held requests go out once each
  if (!b.run_until([&] { return find_request(h, events_from, x, iny::d2h_req::DirtyEvict) != nullptr; },
                   kHold + 4000, "the DirtyEvict of X once CQIDs are free"))
    return false;
  if (!b.run_until([&] { return all_idle(b) && csr_read(b, INY_REG_ORPHAN_COUNT) == 0; }, 20000,
                   "the orphans to retire"))
    return false;
  if (count_requests(h, events_from, x, iny::d2h_req::DirtyEvict) != 1)
    FAIL(b, "DirtyEvict of X sent %d times", count_requests(h, events_from, x, iny::d2h_req::DirtyEvict));
  for (const Write &w : writes) {
    if (count_requests(h, events_from, w.line, iny::d2h_req::ItoMWr) != 1)
      FAIL(b, "strong write to line 0x%llx sent %d times", static_cast<unsigned long long>(w.line),
           count_requests(h, events_from, w.line, iny::d2h_req::ItoMWr));
  }
  for (size_t i = events_from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && (e.opcode == iny::d2h_req::ItoMWr || e.opcode == iny::d2h_req::DirtyEvict) &&
        (e.id < kCqidWriteBase || e.id >= kCqidWriteBase + kWrCqids))
      FAIL(b, "write-class request with CQID %u", e.id);
  }
  uint8_t host_x[kLineBytes];
  h.line(x, host_x);
  if (memcmp(host_x, expect, kLineBytes) != 0) FAIL(b, "host copy of X differs from the ownership write");
  return wrap_up_answers(b);
}

// BULK TIMEOUT
// The host drops every GO_WritePull, and 80 strong writes arrive within one tick period. Each bank keeps one write
// tracker for its victims, so 76 writes take trackers and all of them time out on one tick, and the other 4 wait
// for a tracker until link recovery fails them. Each timeout must come within the bound that grows by two cycles
// per other write tracker timing out on that tick. Trackers that never got a CQID have no D2H Req, so their bound
// is counted from the last W handshake plus the allocation allowance of an idle bank.
bool body_wr_timeout_bulk(Bench &b, Rng &rng) {
  constexpr uint32_t kTick = 1024;
  HostModel &h = b.host;
  begin_answers(b, "wr_timeout_bulk", kTick);

  HostFault drop;
  drop.action = FaultAction::Drop;
  drop.message = iny::h2d_rsp::GO_WritePull;
  drop.count = -1;
  h.add_fault(drop);

  const size_t events_from = h.events.size();
  const size_t mark = g_answers.size();
  const std::vector<Write> writes = strong_writes(kWrTrackers, 11);
  uint64_t w_before = 0;
  for (const auto &engine : b.engines) w_before += engine->stats.w;
  push_all(b, rng, writes);
  uint64_t last_w = b.cycle();
  if (!b.run_until([&] {
        uint64_t w = 0;
        for (const auto &engine : b.engines) w += engine->stats.w;
        if (w < w_before + kWrTrackers) return false;
        last_w = b.cycle();
        return true;
      },
                   4000, "every W beat"))
    return false;

  constexpr int kTimingOut = kWrTrackers - kVictimReserve;
  auto answered = [&] {
    int n = 0;
    for (const Write &w : writes) n += nth_answer(mark, true, w.port, w.id, w.nth) != nullptr;
    return n;
  };
  if (!b.run_until([&] { return answered() >= kTimingOut; }, 9 * kTick + 4000,
                   "every strong write holding a tracker to time out"))
    return false;
  b.run(2 * kTick);
  if (answered() != kTimingOut)
    FAIL(b, "%d strong writes answered, expected the %d that hold write trackers", answered(), kTimingOut);

  const uint64_t bound = 8 * kTick + kTimeoutLatest + kBulkPerTracker * (kTimingOut - 1);
  uint64_t first = ~0ull, last = 0;
  int bound_seen = 0;
  for (const Write &w : writes) {
    const Answer *a = nth_answer(mark, true, w.port, w.id, w.nth);
    if (!a) continue;
    first = std::min(first, a->cycle);
    last = std::max(last, a->cycle);
    if (a->resp != iny::axi_resp::SLVERR) FAIL(b, "strong write whose pull was dropped answered resp %u", a->resp);
    const LinkEvent *req = find_request(h, events_from, w.line, iny::d2h_req::ItoMWr);
    const uint64_t from = req ? req->cycle : last_w + kAllocSlack;
    bound_seen += req != nullptr;
    if (a->cycle > from + bound)
      FAIL(b, "strong write to line 0x%llx answered %llu cycles after %s, bound %llu",
           static_cast<unsigned long long>(w.line), static_cast<unsigned long long>(a->cycle - from),
           req ? "its request" : "the last W beat and the allocation allowance",
           static_cast<unsigned long long>(bound));
  }
  if (bound_seen != kWrCqids) FAIL(b, "%d strong writes sent a request, expected %d", bound_seen, kWrCqids);
  printf("%s: %d timeouts answered from cycle %llu to %llu (%llu cycles apart)\n", g_test, kTimingOut,
         static_cast<unsigned long long>(first), static_cast<unsigned long long>(last),
         static_cast<unsigned long long>(last - first));

  b.run(200);
  const uint32_t timeouts = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_TIMEOUT));
  if (timeouts != kTimingOut) FAIL(b, "ERR_COUNT of TIMEOUT is %u, expected %d", timeouts, kTimingOut);
  const uint32_t orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  if (orphans != kTimingOut) FAIL(b, "ORPHAN_COUNT is %u, expected %d", orphans, kTimingOut);

  // Link recovery frees the orphans and their CQIDs, and fails the writes still waiting for a tracker.
  h.clear_faults();
  if (!b.retrain_link(8) || !b.wait_recovery_done()) return false;
  if (csr_read(b, INY_REG_ORPHAN_COUNT) != 0) FAIL(b, "orphans left after link recovery");
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the engines after recovery")) return false;
  for (const Write &w : writes) {
    const Answer *a = nth_answer(mark, true, w.port, w.id, w.nth);
    if (!a || a->resp != iny::axi_resp::SLVERR)
      FAIL(b, "strong write to line 0x%llx %s after the recovery", static_cast<unsigned long long>(w.line),
           a ? "answered OKAY" : "not answered");
  }
  return wrap_up_answers(b);
}

namespace {

// WRITE TRACKERS TAKEN BY FOUR BANKS AT ONCE
enum WriteKind : int { kVictim, kWeak, kStrong, kHitDirty, kWriteKinds };
constexpr uint64_t kGroupFour = 0xB0;

struct FourStats {
  int rounds = 0;
  int met = 0;  // rounds whose four write-tracker requests went out within four cycles
  Span spread;
  Span read_delay;
  Span offset[kWriteKinds];  // request of each kind minus the WOWrInvF
};

// Bank kVictim has a set of 16 M lines and takes a read miss of the set, whose victim leaves as DirtyEvict. The
// other banks take a full weak write (WOWrInvF), a full strong write (ItoMWr) and a flush write of an M line
// (DirtyEvict, then CLFlush), each pushed 0 to 8 cycles into the round. Every request, every pull and the host memory of every line are checked.
bool four_round(Bench &b, Frame &f, Rng &rng, int round, FourStats &st) {
  HostModel &h = b.host;
  const uint64_t group = kGroupFour + static_cast<uint64_t>(round);
  const int set = 4 + round;
  int bank[kWriteKinds];
  AxiEngine *port[kWriteKinds];
  for (int k = 0; k < kWriteKinds; ++k) {
    bank[k] = (k + round) % 4;
    port[k] = b.engines[(kWriteKinds - 1 - k + round / 4) % kPorts].get();
  }

  // 16 M lines in the victim set, and Y in M
  std::map<uint64_t, Bytes> dirty;
  const uint64_t set_base = bank_line(group, bank[kVictim], set, 0);
  std::vector<uint64_t> set_lines;
  for (int tag = 0; tag < 16; ++tag) {
    const uint64_t line = set_mate(set_base, tag);
    const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(tag), iny::write_class::Ownership);
    dirty[line] = write_value(host_line(h, line), w);
    set_lines.push_back(line);
    b.engines[tag % kPorts]->push(w);
  }
  const uint64_t y = bank_line(group, bank[kHitDirty], set, 0);
  const AxiBurst own_y = write_of(rng, y, 1, iny::write_class::Ownership);
  dirty[y] = write_value(host_line(h, y), own_y);
  b.engines[round % kPorts]->push(own_y);
  if (!settle(b, 30000, "the M lines")) return false;

  // the four operations
  const uint64_t miss = set_mate(set_base, 16);
  const uint64_t z = bank_line(group, bank[kWeak], set, 1);
  const uint64_t v = bank_line(group, bank[kStrong], set, 2);
  const AxiBurst weak = write_of(rng, z, 5, iny::write_class::Weak);
  const AxiBurst strong = write_of(rng, v, 6, iny::write_class::Strong);
  const Bytes z_want = write_value(host_line(h, z), weak);
  const Bytes v_want = write_value(host_line(h, v), strong);
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  // Each kind is pushed 0 to 8 cycles into the round, so that over the rounds the four requests meet.
  int64_t offset[kWriteKinds];
  for (int64_t &o : offset) o = static_cast<int64_t>(rng.below(9));
  const int64_t first = *std::min_element(offset, offset + kWriteKinds);
  for (int64_t &o : offset) o -= first;
  const AxiBurst flush = write_of(rng, y, 7, iny::write_class::Flush);
  const AxiBurst read = read_burst(miss, 8);
  const AxiBurst *bursts[kWriteKinds] = {&read, &weak, &strong, &flush};
  const int64_t last = *std::max_element(offset, offset + kWriteKinds);
  for (int64_t t = 0; t <= last; ++t) {
    for (int k = 0; k < kWriteKinds; ++k)
      if (offset[k] == t) port[k]->push(*bursts[k]);
    if (t < last) b.run(1);
  }
  if (!settle(b, 20000, "the four operations")) return false;
  const std::string name = "round " + std::to_string(round);
  expect_okay(b, f, ops_from, name.c_str());

  // requests
  auto only = [&](uint64_t line, uint32_t opcode, const char *what) -> const LinkEvent * {
    const auto all = events_of(h, from, Link::D2hReq, line);
    if (all.size() != 1 || all[0]->opcode != opcode) {
      FAIL(b, "%s: %s of line 0x%llx sent %zu requests, expected one opcode %u", name.c_str(), what, ull(line),
           all.size(), opcode);
      return nullptr;
    }
    return all[0];
  };
  const LinkEvent *weak_req = only(z, iny::d2h_req::WOWrInvF, "the weak write");
  const LinkEvent *strong_req = only(v, iny::d2h_req::ItoMWr, "the strong write");
  only(miss, iny::d2h_req::RdAny, "the read miss");
  const auto y_reqs = events_of(h, from, Link::D2hReq, y);
  if (y_reqs.size() != 2 || y_reqs[0]->opcode != iny::d2h_req::DirtyEvict || y_reqs[1]->opcode != iny::d2h_req::CLFlush)
    FAIL(b, "%s: the flush write of M line 0x%llx did not send DirtyEvict then CLFlush (%zu requests)", name.c_str(),
         ull(y), y_reqs.size());
  uint64_t victim = 0;
  const LinkEvent *victim_req = nullptr;
  for (uint64_t line : set_lines) {
    const auto reqs = events_of(h, from, Link::D2hReq, line);
    if (reqs.empty()) continue;
    if (victim_req || reqs.size() != 1 || reqs[0]->opcode != iny::d2h_req::DirtyEvict) {
      FAIL(b, "%s: more than one line of the full set 0x%llx left, or not as DirtyEvict", name.c_str(),
           ull(set_base));
      continue;
    }
    victim = line;
    victim_req = reqs[0];
  }
  if (!victim_req) FAIL(b, "%s: the read miss of line 0x%llx evicted no M line of its set", name.c_str(), ull(miss));

  // data
  expect_pull(b, from, z, z_want, ~0ull, name.c_str());
  expect_pull(b, from, v, v_want, ~0ull, name.c_str());
  expect_pull(b, from, y, dirty[y], ~0ull, name.c_str());
  expect_host(b, z, z_want, name.c_str());
  expect_host(b, v, v_want, name.c_str());
  expect_host(b, y, dirty[y], name.c_str());
  if (victim_req) {
    expect_pull(b, from, victim, dirty[victim], ~0ull, name.c_str());
    expect_host(b, victim, dirty[victim], name.c_str());
  }

  // how close the four allocations came, seen at D2H Req
  if (weak_req && strong_req && victim_req && !y_reqs.empty()) {
    const uint64_t cycles[kWriteKinds] = {victim_req->cycle, weak_req->cycle, strong_req->cycle, y_reqs[0]->cycle};
    const uint64_t spread = *std::max_element(cycles, cycles + 4) - *std::min_element(cycles, cycles + 4);
    for (int k = 0; k < kWriteKinds; ++k)
      st.offset[k].add(static_cast<int64_t>(cycles[k]) - static_cast<int64_t>(weak_req->cycle));
    st.spread.add(static_cast<int64_t>(spread));
    st.met += spread <= 4;
  }
  st.read_delay.add(offset[kVictim] - offset[kWeak]);
  ++st.rounds;
  return !b.fatal();
}

// IDLE TICKS
constexpr uint32_t kIdleTick = 64;
constexpr uint64_t kGroupIdle = 0xE0;

// Runs for the given cycles and fails on the first cycle irq is high.
void run_quiet_irq(Bench &b, uint64_t cycles, const char *when) {
  for (uint64_t n = 0; n < cycles && !b.fatal(); ++n) {
    b.step();
    if (b.dut.top().irq) {
      FAIL(b, "%s: irq is high", when);
      return;
    }
  }
}

// CONTROL
void set_ctrl(Bench &b, bool alloc_en, int policy) {
  b.csr.alloc_en = alloc_en;
  b.csr.clean_policy = policy;
  const uint32_t ctrl = (alloc_en ? INY_CTRL_ALLOC_EN_MASK : 0) | (b.csr.rd_shared ? INY_CTRL_RD_SHARED_MASK : 0) |
                        ((static_cast<uint32_t>(policy) << INY_CTRL_CLEAN_VICTIM_SHIFT) & INY_CTRL_CLEAN_VICTIM_MASK);
  csr_write(b, INY_REG_CTRL, ctrl);
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
  b.scoreboard.set_alloc_enable(alloc_en, b.cycle());
}

// HELD-ENTRY CASES
constexpr uint64_t kGroupHeld = 0x100;

// Pushes the bursts, waits for all of them, and checks OKAY and the host memory of the weak and strong writes.
bool run_writes(Bench &b, Frame &f, const std::vector<std::pair<int, AxiBurst>> &bursts, const char *what,
                uint64_t limit = 60000) {
  HostModel &h = b.host;
  const size_t ops_from = f.probe.ops.size();
  std::map<uint64_t, Bytes> want;
  for (const auto &entry : bursts) {
    const AxiBurst &burst = entry.second;
    if (burst.write && (burst.user == iny::write_class::Weak || burst.user == iny::write_class::Strong))
      for (int n = 0; n <= burst.len; ++n) {
        const uint64_t line = (burst.addr >> 6) + static_cast<uint64_t>(n);
        Bytes value = want.count(line) ? want[line] : host_line(h, line);
        for (int i = 0; i < kLineBytes; ++i)
          if (burst.beats[n].strb >> i & 1) value[i] = burst.beats[n].data[i];
        want[line] = value;
      }
    b.engines[entry.first]->push(burst);
  }
  if (!settle(b, limit, what)) {
    FAIL(b, "%s: %zu of %zu operations answered", what, f.probe.answered(ops_from), bursts.size());
    return false;
  }
  expect_okay(b, f, ops_from, what);
  for (const auto &entry : want) expect_host(b, entry.first, entry.second, what);
  return !b.fatal();
}

}  // namespace

// WRITE TRACKERS TAKEN BY FOUR BANKS AT ONCE
// 24 rounds of a DirtyEvict victim, a WOWrInvF, an ItoMWr and the DirtyEvict of a flush-write hit, one in each
// bank, the kinds rotating over banks and ports.
bool body_four_bank_writes(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "four_bank_writes", kSettingsEnd);
  FourStats st;
  for (int round = 0; round < 24; ++round)
    if (!four_round(b, f, rng, round, st)) return false;
  printf("%s: %d rounds, read pushed %lld to %lld cycles after the weak write, the four write-tracker requests "
         "%lld to %lld cycles apart, within 4 cycles in %d rounds\n",
         g_test, st.rounds, static_cast<long long>(st.read_delay.low), static_cast<long long>(st.read_delay.high),
         static_cast<long long>(st.spread.low), static_cast<long long>(st.spread.high), st.met);
  printf("%s: requests after the WOWrInvF: victim DirtyEvict %lld to %lld, ItoMWr %lld to %lld, DirtyEvict of the "
         "flush hit %lld to %lld cycles\n",
         g_test, static_cast<long long>(st.offset[kVictim].low), static_cast<long long>(st.offset[kVictim].high),
         static_cast<long long>(st.offset[kStrong].low), static_cast<long long>(st.offset[kStrong].high),
         static_cast<long long>(st.offset[kHitDirty].low), static_cast<long long>(st.offset[kHitDirty].high));
  return wrap_up(b, f);
}

// LONG IDLE WITH A SMALL TICK
// Sets of 16 M lines are made in every bank, TIMEOUT_TICK is set to 64 cycles, and the block then idles for
// 20,000, 1,361 and 50,000 cycles, and after each idle every bank takes weak and strong writes, full and partial, and a read
// miss whose victim is M. No TIMEOUT may be logged, irq stays low and every operation completes with OKAY.
bool body_idle_tick_writes(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "idle_tick_writes", kSettingsEnd);
  HostModel &h = b.host;
  const uint64_t idles[] = {20000, 7 * kIdleTick * 3 + 17, 50000};
  int round = 0;
  size_t victims = 0;
  for (uint64_t idle : idles) {
    const uint64_t group = kGroupIdle + static_cast<uint64_t>(round);
    std::map<uint64_t, Bytes> dirty;
    for (int bank = 0; bank < 4; ++bank)
      for (int tag = 0; tag < 16; ++tag) {
        const uint64_t line = bank_line(group, bank, 6, tag);
        const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(tag), iny::write_class::Ownership);
        dirty[line] = write_value(host_line(h, line), w);
        b.engines[(bank + tag) % kPorts]->push(w);
      }
    if (!settle(b, 30000, "the M sets")) return false;
    set_tick(b, kIdleTick);
    const std::string name = "round " + std::to_string(round) + " after " + std::to_string(idle) + " idle cycles";
    run_quiet_irq(b, idle, name.c_str());

    const size_t from = h.events.size();
    const size_t ops_from = f.probe.ops.size();
    std::map<uint64_t, Bytes> written;
    for (int bank = 0; bank < 4; ++bank) {
      AxiEngine &port = *b.engines[bank];
      for (int k = 0; k < 4; ++k) {
        const uint64_t line = bank_line(group, bank, 7 + k, 0);
        const uint32_t cls = k < 2 ? iny::write_class::Weak : iny::write_class::Strong;
        const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(k), cls, k & 1);
        written[line] = write_value(host_line(h, line), w);
        port.push(w);
      }
      b.engines[(bank + 1) % kPorts]->push(read_burst(bank_line(group, bank, 6, 16), 9));
    }
    const uint64_t start = b.cycle();
    for (uint64_t n = 0; n < 40000 && !all_idle(b) && !b.fatal(); ++n) run_quiet_irq(b, 1, name.c_str());
    if (!all_idle(b)) {
      FAIL(b, "%s: the writes and victims still busy after %llu cycles", name.c_str(), ull(b.cycle() - start));
      return false;
    }
    expect_okay(b, f, ops_from, name.c_str());
    for (const auto &entry : written) expect_host(b, entry.first, entry.second, name.c_str());
    for (const auto &entry : dirty) {
      const auto reqs = events_of(h, from, Link::D2hReq, entry.first);
      if (reqs.empty()) continue;
      ++victims;
      expect_pull(b, from, entry.first, entry.second, ~0ull, name.c_str());
      expect_host(b, entry.first, entry.second, name.c_str());
    }
    if (requests_of(h, from, iny::d2h_req::DirtyEvict) != 4)
      FAIL(b, "%s: %zu DirtyEvict requests, expected one victim per bank", name.c_str(),
           requests_of(h, from, iny::d2h_req::DirtyEvict));
    expect_log(b, g_test, f.log, name.c_str());
    set_tick(b, 0);
    ++round;
  }
  printf("%s: %d rounds at TIMEOUT_TICK %u, %zu dirty victims, no TIMEOUT\n", g_test, round, kIdleTick, victims);
  return wrap_up(b, f);
}

// HELD WRITE ENTRIES AT THEIR EDGES
// Cases from the review of the bank-held write entries, at the ports. Weak writes to M and E lines at
// WEAK_WRITE_CAP 1 and 32 under each clean victim policy, then 100 weak writes. A weak write behind a held strong
// write of its line, then a descriptor on an ordered ID. Weak bursts that stride the four banks from one port at
// caps 1 to 4. 400 weak writes into one bank at cap 2, then weak writes at cap 1. Ownership writes that miss or hit
// S while ALLOC_EN changes every 5 cycles. Whole-cache flushes under a strong-write stream. 64 strong writes held
// at the host beside 12 read misses with M victims, and 17 held strong writes of one bank beside 4 such misses in
// that bank, which must complete while the writes stay held because 80 write trackers leave 63 free. Every
// operation must complete with OKAY and every weak and strong write must reach host memory.
bool body_held_entry_cases(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "held_entry_cases", kSettingsEnd);
  HostModel &h = b.host;
  uint64_t group = kGroupHeld;

  // weak writes that evict first
  for (int cap : {1, 32})
    for (int policy = 0; policy < 3; ++policy) {
      ++group;
      set_weak_cap(b, cap);
      set_ctrl(b, true, policy);
      std::vector<std::pair<int, AxiBurst>> prep, weak, more;
      for (int k = 0; k < 8; ++k) {
        const uint64_t line = bank_line(group, k % 4, 10 + k, 0);
        if (k < 4)
          prep.push_back({k % kPorts, write_of(rng, line, static_cast<uint8_t>(k), iny::write_class::Ownership)});
        else
          prep.push_back({k % kPorts, read_burst(line, static_cast<uint8_t>(k))});
        // host memory is current for the E lines only, so only they take partial writes
        weak.push_back({(k + 1) % kPorts, write_of(rng, line, static_cast<uint8_t>(8 + k), iny::write_class::Weak,
                                                   k >= 4 && (k & 1))});
      }
      for (int k = 0; k < 100; ++k)
        more.push_back({k % kPorts, write_of(rng, bank_line(group, k % 4, 20 + k / 4 % 32, 1 + k / 128),
                                             static_cast<uint8_t>(k % 16), iny::write_class::Weak, k % 5 == 0)});
      const std::string name = "weak writes to M and E lines, cap " + std::to_string(cap) + ", CLEAN_VICTIM " +
                               std::to_string(policy);
      if (!run_writes(b, f, prep, name.c_str()) || !run_writes(b, f, weak, name.c_str()) ||
          !run_writes(b, f, more, name.c_str()))
        return false;
    }
  set_ctrl(b, true, 0);

  // a weak write parked behind a strong write of its line, then an ordered descriptor
  for (int cap : {1, 32})
    for (int bank = 0; bank < 4; ++bank) {
      ++group;
      set_weak_cap(b, cap);
      const int p = (bank + cap) % kPorts;
      set_ordered(b, p, static_cast<uint16_t>(1u << kDescriptorId));
      const uint64_t x = bank_line(group, bank, 12, 0);
      const uint64_t descriptor = bank_line(group, (bank + 1) % 4, 13, 0);
      const size_t from = h.events.size();
      h.knobs.hold_writes = true;
      const AxiBurst strong = write_of(rng, x, 1, iny::write_class::Strong);
      b.engines[(p + 1) % kPorts]->push(strong);
      if (!b.run_until([&] { return first_event(h, from, Link::D2hReq, x) != nullptr; }, 3000, "the strong write"))
        return false;
      const AxiBurst weak = write_of(rng, x, 2, iny::write_class::Weak, bank & 1);
      const AxiBurst desc = write_of(rng, descriptor, kDescriptorId, iny::write_class::Strong);
      Bytes want_x = write_value(write_value(host_line(h, x), strong), weak);
      const Bytes want_d = write_value(host_line(h, descriptor), desc);
      const size_t ops_from = f.probe.ops.size();
      b.engines[p]->push(weak);
      b.engines[p]->push(desc);
      b.run(300);
      release_all(b);
      const std::string name = "weak write behind a strong write of its line, cap " + std::to_string(cap) +
                               ", bank " + std::to_string(bank);
      if (!settle(b, 20000, name.c_str())) return false;
      expect_okay(b, f, ops_from, name.c_str());
      const LinkEvent *weak_req = nullptr;
      for (const LinkEvent *e : events_of(h, from, Link::D2hReq, x))
        if (e->opcode == iny::d2h_req::WOWrInv || e->opcode == iny::d2h_req::WOWrInvF) weak_req = e;
      const LinkEvent *desc_req = first_event(h, from, Link::D2hReq, descriptor);
      const LinkEvent *ext = weak_req ? rsp_event(h, from, weak_req->id, iny::h2d_rsp::ExtCmp) : nullptr;
      if (!weak_req || !desc_req || !ext || desc_req->cycle <= ext->cycle)
        FAIL(b, "%s: the descriptor did not follow the weak write's ExtCmp", name.c_str());
      expect_host(b, x, want_x, name.c_str());
      expect_host(b, descriptor, want_d, name.c_str());
      set_ordered(b, p, 0);
    }

  // weak bursts striding the four banks from one port
  for (int cap = 1; cap <= 4; ++cap) {
    ++group;
    set_weak_cap(b, cap);
    std::vector<std::pair<int, AxiBurst>> bursts;
    for (int k = 0; k < 6; ++k) {
      // 8 consecutive lines fall in all four banks, and a 16-line stride keeps each burst inside its 4 KiB page
      AxiBurst burst = line_burst(rng, true, (group << 32) + 16 * static_cast<uint64_t>(k), 8,
                                  static_cast<uint8_t>(k), iny::write_class::Weak);
      bursts.push_back({cap % kPorts, burst});
    }
    const std::string name = "weak bursts over the four banks from one port, cap " + std::to_string(cap);
    if (!run_writes(b, f, bursts, name.c_str())) return false;
  }

  // one bank, then the cap at 1
  {
    ++group;
    set_weak_cap(b, 2);
    const int bank = static_cast<int>(rng.below(4));
    std::vector<std::pair<int, AxiBurst>> bursts;
    for (int k = 0; k < 400; ++k)
      bursts.push_back({k % kPorts, write_of(rng, bank_line(group, bank, k % 64, k / 64), static_cast<uint8_t>(k % 16),
                                             iny::write_class::Weak, k % 7 == 0)});
    if (!run_writes(b, f, bursts, "400 weak writes into one bank at cap 2", 200000)) return false;
    set_weak_cap(b, 1);
    bursts.clear();
    for (int k = 0; k < 40; ++k)
      bursts.push_back({k % kPorts, write_of(rng, bank_line(group, k % 4, k / 4, 8), static_cast<uint8_t>(k % 16),
                                             iny::write_class::Weak)});
    if (!run_writes(b, f, bursts, "weak writes at cap 1 after them")) return false;
  }
  set_weak_cap(b, 32);

  // ownership writes while ALLOC_EN changes
  for (int policy = 0; policy < 3; ++policy) {
    ++group;
    set_ctrl(b, true, policy);
    h.knobs.go_s = 1.0;
    std::vector<std::pair<int, AxiBurst>> reads;
    for (int k = 0; k < 32; ++k) reads.push_back({k % kPorts, read_burst(bank_line(group, k % 4, k / 4, 0), 1)});
    if (!run_writes(b, f, reads, "the S lines")) return false;
    h.knobs.go_s = 0.0;
    const size_t ops_from = f.probe.ops.size();
    for (int k = 0; k < 64; ++k) {
      const uint64_t line = bank_line(group, k % 4, (k / 4) % 8, k < 32 ? 0 : 1);
      b.engines[k % kPorts]->push(write_of(rng, line, static_cast<uint8_t>(k % 16), iny::write_class::Ownership,
                                           k % 3 == 0));
    }
    bool alloc = true;
    const std::string name = "ownership writes with ALLOC_EN changing, CLEAN_VICTIM " + std::to_string(policy);
    for (int n = 0; n < 4000 && !(all_idle(b) && n > 100) && !b.fatal(); n += 5) {
      alloc = !alloc;
      set_ctrl(b, alloc, policy);
      b.run(5);
    }
    set_ctrl(b, true, policy);
    if (!settle(b, 30000, name.c_str())) return false;
    expect_okay(b, f, ops_from, name.c_str());
  }
  set_ctrl(b, true, 0);

  // whole-cache flushes under a strong-write stream
  {
    ++group;
    auto next = std::make_shared<int>(0);
    for (int p = 0; p < 2; ++p)
      b.engines[p]->refill = [&, next, p](AxiEngine &e, uint64_t) {
        if (e.writes_queued() >= 2) return;
        const int n = (*next)++;
        e.push(write_of(e.rng(), bank_line(group, n % 4, n / 4 % 64, 2 + n / 256), static_cast<uint8_t>(n % 16),
                        iny::write_class::Strong, n % 3 == 0));
      };
    int flushes = 0;
    for (int k = 0; k < 20 && !b.fatal(); ++k) {
      b.run(20 + rng.below(200));
      csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
      const uint64_t start = b.cycle();
      while (!b.fatal()) {
        const uint32_t status = csr_read(b, INY_REG_FLUSH_STATUS);
        if (!(status & INY_FLUSH_STATUS_BUSY_MASK)) {
          if (status & INY_FLUSH_STATUS_ERROR_MASK) FAIL(b, "flush %d under strong writes ended with ERROR", k);
          break;
        }
        if (b.cycle() - start > 100000) {
          FAIL(b, "flush %d under strong writes still busy", k);
          return false;
        }
        b.run(8);
      }
      ++flushes;
    }
    for (int p = 0; p < 2; ++p) b.engines[p]->refill = nullptr;
    if (!settle(b, 40000, "the strong-write stream")) return false;
    printf("%s: %d whole-cache flushes under %d strong writes\n", g_test, flushes, *next);
  }
  // held strong writes beside read misses with M victims: 64 over the four banks with 3 victims in each, then 17
  // in one bank with 4 victims there
  for (int one_bank = 0; one_bank < 2; ++one_bank) {
    ++group;
    const int bank = static_cast<int>(rng.below(4));
    const int writes = one_bank ? 17 : 64;
    const int victims = one_bank ? 4 : 12;
    std::vector<std::pair<int, AxiBurst>> prep;
    for (int k = 0; k < (one_bank ? 16 : 64); ++k) {
      const int set_bank = one_bank ? bank : k % 4;
      prep.push_back({k % kPorts, write_of(rng, bank_line(group, set_bank, 30, one_bank ? k : k / 4),
                                           static_cast<uint8_t>(k % 16), iny::write_class::Ownership)});
    }
    if (!run_writes(b, f, prep, "the M sets")) return false;
    const size_t from = h.events.size();
    const size_t ops_from = f.probe.ops.size();
    h.knobs.hold_writes = true;
    for (int k = 0; k < writes; ++k)
      b.engines[k % kPorts]->push(write_of(rng, bank_line(group, one_bank ? bank : k % 4, 40 + k / 4, k % 4),
                                           static_cast<uint8_t>(k % 16), iny::write_class::Strong));
    if (!b.run_until([&] { return requests_of(h, from, iny::d2h_req::ItoMWr) >= static_cast<size_t>(writes); }, 6000,
                     "the held strong writes"))
      return false;
    const size_t reads_from = f.probe.ops.size();
    const size_t dirty_from = h.events.size();
    for (int k = 0; k < victims; ++k)
      b.engines[k % kPorts]->push(read_burst(bank_line(group, one_bank ? bank : k % 4, 30, 16 + (one_bank ? k : k / 4)),
                                             static_cast<uint8_t>(k)));
    const std::string name = std::to_string(victims) + " read misses with M victims beside " +
                             std::to_string(writes) + " held strong writes" + (one_bank ? " of their bank" : "");
    auto reads_done = [&] {
      size_t done = 0;
      for (size_t i = reads_from; i < f.probe.ops.size(); ++i)
        done += !f.probe.ops[i].write && f.probe.ops[i].answered;
      return done;
    };
    const uint64_t waited = b.cycle();
    while (reads_done() < static_cast<size_t>(victims) && !b.fatal() && b.cycle() - waited < 6000) b.step();
    if (reads_done() < static_cast<size_t>(victims))
      FAIL(b, "%s: %zu reads answered after 6,000 cycles and %zu DirtyEvicts sent, with %d write trackers free by the "
           "count of the specification",
           name.c_str(), reads_done(), requests_of(h, dirty_from, iny::d2h_req::DirtyEvict), 80 - writes);
    else
      printf("%s: %s completed, %zu DirtyEvicts\n", g_test, name.c_str(),
             requests_of(h, dirty_from, iny::d2h_req::DirtyEvict));
    release_all(b);
    if (!settle(b, 40000, "the held strong writes and the victims")) return false;
    expect_okay(b, f, ops_from, name.c_str());
  }
  return wrap_up(b, f);
}

namespace {

size_t count_channel(const HostModel &h, size_t from, Link channel) {
  size_t n = 0;
  for (size_t i = from; i < h.events.size(); ++i) n += h.events[i].channel == channel;
  return n;
}

const char *rsp_name_or_none(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "none";
}

}  // namespace

// BURST OF DIRTY VICTIMS
// Eight sets are filled with M lines, and 16 misses into each set run while the host holds every write-class
// answer, so far more dirty victims want a write tracker than there are write CQIDs. At most 64 write CQIDs may be
// open, none is reused while open, and once the host answers each victim leaves exactly once with its M data.
bool body_victim_burst(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "victim_burst", kTickEnd);
  HostModel &h = b.host;
  constexpr int kSets = 8;
  std::vector<uint64_t> bases, lines;
  for (int set = 0; set < kSets; ++set) {
    bases.push_back(bank_line(0x37, set % 4, 16 + set, 0));
    for (int tag = 0; tag < 16; ++tag) lines.push_back(set_mate(bases.back(), tag));
  }
  std::map<uint64_t, std::vector<uint8_t>> dirty;
  if (!make_dirty(b, rng, lines, &dirty)) return false;

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.stats.most_open_writes = 0;
  h.knobs.hold_writes = true;
  for (int tag = 16; tag < 32; ++tag)
    for (int set = 0; set < kSets; ++set)
      b.engines[(set + tag) % kPorts]->push(read_burst(set_mate(bases[set], tag), static_cast<uint8_t>(tag % kAxiIds)));
  if (!b.run_until([&] { return h.open_writes() == 64; }, 6000, "64 write CQIDs open")) return false;
  b.run(3000);
  const int open_held = h.open_writes();
  if (open_held != 64) FAIL(b, "%d write CQIDs open while the host held them, expected 64", open_held);
  printf("%s: %d write CQIDs open while held, %zu DirtyEvicts sent\n", g_test, open_held,
         static_cast<size_t>(std::count_if(h.events.begin() + static_cast<long>(from), h.events.end(),
                                           [](const LinkEvent &e) {
                                             return e.channel == Link::D2hReq && e.opcode == iny::d2h_req::DirtyEvict;
                                           })));
  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 60000, "the victims and the misses")) return false;

  if (h.stats.most_open_writes > 64) FAIL(b, "%d write CQIDs open at once", h.stats.most_open_writes);
  int victims = 0;
  for (uint64_t line : lines) {
    const auto evicts = events_of(h, from, Link::D2hReq, line, iny::d2h_req::DirtyEvict);
    if (evicts.empty()) continue;
    ++victims;
    int real = 0;
    bool right = true;
    for (const LinkEvent *e : events_of(h, from, Link::D2hData, line, 0)) {
      if (e->bogus) continue;
      ++real;
      right = right && same(e->data, dirty[line]);
    }
    if (evicts.size() != 1 || real != 1 || !right)
      FAIL(b, "line 0x%llx: %zu DirtyEvicts and %d pull data messages with Bogus 0%s, expected one of each with the "
           "M data", static_cast<unsigned long long>(line), evicts.size(), real, right ? "" : " (wrong data)");
  }
  if (victims <= 64) FAIL(b, "only %d dirty victims, the burst needs more than the 64 write CQIDs", victims);
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i)
    if (f.probe.ops[i].resp != iny::axi_resp::OKAY)
      FAIL(b, "miss on line 0x%llx answered SLVERR", static_cast<unsigned long long>(f.probe.ops[i].line));
  printf("%s: %d dirty victims of %zu M lines, at most %d write CQIDs open\n", g_test, victims, lines.size(),
         h.stats.most_open_writes);
  expect_log(b, g_test, f.log, "after the victims");
  return wrap_up(b, f);
}

// SNOOP OF AN EVICT WITHOUT A CQID
// X (dirty) and Y (clean, CleanEvict policy) become victims while their evicts cannot issue, first with D2H Req
// credits at zero and then with every write CQID bound to a held strong write. SnpInv X answers RspIFwdM with
// the M data, SnpInv Y answers RspIHitSE, and no evict of either line follows.
namespace {

bool cancel_unbound_run(Bench &b, Rng &rng, int index, bool dirty, bool by_cqids) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(0x38, index % 4, 8 + index, 0);
  uint8_t written[kLineBytes] = {};
  if (!own_line(b, rng, x, dirty, written)) return false;
  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  if (!fill_ways(b, x)) return false;
  if (by_cqids) {
    if (!bind_write_cqids(b, rng, 0x39 + static_cast<uint64_t>(index), 2)) return false;
  } else if (!drain_req_credits(b, 0x50 + static_cast<uint64_t>(index))) {
    return false;
  }
  AxiEngine &engine = *b.engines[1];
  const uint64_t ar = engine.stats.ar;
  engine.push(read_burst(set_mate(x, 16), 0));
  if (!b.run_until([&] { return engine.stats.ar > ar; }, 2000, "the AR of the miss that takes X")) return false;
  b.run(60);

  if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!b.run_until([&] { return first_event(h, from, Link::D2hRsp, x) != nullptr; }, 2000, "the snoop answer"))
    return false;
  b.run(10);
  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the end of the run")) return false;

  const auto answers = events_of(h, from, Link::D2hRsp, x);
  const auto data = events_of(h, from, Link::D2hData, x, 1);
  const int evicts = static_cast<int>(events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size() +
                                      events_of(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvict).size() +
                                      events_of(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvictNoData).size());
  const uint32_t expect = dirty ? iny::d2h_rsp::RspIFwdM : iny::d2h_rsp::RspIHitSE;
  const uint32_t answer = answers.empty() ? 99 : answers.front()->opcode;
  const char *how = by_cqids ? "every write CQID bound" : "D2H Req credits at zero";
  if (answers.size() != 1 || answer != expect)
    FAIL(b, "run %d (%s): SnpInv of %s X answered %s, expected %s", index, how, dirty ? "dirty" : "clean",
         rsp_name_or_none(answer), rsp_name_or_none(expect));
  if (dirty && (data.size() != 1 || data.front()->bogus || memcmp(data.front()->data, written, kLineBytes)))
    FAIL(b, "run %d (%s): %zu snoop data messages for dirty X, expected one with the M data and Bogus 0", index, how,
         data.size());
  if (!dirty && !data.empty()) FAIL(b, "run %d (%s): snoop data for clean X", index, how);
  if (evicts) FAIL(b, "run %d (%s): %d evicts of X after the snoop took it", index, how, evicts);
  printf("%s: run %d %s X, %s, answer %s, snoop data %zu, evicts %d\n", g_test, index, dirty ? "dirty" : "clean", how,
         rsp_name_or_none(answer), data.size(), evicts);
  return !b.fatal();
}

}  // namespace

bool body_cancel_unbound_evict(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "cancel_unbound_evict", kTickEnd);
  int index = 0;
  for (int by_cqids = 0; by_cqids < 2; ++by_cqids)
    for (int dirty = 1; dirty >= 0; --dirty)
      for (int repeat = 0; repeat < 2; ++repeat)
        if (!cancel_unbound_run(b, rng, index++, dirty != 0, by_cqids != 0)) return false;
  expect_log(b, g_test, f.log, "after the snoops");
  return wrap_up(b, f);
}

// ANSWERS FOR WRITE CQIDS NOT BOUND
// Strong writes wait with D2H Req credits at zero, so their write-tracker entries hold no CQID. An H2D Rsp of
// every write-class opcode and an H2D Data for each write CQID are dropped and logged as ILLEGAL_MESSAGE with
// address 0, nothing is sent on D2H Data, and the writes complete normally once credits return.
bool body_rsp_unbound_cqid(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "rsp_unbound_cqid", kTickEnd);
  HostModel &h = b.host;
  if (!drain_req_credits(b, 0x3C)) return false;
  std::map<uint64_t, std::vector<uint8_t>> written;
  for (int n = 0; n < 8; ++n) {
    const uint64_t line = fresh(0x3D, n);
    AxiBurst w = line_burst(rng, true, line, 1, static_cast<uint8_t>(n), 2);
    written[line].assign(w.beats[0].data, w.beats[0].data + kLineBytes);
    b.engines[n % kPorts]->push(w);
  }
  b.run(300);
  const size_t from = h.events.size();
  if (h.open_writes() != 0) FAIL(b, "%d write requests sent with D2H Req credits at zero", h.open_writes());

  static const uint32_t kOps[] = {iny::h2d_rsp::GO_WritePull, iny::h2d_rsp::WritePull,
                                  iny::h2d_rsp::Fast_GO_WritePull, iny::h2d_rsp::ExtCmp,
                                  iny::h2d_rsp::GO_ERR_WritePull, iny::h2d_rsp::GO};
  for (uint32_t cqid = iny::kCqidWriteBase; cqid < iny::kCqidClflushBase; ++cqid) {
    h.send_raw_rsp(kOps[cqid % 6], cqid, iny::go_state::I, 0x600 + cqid);
    f.log.event(err_class::IllegalMessage, b.cycle(), cqid, false, 0);
    b.run(cqid == iny::kCqidWriteBase ? 40 : 3);
  }
  uint8_t junk[kLineBytes];
  memset(junk, 0x5A, sizeof junk);
  h.send_raw_data(iny::kCqidWriteBase + 7, junk, false);
  f.log.event(err_class::IllegalMessage, b.cycle(), iny::kCqidWriteBase + 7, false, 0);
  b.run(80);
  if (count_channel(h, from, Link::D2hData)) FAIL(b, "D2H Data sent for a write CQID that no request holds");
  expect_log(b, g_test, f.log, "after the messages for unbound CQIDs");

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the held writes")) return false;
  for (const auto &entry : written) {
    const Op *op = f.probe.find(true, entry.first);
    if (!op || op->resp != iny::axi_resp::OKAY)
      FAIL(b, "strong write to line 0x%llx did not complete with OKAY", static_cast<unsigned long long>(entry.first));
    uint8_t memory[kLineBytes];
    h.line(entry.first, memory);
    if (!same(memory, entry.second))
      FAIL(b, "host memory of line 0x%llx is not the written line", static_cast<unsigned long long>(entry.first));
  }
  expect_log(b, g_test, f.log, "after the writes");
  return wrap_up(b, f);
}

// CQID BOUND AGAIN WITH A LATE DUPLICATE
// A WOWrInvF retires on CQID C, and a duplicate of its ExtCmp arrives while C is free. Strong writes then run
// until one is given C again, and duplicates of the earlier use (ExtCmp, Fast_GO_WritePull and H2D Data) arrive
// while that ItoMWr waits. Each duplicate is dropped and logged, with address 0 while C is free and with the
// new line while it is bound, and the new write completes normally.
bool body_cqid_rebind_dup(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "cqid_rebind_dup", kTickEnd);
  HostModel &h = b.host;
  const uint64_t a = fresh(0x3E, 0);
  size_t from = h.events.size();
  b.engines[0]->push(line_burst(rng, true, a, 1, 0, 1));
  if (!b.run_until([&] { return all_idle(b); }, 5000, "the weak write")) return false;
  const LinkEvent *first = first_event(h, from, Link::D2hReq, a, iny::d2h_req::WOWrInvF);
  if (!first) {
    FAIL(b, "weak write sent no WOWrInvF");
    return false;
  }
  const uint32_t c = first->id;
  h.send_raw_rsp(iny::h2d_rsp::ExtCmp, c, 0, 0);
  f.log.event(err_class::IllegalMessage, b.cycle(), c, false, 0);
  b.run(40);
  expect_log(b, g_test, f.log, "duplicate ExtCmp while the CQID is free");

  // strong writes one at a time until one is given C
  h.knobs.hold_writes = true;
  uint64_t line = 0;
  uint8_t data[kLineBytes] = {};
  int tries = 0;
  for (; tries < 80; ++tries) {
    line = fresh(0x3E, 1 + tries);
    AxiBurst w = line_burst(rng, true, line, 1, static_cast<uint8_t>(tries % kAxiIds), 2);
    memcpy(data, w.beats[0].data, kLineBytes);
    from = h.events.size();
    b.engines[1]->push(w);
    if (!b.run_until([&] { return first_event(h, from, Link::D2hReq, line) != nullptr; }, 3000, "the ItoMWr"))
      return false;
    if (first_event(h, from, Link::D2hReq, line)->id == c) break;
    h.release_answers(b.cycle());
    if (!b.run_until([&] { return all_idle(b); }, 5000, "a strong write that took another CQID")) return false;
  }
  if (tries == 80) {
    FAIL(b, "CQID %u not given again in 80 strong writes", c);
    return false;
  }
  printf("%s: CQID %u given again after %d other strong writes\n", g_test, c, tries);
  b.run(8);
  h.send_raw_rsp(iny::h2d_rsp::ExtCmp, c, 0, 0);
  f.log.event(err_class::IllegalMessage, b.cycle(), c, false, line);
  b.run(30);
  h.send_raw_rsp(iny::h2d_rsp::Fast_GO_WritePull, c, 0, 0x7F0);
  f.log.event(err_class::IllegalMessage, b.cycle(), c, false, line);
  b.run(30);
  uint8_t junk[kLineBytes];
  memset(junk, 0x3C, sizeof junk);
  h.send_raw_data(c, junk, false);
  f.log.event(err_class::IllegalMessage, b.cycle(), c, false, line);
  b.run(40);
  expect_log(b, g_test, f.log, "duplicates while the CQID is bound again");
  if (!events_of(h, from, Link::D2hData, line).empty()) FAIL(b, "a duplicate made the ItoMWr send its data");

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 5000, "the new use of the CQID")) return false;
  const auto pulls = events_of(h, from, Link::D2hData, line, 0);
  if (pulls.size() != 1 || memcmp(pulls.front()->data, data, kLineBytes))
    FAIL(b, "new use of CQID %u sent %zu pull data messages, expected one with the written line", c, pulls.size());
  const Op *op = nullptr;
  for (const Op &o : f.probe.ops)
    if (o.write && o.line == line) op = &o;
  if (!op || op->resp != iny::axi_resp::OKAY) FAIL(b, "new use of CQID %u did not complete with OKAY", c);
  expect_log(b, g_test, f.log, "after the new use");
  return wrap_up(b, f);
}

// WRITE ANSWERS STOPPED, READS ANSWERED
// Two sets in two banks are filled with M lines. The host stops answering write-class requests, and 64 strong
// writes bind every write CQID and time out. That leaves 16 spare write trackers, of which the two banks without a
// miss each keep one in reserve for their own victims (specification, "CQID map"), so 14 misses in the two sets
// take the other 14 spares for their dirty victims and are served, and those trackers time out without a CQID.
// Reads of all 32 M lines then answer within the timeout bound, with SLVERR exactly for the victims. Once the host
// answers again every dirty line reaches host memory exactly once with Bogus 0.
bool body_write_stall_reads(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "write_stall_reads", kTickEnd);
  HostModel &h = b.host;
  constexpr uint32_t kTick = 128;
  constexpr uint32_t kNoCqid = 4095;
  constexpr int kSpare = 16;
  // every write tracker may time out on one tick, two cycles each
  constexpr uint64_t kBound = 8 * kTick + 16 + 2 * (64 + kSpare - 1) + kAnswerSlack;
  std::vector<uint64_t> lines;
  for (int set = 0; set < 2; ++set)
    for (int tag = 0; tag < 16; ++tag) lines.push_back(bank_line(0x44, set * 3, 12 + set, tag));
  std::map<uint64_t, std::vector<uint8_t>> dirty;
  if (!make_dirty(b, rng, lines, &dirty)) return false;

  set_tick(b, kTick);
  const size_t from = h.events.size();
  const size_t strong_from = f.probe.ops.size();
  if (!bind_write_cqids(b, rng, 0x45)) return false;
  std::map<uint32_t, uint64_t> strong_cqids;
  for (int n = 0; n < 64; ++n) {
    const LinkEvent *req = first_event(h, from, Link::D2hReq, fresh(0x45, n));
    if (req) strong_cqids[req->id] = req->line;
  }

  // misses that need a dirty victim each, as many as the spares that the banks without a miss leave
  std::set<int> miss_banks;
  for (int n = 0; n < kSpare; ++n) miss_banks.insert(bank_of(set_mate(lines[n % 2 ? 16 : 0], 16 + n / 2)));
  const size_t served = kSpare - (4 - miss_banks.size());
  const size_t miss_from = f.probe.ops.size();
  for (size_t n = 0; n < served; ++n)
    b.engines[n % kPorts]->push(read_burst(set_mate(lines[n % 2 ? 16 : 0], 16 + n / 2), static_cast<uint8_t>(n)));
  auto misses_answered = [&] {
    size_t n = 0;
    for (size_t i = miss_from; i < f.probe.ops.size(); ++i) n += f.probe.ops[i].answered;
    return n;
  };
  const uint64_t miss_limit = b.cycle() + 4000;
  while (misses_answered() < served && b.cycle() < miss_limit && !b.fatal()) b.step();
  uint64_t last_miss = 0;
  for (size_t i = miss_from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (!op.answered) {
      FAIL(b, "miss on line 0x%llx accepted at %llu not answered in 4000 cycles, a spare write tracker should take "
           "its victim", static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.accept));
      continue;
    }
    if (op.resp != iny::axi_resp::OKAY)
      FAIL(b, "miss on line 0x%llx with a spare write tracker answered SLVERR", static_cast<unsigned long long>(op.line));
    const LinkEvent *req = first_event(h, from, Link::D2hReq, op.line);
    if (req) last_miss = std::max(last_miss, req->cycle);
  }

  // reads of every M line
  b.run(64);
  const size_t read_from = f.probe.ops.size();
  for (int n = 0; n < 32; ++n) b.engines[n % kPorts]->push(read_burst(lines[n], static_cast<uint8_t>(8 + n / kPorts)));
  const uint64_t give_up = b.cycle() + kBound + 600;
  while (!engines_idle(b) && b.cycle() < give_up && !b.fatal()) b.step();
  int late = 0;
  for (size_t i = read_from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    const uint64_t limit = std::max(op.accept, last_miss) + kBound;
    if (!op.answered || op.answer > limit) {
      if (late++ < 8)
        FAIL(b, "read of M line 0x%llx accepted at %llu %s, bound %llu (8 ticks from the last victim's miss)",
             static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.accept),
             op.answered ? "answered late" : "not answered", static_cast<unsigned long long>(limit));
    }
  }
  for (size_t i = strong_from; i < miss_from; ++i)
    if (f.probe.ops[i].resp != iny::axi_resp::SLVERR || !f.probe.ops[i].answered)
      FAIL(b, "held strong write to line 0x%llx not answered SLVERR", static_cast<unsigned long long>(f.probe.ops[i].line));
  const LogRegisters stalled = read_log(b);
  print_log(g_test, "log during the stall", stalled);

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the late answers")) return false;
  const size_t flush_from = h.events.size();
  std::set<uint64_t> victims;
  for (size_t i = from; i < flush_from; ++i)
    if (h.events[i].channel == Link::D2hReq && h.events[i].opcode == iny::d2h_req::DirtyEvict)
      victims.insert(h.events[i].line);
  int wrong = 0;
  for (size_t i = read_from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    const bool victim = victims.count(op.line) != 0;
    if (op.answered && op.resp != (victim ? iny::axi_resp::SLVERR : iny::axi_resp::OKAY) && wrong++ < 8)
      FAIL(b, "read of %s line 0x%llx answered %s", victim ? "victim" : "cached M",
           static_cast<unsigned long long>(op.line), op.resp == iny::axi_resp::OKAY ? "OKAY" : "SLVERR");
  }
  if (victims.size() != served) FAIL(b, "%zu dirty victims during the stall, expected %zu", victims.size(), served);

  // The strong writes and the victims can time out on one tick, and the order of several events of one source is
  // not specified, so the record may hold any of them: a strong write by its CQID, or a victim by its line.
  const uint32_t recorded = (stalled.first_class & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
  const uint64_t recorded_line =
      ((static_cast<uint64_t>(stalled.addr_hi) << 32) | stalled.addr_lo) >> 6;
  auto pick = strong_cqids.find(recorded);
  const bool victim_first = recorded == kNoCqid && victims.count(recorded_line) != 0;
  if (pick == strong_cqids.end() && !victim_first) {
    FAIL(b, "ERR_FIRST_CLASS ID %u with line 0x%llx is none of the timed-out strong writes and victims", recorded,
         static_cast<unsigned long long>(recorded_line));
    pick = strong_cqids.begin();
  }
  if (victim_first) f.log.event(err_class::Timeout, 1, kNoCqid, false, recorded_line);
  if (pick != strong_cqids.end()) f.log.event(err_class::Timeout, 0, pick->first, false, pick->second);
  for (const auto &entry : strong_cqids)
    if (entry.first != recorded) f.log.event(err_class::Timeout, 0, entry.first, false, entry.second);
  for (uint64_t line : victims)
    if (!victim_first || line != recorded_line) f.log.event(err_class::Timeout, 1, kNoCqid, false, line);
  f.log.orphaned(static_cast<int>(strong_cqids.size() + victims.size()));
  LogRegisters want = f.log.registers();
  int cls = -1;
  if (const char *field = ErrorLogModel::differs(want, stalled, &cls)) {
    FAIL(b, "during the stall: %s%s differs from the model", field, cls >= 0 ? std::to_string(cls).c_str() : "");
    print_log(g_test, "expected", want);
  }
  f.log.orphan_freed(static_cast<int>(strong_cqids.size() + victims.size()));
  expect_log(b, g_test, f.log, "after the late answers");

  if (!b.flush_cache()) return false;
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the flush")) return false;
  int once = 0;
  for (const auto &entry : dirty) {
    int real = 0;
    for (const LinkEvent *e : events_of(h, from, Link::D2hData, entry.first))
      real += !e->bogus && same(e->data, entry.second);
    if (real != 1)
      FAIL(b, "dirty line 0x%llx reached the host %d times with Bogus 0", static_cast<unsigned long long>(entry.first),
           real);
    else
      ++once;
  }
  printf("%s: %zu victims, %d of %zu dirty lines reached the host exactly once, %d reads late\n", g_test,
         victims.size(), once, dirty.size(), late);
  return wrap_up(b, f);
}
