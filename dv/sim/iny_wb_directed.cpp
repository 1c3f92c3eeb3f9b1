#include "iny_wb_directed.h"

#include <algorithm>
#include <cstring>
#include <vector>

#include "iny_dcoh_regs.h"
#include "iny_directed_log.h"
#include "iny_traffic.h"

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

const char *g_test = "wb";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

// ERROR LOG
void clear_log(Bench &b) {
  for (int n = 0; n < INY_ERR_CLASSES; ++n) csr_write(b, INY_REG_ERR_COUNT(n), 0);
  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
}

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

uint64_t push_op(Bench &b, int port, const AxiBurst &burst) {
  AxiEngine &engine = *b.engines[port];
  const uint64_t before = burst.write ? engine.stats.aw : engine.stats.ar;
  engine.push(burst);
  b.run_until([&] { return (burst.write ? engine.stats.aw : engine.stats.ar) > before; }, 2000,
              "an address handshake");
  return b.cycle() - 1;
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

void merge(uint8_t *line, const WriteBeat &beat) {
  for (int i = 0; i < kLineBytes; ++i)
    if (beat.strb >> i & 1) line[i] = beat.data[i];
}

void begin(Bench &b, const char *name, uint32_t tick) {
  g_test = name;
  watch(b);
  b.host.clear_faults();
  set_tick(b, tick);
  clear_log(b);
}

bool wrap_up(Bench &b) {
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
  begin(b, "wr_cqids_held", kTick);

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
  return wrap_up(b);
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
  begin(b, "wr_timeout_bulk", kTick);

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
  return wrap_up(b);
}
