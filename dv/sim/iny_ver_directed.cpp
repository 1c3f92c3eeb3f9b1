#include "iny_ver_directed.h"

#include <algorithm>
#include <deque>
#include <string>
#include <vector>

#include "iny_dcoh_regs.h"
#include "iny_directed_log.h"
#include "iny_log_model.h"
#include "iny_traffic.h"

namespace {

using iny::ErrorLogModel;
using iny::LogRegisters;
namespace err_class = iny::err_class;

const char *g_test = "ver";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

// AXI OPERATIONS
// Every burst here covers one line, so one AXI answer belongs to one line operation.
struct Op {
  bool write = false;
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;
  uint64_t accept = 0;
  bool answered = false;
  uint32_t resp = 0;
  uint64_t answer = 0;
};

class OpProbe {
 public:
  void attach(Bench &b) {
    ops.clear();
    for (auto &kind : open_)
      for (auto &port : kind)
        for (auto &id : port) id.clear();
    for (auto &engine : b.engines) {
      const int port = engine->port();
      engine->on_ar = [this, port](const AxiBurst &burst, uint64_t c) { take(false, port, burst, c); };
      engine->on_aw = [this, port](const AxiBurst &burst, uint64_t c) { take(true, port, burst, c); };
      engine->on_r = [this](const AxiR &r) { answer(false, r.port, r.id, r.resp, r.cycle, r.last); };
      engine->on_b = [this](const AxiB &x) { answer(true, x.port, x.id, x.resp, x.cycle, true); };
    }
  }

  static void detach(Bench &b) {
    for (auto &engine : b.engines) {
      engine->on_ar = nullptr;
      engine->on_aw = nullptr;
      engine->on_r = nullptr;
      engine->on_b = nullptr;
    }
  }

  // the last operation of the line from the given index on
  const Op *find(size_t from, bool write, uint64_t line) const {
    const Op *found = nullptr;
    for (size_t i = from; i < ops.size(); ++i)
      if (ops[i].write == write && ops[i].line == line) found = &ops[i];
    return found;
  }

  std::vector<Op> ops;

 private:
  void take(bool write, int port, const AxiBurst &burst, uint64_t cycle) {
    Op op;
    op.write = write;
    op.port = port;
    op.id = burst.id;
    op.line = burst.addr >> 6;
    op.accept = cycle;
    open_[write][port][burst.id].push_back(ops.size());
    ops.push_back(op);
  }

  void answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, bool last) {
    auto &queue = open_[write][port][id & (kAxiIds - 1)];
    if (queue.empty()) return;
    Op &op = ops[queue.front()];
    if (resp != iny::axi_resp::OKAY) op.resp = resp;
    if (!last) return;
    op.answered = true;
    op.answer = cycle;
    queue.pop_front();
  }

  std::deque<size_t> open_[2][kPorts][kAxiIds];
};

// LINK EVENTS
std::vector<const LinkEvent *> events_of(const HostModel &h, size_t from, Link channel, uint64_t line,
                                         int opcode = -1) {
  std::vector<const LinkEvent *> found;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      found.push_back(&e);
  }
  return found;
}

const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      return &e;
  }
  return nullptr;
}

const LinkEvent *rsp_for(const HostModel &h, size_t from, uint32_t cqid) {
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dRsp && h.events[i].id == cqid) return &h.events[i];
  return nullptr;
}

const LinkEvent *snoop_of(const HostModel &h, size_t from, uint64_t line) {
  return first_event(h, from, Link::H2dReq, line);
}

// STEPS
void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = false;
  b.host.release_answers(b.cycle());
}

uint32_t pick_snoop_op(Rng &rng) {
  const uint64_t u = rng.below(3);
  return u == 0 ? iny::h2d_req::SnpInv : (u == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
}

const char *snoop_name(uint32_t op) {
  static const char *names[] = {"SnpData", "SnpInv", "SnpCur"};
  return op < 3 ? names[op] : "snoop";
}

struct Frame {
  OpProbe probe;
  ErrorLogModel log;
};

void begin(Bench &b, Frame &f, const char *name) {
  g_test = name;
  b.host.clear_faults();
  f.probe.attach(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  clear_log(b, f.log);
}

// Leaves the block as the common end of a scenario expects it: no holds and an empty log.
bool wrap_up(Bench &b, Frame &f) {
  if (b.fatal()) return false;
  release_all(b);
  b.run_until([&] { return all_idle(b); }, 60000, "the end of the test");
  clear_log(b, f.log);
  OpProbe::detach(b);
  return !b.fatal();
}

// Offsets reached between two events, printed at the end of a scenario.
struct OffsetSpan {
  int64_t low = INT64_MAX, high = INT64_MIN;
  void add(int64_t v) {
    low = std::min(low, v);
    high = std::max(high, v);
  }
};

// PORT OPERATIONS BESIDE AN ILLEGAL MESSAGE
enum OpKind : int { kReadMiss, kOwnFullMiss, kOwnPartialMiss, kOwnHit, kStrongMiss, kWeakMiss, kOpKinds };

const char *op_kind_name(int kind) {
  static const char *names[] = {"read miss", "full ownership write miss", "partial ownership write miss",
                                "ownership write hit", "strong write miss", "weak write miss"};
  return kind >= 0 && kind < kOpKinds ? names[kind] : "op";
}

AxiBurst op_burst(Rng &rng, int kind, uint64_t line, uint8_t id) {
  switch (kind) {
    case kReadMiss:
      return read_burst(line, id);
    case kOwnPartialMiss:
      return partial_write(rng, line, id);
    case kOwnHit:
      return rng.chance(0.5) ? partial_write(rng, line, id) : line_burst(rng, true, line, 1, id, 0);
    case kStrongMiss:
      return line_burst(rng, true, line, 1, id, 2);
    case kWeakMiss:
      return line_burst(rng, true, line, 1, id, 1);
    default:
      return line_burst(rng, true, line, 1, id, 0);
  }
}

struct Illegal {
  uint32_t opcode;
  uint32_t go_state;
  const char *what;
};

// Not allowed for a RdAny that has had no answer yet. GO_WritePull_Drop is left out, because it logs ILLEGAL_DROP.
const Illegal kReadIllegal[] = {
    {iny::h2d_rsp::ExtCmp, 0, "ExtCmp"},
    {iny::h2d_rsp::WritePull, 0, "WritePull"},
    {iny::h2d_rsp::GO_WritePull, 0, "GO_WritePull"},
    {iny::h2d_rsp::GO_ERR_WritePull, 0, "GO_ERR_WritePull"},
    {iny::h2d_rsp::Fast_GO_WritePull, 0, "Fast_GO_WritePull"},
    {7, 0, "opcode 7"},
    {iny::h2d_rsp::GO, 5, "GO state 5"},
    {iny::h2d_rsp::GO, 7, "GO state 7"},
};

// Not allowed for a CLFlush, which takes GO-I alone.
const Illegal kFlushIllegal[] = {
    {iny::h2d_rsp::GO, iny::go_state::E, "GO-E"},
    {iny::h2d_rsp::GO, iny::go_state::M, "GO-M"},
    {iny::h2d_rsp::GO, iny::go_state::S, "GO-S"},
    {iny::h2d_rsp::GO, iny::go_state::Err, "GO-Err"},
    {iny::h2d_rsp::ExtCmp, 0, "ExtCmp"},
    {iny::h2d_rsp::GO_WritePull, 0, "GO_WritePull"},
    {iny::h2d_rsp::Fast_GO_WritePull, 0, "Fast_GO_WritePull"},
    {7, 0, "opcode 7"},
    {iny::h2d_rsp::GO, 6, "GO state 6"},
};

constexpr uint64_t kGroupIllegal = 0x50;
constexpr uint64_t kOpsLimit = 4000;    // cycles for four port operations with 100 ns answers
constexpr int kOffsetLow = -8;          // port operations pushed this many cycles ahead of the message
constexpr int kOffsetHigh = 8;
constexpr uint32_t kRawUqid = 0x7A0;

struct IllegalStats {
  int rounds = 0;
  OffsetSpan offset;
  int kinds_in_bank[kOpKinds][4] = {};
  int idle_bank_ops = 0;  // operations into a bank with no busy read tracker
  int late_rounds = 0;    // rounds with an operation answered only after T retired
};

// One round: a held tracker T of line X, one illegal H2D Rsp for it, and one operation into each bank at the
// given offset from the message.
bool illegal_round(Bench &b, Frame &f, Rng &rng, bool flush, int round, int offset, int kind_base,
                   IllegalStats &st) {
  HostModel &h = b.host;
  const uint64_t group = kGroupIllegal + static_cast<uint64_t>(round / 64) + (flush ? 8 : 0);
  const int set = round % 64;
  const int tracker_bank = static_cast<int>(rng.below(4));
  const uint64_t x = bank_line(group, tracker_bank, set, 0);
  int kinds[4];
  uint64_t lines[4];
  for (int bank = 0; bank < 4; ++bank) {
    kinds[bank] = (kind_base + bank) % kOpKinds;
    lines[bank] = bank_line(group, bank, set, 1);
  }

  // lines the ownership-write hits find in E
  h.knobs.go_m = 0.0;
  bool warm = false;
  for (int bank = 0; bank < 4; ++bank)
    if (kinds[bank] == kOwnHit) {
      b.engines[bank]->push(read_burst(lines[bank], 0));
      warm = true;
    }
  if (warm && !b.run_until([&] { return all_idle(b); }, 20000, "the lines the hits need")) return false;

  // tracker T, its answer held
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  const int tracker_port = static_cast<int>(rng.below(kPorts));
  h.knobs.hold_answers = true;
  b.engines[tracker_port]->push(flush ? line_burst(rng, true, x, 1, 15, 3) : read_burst(x, 15));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 3000,
                   "the request of T"))
    return false;
  const uint32_t expected_op = flush ? iny::d2h_req::CLFlush : iny::d2h_req::RdAny;
  if (request->opcode != expected_op)
    FAIL(b, "round %d: T of line 0x%llx sent opcode %u, expected %u", round, static_cast<unsigned long long>(x),
         request->opcode, expected_op);
  const uint32_t cqid = request->id;
  h.knobs.hold_answers = false;
  b.run(8);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();

  // the message and the four operations
  const Illegal &bad = flush ? kFlushIllegal[rng.below(sizeof kFlushIllegal / sizeof kFlushIllegal[0])]
                             : kReadIllegal[rng.below(sizeof kReadIllegal / sizeof kReadIllegal[0])];
  const size_t msg_from = h.events.size();
  auto push_ops = [&] {
    for (int bank = 0; bank < 4; ++bank) {
      const int port = (bank + round) % kPorts;
      b.engines[port]->push(op_burst(rng, kinds[bank], lines[bank], static_cast<uint8_t>(round % 15)));
    }
  };
  if (offset >= 0) {
    h.send_raw_rsp(bad.opcode, cqid, bad.go_state, kRawUqid);
    b.run(static_cast<uint64_t>(offset));
    push_ops();
  } else {
    push_ops();
    b.run(static_cast<uint64_t>(-offset));
    h.send_raw_rsp(bad.opcode, cqid, bad.go_state, kRawUqid);
  }

  // every operation completes while T still waits
  auto ops_done = [&] {
    int done = 0;
    for (int bank = 0; bank < 4; ++bank) {
      const Op *op = f.probe.find(ops_from, kinds[bank] != kReadMiss, lines[bank]);
      done += op && op->answered;
    }
    return done == 4;
  };
  const uint64_t wait_from = b.cycle();
  while (!ops_done() && !b.fatal() && b.cycle() - wait_from < kOpsLimit) b.step();
  const LinkEvent *sent = rsp_for(h, msg_from, cqid);
  if (!sent) {
    FAIL(b, "round %d: the illegal %s for CQID %u never transferred", round, bad.what, cqid);
    return false;
  }
  for (int bank = 0; bank < 4; ++bank) {
    const Op *op = f.probe.find(ops_from, kinds[bank] != kReadMiss, lines[bank]);
    if (op) {
      st.offset.add(static_cast<int64_t>(op->accept) - static_cast<int64_t>(sent->cycle));
      ++st.kinds_in_bank[kinds[bank]][bank];
      if (flush || bank != tracker_bank) ++st.idle_bank_ops;
    }
    if (op && op->answered) continue;
    FAIL(b, "round %d: %s of line 0x%llx (bank %d, port %d, %s busy read tracker in the bank) %s at cycle %llu, "
         "no answer %llu cycles after the illegal %s for %s CQID %u (line 0x%llx, bank %d) transferred at cycle "
         "%llu",
         round, op_kind_name(kinds[bank]), static_cast<unsigned long long>(lines[bank]), bank,
         (bank + round) % kPorts, !flush && bank == tracker_bank ? "a" : "no",
         op ? "accepted" : "offered", static_cast<unsigned long long>(op ? op->accept : wait_from),
         static_cast<unsigned long long>(b.cycle() - sent->cycle), bad.what, flush ? "CLFlush" : "RdAny", cqid,
         static_cast<unsigned long long>(x), tracker_bank, static_cast<unsigned long long>(sent->cycle));
  }
  if (!ops_done()) {
    // An operation that waits for T completes once T retires. One that does not is hung for good, and the
    // scenario stops there.
    ++st.late_rounds;
    release_all(b);
    const uint64_t released = b.cycle();
    while (!ops_done() && !b.fatal() && b.cycle() - released < kOpsLimit) b.step();
    for (int bank = 0; bank < 4; ++bank) {
      const Op *op = f.probe.find(ops_from, kinds[bank] != kReadMiss, lines[bank]);
      if (op && op->answered && op->answer > wait_from + kOpsLimit - 1)
        printf("%s: round %d: %s of line 0x%llx (bank %d) answered %llu cycles after T was released\n", g_test, round,
               op_kind_name(kinds[bank]), static_cast<unsigned long long>(lines[bank]), bank,
               static_cast<unsigned long long>(op->answer - released));
    }
    if (!ops_done()) {
      FAIL(b, "round %d: operations still unanswered %llu cycles after T was released", round,
           static_cast<unsigned long long>(kOpsLimit));
      return false;
    }
  }

  // one ILLEGAL_MESSAGE with the CQID and line of T
  f.log.event(err_class::IllegalMessage, sent->cycle, cqid, false, x);
  const std::string when = std::string("round ") + std::to_string(round) + ", " + bad.what + " for CQID " +
                           std::to_string(cqid);
  expect_log(b, g_test, f.log, when.c_str());

  // T then completes on its own answer
  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "T and the operations")) return false;
  const Op *tracker = f.probe.find(ops_from, flush, x);
  if (!tracker || !tracker->answered || tracker->resp != iny::axi_resp::OKAY)
    FAIL(b, "round %d: T of line 0x%llx %s after the illegal %s", round, static_cast<unsigned long long>(x),
         tracker && tracker->answered ? "answered SLVERR" : "not answered", bad.what);
  for (int bank = 0; bank < 4; ++bank) {
    const Op *op = f.probe.find(ops_from, kinds[bank] != kReadMiss, lines[bank]);
    if (op && op->resp != iny::axi_resp::OKAY)
      FAIL(b, "round %d: %s of line 0x%llx answered SLVERR", round, op_kind_name(kinds[bank]),
           static_cast<unsigned long long>(lines[bank]));
  }
  if (events_of(h, from, Link::D2hReq, x).size() != 1)
    FAIL(b, "round %d: line 0x%llx of T sent %zu requests, expected one", round, static_cast<unsigned long long>(x),
         events_of(h, from, Link::D2hReq, x).size());
  ++st.rounds;
  return !b.fatal();
}

bool illegal_busy(Bench &b, Rng &rng, bool flush) {
  Frame f;
  begin(b, f, flush ? "illegal_busy_clflush" : "illegal_busy_read");
  IllegalStats st;
  const int offsets = kOffsetHigh - kOffsetLow + 1;
  const int passes = 2;
  const int start = static_cast<int>(rng.below(kOpKinds));
  for (int pass = 0; pass < passes; ++pass)
    for (int n = 0; n < offsets; ++n) {
      const int round = pass * offsets + n;
      const int offset = kOffsetLow + static_cast<int>((n * 7 + pass * 3) % offsets);
      const int kind_base = (start + pass * 2 + n) % kOpKinds;
      if (!illegal_round(b, f, rng, flush, round, offset, kind_base, st)) return false;
    }
  int pairs = 0;
  for (auto &kind : st.kinds_in_bank)
    for (int n : kind) pairs += n > 0;
  printf("%s: %d rounds, operations accepted %lld to %lld cycles from the illegal message, %d of %d kind and bank "
         "pairs, %d operations into banks with no busy read tracker, %d rounds with an operation held until T "
         "retired\n",
         g_test, st.rounds, static_cast<long long>(st.offset.low), static_cast<long long>(st.offset.high), pairs,
         kOpKinds * 4, st.idle_bank_ops, st.late_rounds);
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}

// SAME-LINE CHAINS
constexpr uint64_t kGroupChain = 0x60;
constexpr uint64_t kGroupSnoop = 0x68;

// An eviction class hitting an M line: the line leaves as a DirtyEvict and the write parks behind it.
AxiBurst evicting_write(Rng &rng, int kind, uint64_t line, uint8_t id) {
  switch (kind) {
    case 0:
      return line_burst(rng, true, line, 1, id, 2);
    case 1: {
      AxiBurst w = line_burst(rng, true, line, 1, id, 2);
      w.beats[0].strb = (rng.next() | 1) & ~(1ull << 63);
      return w;
    }
    case 2:
      return line_burst(rng, true, line, 1, id, 1);
    default:
      return line_burst(rng, true, line, 1, id, 3);
  }
}

const char *evicting_name(int kind) {
  static const char *names[] = {"full strong write", "partial strong write", "weak write", "flush write"};
  return names[kind & 3];
}

struct ChainStats {
  int rounds = 0;
  OffsetSpan read_after_write;  // mode A, read accept minus write accept
  OffsetSpan read_after_pull;   // mode B, read accept minus GO_WritePull transfer
};

// X ends in M, a write of an evicting class parks behind the DirtyEvict of X, and reads of X from other ports
// follow. In mode A the read is pushed 0 to 4 cycles after the write. In mode B a partial ownership write of X
// parks as well, and the read is pushed around the GO_WritePull that lets the chain replay.
bool chain_round(Bench &b, Frame &f, Rng &rng, int round, bool mode_b, int offset, ChainStats &st) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(kGroupChain + static_cast<uint64_t>(round / 64), round % 4, round % 64, 0);
  const int write_port = round % kPorts;
  const int read_port = (round + 1 + static_cast<int>(rng.below(3))) % kPorts;
  const int kind = static_cast<int>(rng.below(4));

  h.knobs.go_m = 0.0;
  b.engines[write_port]->push(line_burst(rng, true, x, 1, 1, 0));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the ownership write that makes X M")) return false;

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_writes = true;
  b.engines[write_port]->push(evicting_write(rng, kind, x, 2));
  if (!mode_b) {
    b.run(static_cast<uint64_t>(offset));
    b.engines[read_port]->push(read_burst(x, 3));
  }
  const LinkEvent *evict = nullptr;
  if (!b.run_until([&] { return (evict = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 3000,
                   "the DirtyEvict of X"))
    return false;
  if (evict->opcode != iny::d2h_req::DirtyEvict)
    FAIL(b, "round %d: %s of M line 0x%llx sent opcode %u first, expected DirtyEvict", round, evicting_name(kind),
         static_cast<unsigned long long>(x), evict->opcode);
  const uint32_t cqid = evict->id;
  b.run(20);

  if (mode_b) {
    int own_port = 0;
    while (own_port == write_port || own_port == read_port) ++own_port;
    b.engines[own_port]->push(partial_write(rng, x, 4));
    b.run(20);
    const size_t rsp_from = h.events.size();
    h.knobs.hold_writes = false;
    const int lead = offset < 0 ? -offset : 0;
    if (lead) {
      b.engines[read_port]->push(read_burst(x, 3));
      b.run(static_cast<uint64_t>(lead));
    }
    h.release_answer(x, b.cycle());
    if (!lead) {
      b.run(static_cast<uint64_t>(offset));
      b.engines[read_port]->push(read_burst(x, 3));
    }
    if (!b.run_until([&] { return rsp_for(h, rsp_from, cqid) != nullptr; }, 2000, "the GO_WritePull of X"))
      return false;
    const LinkEvent *pull = rsp_for(h, rsp_from, cqid);
    if (!b.run_until([&] { return f.probe.find(ops_from, false, x) != nullptr; }, 2000, "the read of X")) return false;
    st.read_after_pull.add(static_cast<int64_t>(f.probe.find(ops_from, false, x)->accept) -
                           static_cast<int64_t>(pull->cycle));
  } else {
    const Op *write = f.probe.find(ops_from, true, x);
    const Op *read = f.probe.find(ops_from, false, x);
    if (write && read)
      st.read_after_write.add(static_cast<int64_t>(read->accept) - static_cast<int64_t>(write->accept));
  }

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the parked chain of X")) return false;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i)
    if (!f.probe.ops[i].answered || f.probe.ops[i].resp != iny::axi_resp::OKAY)
      FAIL(b, "round %d: %s on line 0x%llx %s", round, f.probe.ops[i].write ? "write" : "read",
           static_cast<unsigned long long>(f.probe.ops[i].line), f.probe.ops[i].answered ? "SLVERR" : "unanswered");
  if (events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size() != 1)
    FAIL(b, "round %d: %zu DirtyEvicts of line 0x%llx, expected one", round,
         events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size(), static_cast<unsigned long long>(x));
  ++st.rounds;
  return !b.failed();
}

// SNOOPS AROUND OWNERSHIP-WRITE HITS
enum SnoopCase : int { kSnoopSameLine, kSnoopSameSet, kMissSameSet, kSnoopBehindSnoop, kSnoopCases };

const char *snoop_case_name(int c) {
  static const char *names[] = {"snoop of X around an ownership-write hit on X",
                                "snoop of Y around an ownership-write hit on X",
                                "read miss of the set around an ownership-write hit on its next victim X",
                                "snoop of X around a snoop of Y"};
  return names[c];
}

struct SnoopStats {
  int rounds[kSnoopCases] = {};
  int write_first = 0;   // snoop of X answered with the data of the write
  int x_evicted = 0;     // the miss took X as its victim first, so the write of X missed
  OffsetSpan offset[kSnoopCases];  // second event minus first, at the ports
};

// The set holds lines 0 to 15 with line 0 in way 0 as the pseudo-LRU victim (filled in order, then lines 1 to
// 15 touched in order), or just X and Y. X is E, Y is E or M. The operation under test and the one around it
// are pushed `offset` cycles apart, then X and Y are written and read again so that a stale state left behind
// shows up in the scoreboard.
bool snoop_round(Bench &b, Frame &f, Rng &rng, int round, int which, int offset, SnoopStats &st) {
  HostModel &h = b.host;
  const uint64_t base = bank_line(kGroupSnoop + static_cast<uint64_t>(round / 64), round % 4, round % 64, 0);
  const uint64_t x = base;
  const uint64_t y = set_mate(base, 1);
  AxiEngine &fill_port = *b.engines[0];

  h.knobs.go_m = 0.0;
  if (which == kMissSameSet) {
    for (int tag = 0; tag < 16; ++tag) fill_port.push(read_burst(set_mate(base, tag), 0));
    if (!b.run_until([&] { return all_idle(b); }, 20000, "the set fill")) return false;
    for (int tag = 1; tag < 16; ++tag) fill_port.push(read_burst(set_mate(base, tag), 0));
    if (!b.run_until([&] { return all_idle(b); }, 20000, "the touches of lines 1 to 15")) return false;
  } else {
    fill_port.push(read_burst(x, 0));
    if (rng.chance(0.5))
      fill_port.push(line_burst(rng, true, y, 1, 0, 0));
    else
      fill_port.push(read_burst(y, 0));
    if (!b.run_until([&] { return all_idle(b); }, 20000, "X and Y")) return false;
  }

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  // the snoop ahead of the snoop of X always changes the state of Y
  const uint32_t op_first = rng.chance(0.5) ? iny::h2d_req::SnpInv : iny::h2d_req::SnpData;
  const uint32_t op_second = pick_snoop_op(rng);
  const uint64_t z = set_mate(base, 16 + static_cast<int>(rng.below(8)));
  AxiEngine &own_port = *b.engines[1 + static_cast<int>(rng.below(3))];
  AxiEngine &miss_port = *b.engines[own_port.port() == 3 ? 1 : 3];
  auto first = [&] {
    if (which == kSnoopBehindSnoop)
      h.snoop(y, op_first);
    else
      own_port.push(rng.chance(0.5) ? partial_write(rng, x, 5) : line_burst(rng, true, x, 1, 5, 0));
  };
  auto second = [&] {
    if (which == kSnoopSameLine || which == kSnoopBehindSnoop)
      h.snoop(x, op_second);
    else if (which == kSnoopSameSet)
      h.snoop(y, op_second);
    else
      miss_port.push(read_burst(z, 6));
  };
  if (offset >= 0) {
    first();
    b.run(static_cast<uint64_t>(offset));
    second();
  } else {
    second();
    b.run(static_cast<uint64_t>(-offset));
    first();
  }
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the operations around the hit")) return false;

  // reached offset at the ports
  int64_t at_first = -1, at_second = -1;
  const LinkEvent *snoop_x = snoop_of(h, from, x);
  const LinkEvent *snoop_y = snoop_of(h, from, y);
  const Op *own = f.probe.find(ops_from, true, x);
  const Op *miss = f.probe.find(ops_from, false, z);
  if (which == kSnoopBehindSnoop) {
    if (snoop_y) at_first = static_cast<int64_t>(snoop_y->cycle);
    if (snoop_x) at_second = static_cast<int64_t>(snoop_x->cycle);
  } else {
    if (own) at_first = static_cast<int64_t>(own->accept);
    const LinkEvent *s = which == kSnoopSameLine ? snoop_x : snoop_y;
    if (which == kMissSameSet && miss) at_second = static_cast<int64_t>(miss->accept);
    if (which != kMissSameSet && s) at_second = static_cast<int64_t>(s->cycle);
  }
  if (at_first < 0 || at_second < 0)
    FAIL(b, "round %d (%s): an operation under test never reached the ports", round, snoop_case_name(which));
  else
    st.offset[which].add(at_second - at_first);

  if (which == kSnoopSameLine && snoop_x) {
    for (const LinkEvent *rsp : events_of(h, from, Link::D2hRsp, x))
      st.write_first += rsp->opcode == iny::d2h_rsp::RspIFwdM || rsp->opcode == iny::d2h_rsp::RspSFwdM;
  }
  if (which == kMissSameSet)
    st.x_evicted += !events_of(h, from, Link::D2hReq, x, iny::d2h_req::RdOwn).empty() ||
                    !events_of(h, from, Link::D2hReq, x, iny::d2h_req::RdOwnNoData).empty();

  // X and Y written and read again from other ports
  b.engines[2]->push(partial_write(rng, y, 7));
  b.engines[3]->push(read_burst(x, 8));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the writes and reads after the round")) return false;
  b.engines[1]->push(read_burst(y, 9));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the read of Y")) return false;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i)
    if (!f.probe.ops[i].answered || f.probe.ops[i].resp != iny::axi_resp::OKAY)
      FAIL(b, "round %d (%s, %s then %s): operation on line 0x%llx %s", round, snoop_case_name(which),
           snoop_name(op_first), snoop_name(op_second), static_cast<unsigned long long>(f.probe.ops[i].line),
           f.probe.ops[i].answered ? "SLVERR" : "unanswered");
  ++st.rounds[which];
  return !b.failed();
}

// ILLEGAL DROPS
enum DropCase : int { kDropWeak, kDropEvict, kDropRead, kDropFlush, kDropCases };

const char *drop_case_name(int c) {
  static const char *names[] = {"WOWrInvF of a full weak write", "DirtyEvict ahead of a full strong write",
                                "RdAny of a read miss", "CLFlush of a flush write"};
  return names[c];
}

constexpr uint64_t kGroupDrop = 0x70;

// One request of X held at the host and answered GO_WritePull_Drop first. The drop must be logged once as
// ILLEGAL_DROP with the CQID and line and must change nothing: no data leaves and nothing completes until the
// held legal answer, which then completes the operation with OKAY.
bool drop_round(Bench &b, Frame &f, Rng &rng, int round, int which) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(kGroupDrop, round % 4, round % 64, 0);
  AxiEngine &port = *b.engines[round % kPorts];
  uint32_t expected_op = iny::d2h_req::WOWrInvF;
  AxiBurst write;
  if (which == kDropEvict) {
    h.knobs.go_m = 0.0;
    port.push(line_burst(rng, true, x, 1, 1, 0));
    if (!b.run_until([&] { return all_idle(b); }, 20000, "the ownership write that makes X M")) return false;
    expected_op = iny::d2h_req::DirtyEvict;
    write = line_burst(rng, true, x, 1, 2, 2);
  } else if (which == kDropRead) {
    expected_op = iny::d2h_req::RdAny;
    write = read_burst(x, 2);
  } else if (which == kDropFlush) {
    expected_op = iny::d2h_req::CLFlush;
    write = line_burst(rng, true, x, 1, 2, 3);
  } else {
    write = line_burst(rng, true, x, 1, 2, 1);
  }

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_answers = true;
  port.push(write);
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 3000,
                   "the request of X"))
    return false;
  if (request->opcode != expected_op)
    FAIL(b, "%s: line 0x%llx sent opcode %u, expected %u", drop_case_name(which), static_cast<unsigned long long>(x),
         request->opcode, expected_op);
  const uint32_t cqid = request->id;
  b.run(16);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();
  const size_t drop_from = h.events.size();
  h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, cqid, iny::go_state::I, 0);
  if (!b.run_until([&] { return rsp_for(h, drop_from, cqid) != nullptr; }, 200, "the GO_WritePull_Drop"))
    return false;
  f.log.event(err_class::IllegalDrop, rsp_for(h, drop_from, cqid)->cycle, cqid, false, x);
  b.run(200);
  expect_log(b, g_test, f.log, drop_case_name(which));
  if (!events_of(h, drop_from, Link::D2hData, x).empty() || !events_of(h, drop_from, Link::D2hReq, x).empty())
    FAIL(b, "%s: line 0x%llx sent a message after the GO_WritePull_Drop for CQID %u", drop_case_name(which),
         static_cast<unsigned long long>(x), cqid);
  const Op *early = f.probe.find(ops_from, which != kDropRead, x);
  if (early && early->answered)
    FAIL(b, "%s: the operation of line 0x%llx was answered before its legal answer", drop_case_name(which),
         static_cast<unsigned long long>(x));

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the legal answer after the drop")) return false;
  const Op *op = f.probe.find(ops_from, which != kDropRead, x);
  if (!op || !op->answered || op->resp != iny::axi_resp::OKAY)
    FAIL(b, "%s: the operation of line 0x%llx %s, expected OKAY", drop_case_name(which),
         static_cast<unsigned long long>(x), op && op->answered ? "answered SLVERR" : "not answered");
  // the weak write and the DirtyEvict with the strong write behind it send their data once each
  const size_t pulls = events_of(h, drop_from, Link::D2hData, x, 0).size();
  const size_t expected = which == kDropEvict ? 2 : (which == kDropWeak ? 1 : 0);
  if (pulls != expected)
    FAIL(b, "%s: %zu pull data messages for line 0x%llx after the drop, expected %zu", drop_case_name(which), pulls,
         static_cast<unsigned long long>(x), expected);
  if (which == kDropEvict && events_of(h, from, Link::D2hReq, x, iny::d2h_req::ItoMWr).size() != 1)
    FAIL(b, "%s: the strong write of line 0x%llx sent %zu ItoMWr, expected one", drop_case_name(which),
         static_cast<unsigned long long>(x), events_of(h, from, Link::D2hReq, x, iny::d2h_req::ItoMWr).size());

  // X is read again, a hit when the read installed it
  const size_t read_from = h.events.size();
  b.engines[(round + 1) % kPorts]->push(read_burst(x, 3));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the read after the drop")) return false;
  const size_t reads = events_of(h, read_from, Link::D2hReq, x, iny::d2h_req::RdAny).size();
  if (reads != (which == kDropRead ? 0u : 1u))
    FAIL(b, "%s: the read of line 0x%llx after the drop sent %zu RdAny", drop_case_name(which),
         static_cast<unsigned long long>(x), reads);
  return !b.fatal();
}

}  // namespace

// SETUP
void setup_ver_directed(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.data_jitter = 4;
  b.host.record = true;
}

// ILLEGAL MESSAGES FOR A BUSY READ TRACKER
// T is a RdAny whose answer is held. One H2D Rsp that a RdAny does not allow names its CQID, and one operation
// goes into each bank (read misses, ownership writes that miss or hit E, strong and weak write misses) from 8
// cycles before to 8 cycles after the message. Every operation must complete with OKAY while T still waits, the
// message must be logged once as ILLEGAL_MESSAGE with the CQID and line of T, and T must then complete on its
// own answer.
bool body_illegal_busy_read(Bench &b, Rng &rng) { return illegal_busy(b, rng, false); }

// ILLEGAL MESSAGES FOR A BUSY CLFLUSH TRACKER
// The same rounds with T a CLFlush of line X (a flush write of an uncached line) and the H2D Rsp one that a
// CLFlush does not allow.
bool body_illegal_busy_clflush(Bench &b, Rng &rng) { return illegal_busy(b, rng, true); }

// READS BEHIND A PARKED CHAIN
// A write parks behind the DirtyEvict of its own M line, and a read of the line follows from another port, 0 to
// 4 cycles after the write, or from 2 cycles before to 14 cycles after the GO_WritePull that lets the chain
// replay with a partial ownership write parked between them. The scoreboard checks every answer and the
// evicted data against the reference model.
bool body_park_chain_read(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "park_chain_read");
  ChainStats st;
  int round = 0;
  for (int offset = 0; offset <= 4; ++offset)
    for (int repeat = 0; repeat < 2; ++repeat)
      if (!chain_round(b, f, rng, round++, false, offset, st)) return false;
  for (int offset = -2; offset <= 14; ++offset)
    if (!chain_round(b, f, rng, round++, true, offset, st)) return false;
  printf("%s: %d rounds, read accepted %lld to %lld cycles after the parked write, %lld to %lld cycles after the "
         "GO_WritePull\n",
         g_test, st.rounds, static_cast<long long>(st.read_after_write.low),
         static_cast<long long>(st.read_after_write.high), static_cast<long long>(st.read_after_pull.low),
         static_cast<long long>(st.read_after_pull.high));
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}

// SNOOPS AROUND OWNERSHIP-WRITE HITS
// X is E. An ownership write of X (a hit) meets, in every cycle from 4 before to 10 after it, a snoop of X, a
// snoop of Y of the same set, or a read miss of the set whose pseudo-LRU victim is X. A snoop of X also meets a
// snoop of Y that changes the state of Y. X and Y are then written and read again. The scoreboard checks every
// snoop answer, AXI answer and line against the reference model.
bool body_snoop_own_hit(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "snoop_own_hit");
  SnoopStats st;
  int round = 0;
  for (int which = 0; which < kSnoopCases; ++which)
    for (int offset = -4; offset <= 10; ++offset)
      if (!snoop_round(b, f, rng, round++, which, offset, st)) return false;
  for (int which = 0; which < kSnoopCases; ++which)
    printf("%s: %s, %d rounds, second event %lld to %lld cycles after the first\n", g_test, snoop_case_name(which),
           st.rounds[which], static_cast<long long>(st.offset[which].low),
           static_cast<long long>(st.offset[which].high));
  printf("%s: the snoop of X saw the write in %d of %d rounds, the miss took X ahead of the write in %d of %d\n",
         g_test, st.write_first, st.rounds[kSnoopSameLine], st.x_evicted, st.rounds[kMissSameSet]);
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}

// ILLEGAL DROPS OF OTHER REQUESTS
// GO_WritePull_Drop ahead of the answer to a WOWrInvF, a DirtyEvict, a RdAny and a CLFlush. Each is logged once
// as ILLEGAL_DROP with its CQID and line and leaves the tracker as it was, and the held legal answer then completes
// the operation with OKAY. For the DirtyEvict the strong write behind it sends its ItoMWr afterwards.
bool body_illegal_drop_kinds(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "illegal_drop_kinds");
  int round = 0;
  for (int which = 0; which < kDropCases; ++which) {
    for (int repeat = 0; repeat < 2; ++repeat)
      if (!drop_round(b, f, rng, round++, which)) return false;
  }
  printf("%s: %d drops\n", g_test, round);
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}
