#include "iny_dir_error_illegal.h"

#include <algorithm>
#include <cstring>
#include <string>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;
namespace err_class = iny::err_class;

namespace {

const LinkEvent *find_request(const HostModel &h, size_t from, uint64_t line) {
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::D2hReq && h.events[i].line == line) return &h.events[i];
  return nullptr;
}

bool clear_log(Bench &b, int error_class) {
  return csr_write(b, INY_REG_ERR_COUNT(error_class), 0) && csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK) &&
         csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
}

uint32_t error_count(Bench &b, int error_class) {
  bool ok = true;
  const uint32_t count = b.read_csr(INY_REG_ERR_COUNT(error_class), &ok);
  if (!ok) errors().fail(b.cycle(), "directed", "APB read of ERR_COUNT%d failed", error_class);
  return count;
}

}  // namespace

// ILLEGAL DROP
// The host answers a full-line strong write (ItoMWr) with GO_WritePull_Drop ahead of its GO_WritePull. The drop
// must be logged once as ILLEGAL_DROP and change nothing: no B and no data until the GO_WritePull, which then
// completes the write with OKAY. A read of the line afterwards is checked by the scoreboard.
bool body_illegal_drop(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[1];
  const uint64_t line = bank_line(13, 2, 9, 0);

  int answers = 0, slverr = 0;
  port.on_b = [&](const AxiB &r) {
    ++answers;
    slverr += r.resp == iny::axi_resp::SLVERR;
  };

  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  port.push(line_burst(rng, true, line, 1, 3, iny::write_class::Strong));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = find_request(h, from, line)) != nullptr; }, 2000, "the ItoMWr"))
    return false;
  if (request->opcode != iny::d2h_req::ItoMWr)
    errors().fail(b.cycle(), "directed", "full strong write sent opcode %u, not ItoMWr", request->opcode);
  const uint32_t cqid = request->id;
  b.run(16);
  h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, cqid, iny::go_state::I, 0);
  b.run(300);
  if (answers != 0) errors().fail(b.cycle(), "directed", "write answered after an illegal drop, before GO_WritePull");

  const uint32_t count = error_count(b, INY_ERR_ILLEGAL_DROP);
  if (count != 1)
    errors().fail(b.cycle(), "directed", "ERR_COUNT%d is %u after one illegal drop", INY_ERR_ILLEGAL_DROP, count);
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return answers >= 1; }, 2000, "the B response")) return false;
  if (slverr != 0) errors().fail(b.cycle(), "directed", "write completed by its GO_WritePull got SLVERR");
  printf("illegal drop: CQID %u answered GO_WritePull_Drop, then GO_WritePull, B OKAY, ERR_COUNT%d %u\n", cqid,
         INY_ERR_ILLEGAL_DROP, count);

  // clear the log for the end-of-run register check
  port.on_b = nullptr;
  if (!clear_log(b, INY_ERR_ILLEGAL_DROP)) return false;

  port.push(read_burst(line, 4));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the read after the drop")) return false;
  return !b.fatal();
}

// OPCODE OUTSIDE THE ENCODING
// H2D Rsp opcode 7 names a busy write tracker while its answer is held. The message must be dropped and logged
// once as ILLEGAL_MESSAGE, and the write must then complete normally on the held answer.
bool body_illegal_opcode(Bench &b, Rng &rng) {
  constexpr uint32_t kUnusedOpcode = 7;
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[2];
  const uint64_t line = bank_line(13, 1, 11, 0);

  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  port.push(line_burst(rng, true, line, 1, 5, iny::write_class::Strong));
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = find_request(h, from, line)) != nullptr; }, 2000, "the write request"))
    return false;
  const uint32_t cqid = request->id;
  b.run(20);
  h.send_raw_rsp(kUnusedOpcode, cqid, iny::go_state::I, 0);
  b.run(40);

  const uint32_t count = error_count(b, INY_ERR_ILLEGAL_MESSAGE);
  if (count != 1)
    errors().fail(b.cycle(), "directed", "ERR_COUNT%d is %u after one H2D Rsp with opcode %u",
                  INY_ERR_ILLEGAL_MESSAGE, count, kUnusedOpcode);
  printf("illegal opcode: opcode %u to write CQID %u, ERR_COUNT%d %u\n", kUnusedOpcode, cqid,
         INY_ERR_ILLEGAL_MESSAGE, count);
  if (!clear_log(b, INY_ERR_ILLEGAL_MESSAGE)) return false;

  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  port.push(read_burst(line, 6));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the held write and the read")) return false;
  return !b.fatal();
}

namespace {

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
  Span offset;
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
      const Op *op = f.probe.find_last(kinds[bank] != kReadMiss, lines[bank], ops_from);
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
    const Op *op = f.probe.find_last(kinds[bank] != kReadMiss, lines[bank], ops_from);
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
      const Op *op = f.probe.find_last(kinds[bank] != kReadMiss, lines[bank], ops_from);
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
  const Op *tracker = f.probe.find_last(flush, x, ops_from);
  if (!tracker || !tracker->answered || tracker->resp != iny::axi_resp::OKAY)
    FAIL(b, "round %d: T of line 0x%llx %s after the illegal %s", round, static_cast<unsigned long long>(x),
         tracker && tracker->answered ? "answered SLVERR" : "not answered", bad.what);
  for (int bank = 0; bank < 4; ++bank) {
    const Op *op = f.probe.find_last(kinds[bank] != kReadMiss, lines[bank], ops_from);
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
  begin(b, f, flush ? "illegal_busy_clflush" : "illegal_busy_read", kQuietEnd);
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

// ILLEGAL DROPS
enum DropCase : int { kDropWeak, kDropEvict, kDropRead, kDropFlush, kDropCases };

const char *drop_case_name(int c) {
  static const char *names[] = {"WOWrInvF of a full weak write", "DirtyEvict ahead of a full strong write",
                                "RdAny of a read miss", "CLFlush of a flush write"};
  return names[c];
}

constexpr uint64_t kGroupIllegalDrop = 0x70;

// One request of X held at the host and answered GO_WritePull_Drop first. The drop must be logged once as
// ILLEGAL_DROP with the CQID and line and must change nothing: no data leaves and nothing completes until the
// held legal answer, which then completes the operation with OKAY.
bool drop_case_round(Bench &b, Frame &f, Rng &rng, int round, int which) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(kGroupIllegalDrop, round % 4, round % 64, 0);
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
  const Op *early = f.probe.find_last(which != kDropRead, x, ops_from);
  if (early && early->answered)
    FAIL(b, "%s: the operation of line 0x%llx was answered before its legal answer", drop_case_name(which),
         static_cast<unsigned long long>(x));

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the legal answer after the drop")) return false;
  const Op *op = f.probe.find_last(which != kDropRead, x, ops_from);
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

// ILLEGAL DROPS OF OTHER REQUESTS
// GO_WritePull_Drop ahead of the answer to a WOWrInvF, a DirtyEvict, a RdAny and a CLFlush. Each is logged once
// as ILLEGAL_DROP with its CQID and line and leaves the tracker as it was, and the held legal answer then completes
// the operation with OKAY. For the DirtyEvict the strong write behind it sends its ItoMWr afterwards.
bool body_illegal_drop_kinds(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "illegal_drop_kinds", kQuietEnd);
  int round = 0;
  for (int which = 0; which < kDropCases; ++which) {
    for (int repeat = 0; repeat < 2; ++repeat)
      if (!drop_case_round(b, f, rng, round++, which)) return false;
  }
  printf("%s: %d drops\n", g_test, round);
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}

// ILLEGAL-MESSAGE STORM
// One read is left unanswered, and WritePull for its CQID arrives every other cycle for 10,000 cycles while the
// four ports stream reads of other lines. Reads go on completing, each message is counted, and every sampled
// first-error record names the unanswered read. The same stream without the storm gives the reference rate.
bool body_illegal_storm(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "illegal_storm", kRecordEnd);
  HostModel &h = b.host;
  constexpr uint64_t kWindow = 10000;
  constexpr uint64_t kStallMost = 2000;
  constexpr uint64_t kSampleEvery = 1000;

  const uint64_t x = bank_line(0x49, 2, 3, 0);
  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  b.engines[0]->push(read_burst(x, 15));
  const LinkEvent *request = nullptr;
  if (!wait_request(b, from, x, &request, 3000, "the read left unanswered")) return false;
  const uint32_t cqid = request->id;
  b.run(8);
  h.knobs.hold_answers = false;

  // sequential full-line reads on every port
  std::vector<uint64_t> next(kPorts, 0);
  for (int p = 0; p < kPorts; ++p)
    b.engines[p]->refill = [&next, p](AxiEngine &engine, uint64_t) {
      while (engine.reads_queued() < 4) {
        const uint64_t n = next[p]++;
        engine.push(read_burst(bank_line(0x4A + p, static_cast<int>(n % 4), static_cast<int>(n / 4 % 64),
                                         static_cast<int>(n / 256)),
                               static_cast<uint8_t>(n % 8)));
      }
    };

  struct Sample {
    uint32_t first_class, lo, hi;
  };
  std::vector<Sample> samples;
  uint64_t sent = 0;
  auto window = [&](bool storm, uint64_t *done, uint64_t *longest) {
    const uint64_t start = b.cycle(), before = f.probe.completions;
    uint64_t last = start, seen = before;
    *longest = 0;
    while (b.cycle() < start + kWindow && !b.fatal()) {
      const uint64_t t = b.cycle() - start;
      if (storm && t % 2 == 0) {
        h.send_raw_rsp(iny::h2d_rsp::WritePull, cqid, iny::go_state::I, static_cast<uint32_t>(0x700 + sent % 64));
        ++sent;
      }
      if (storm && t % kSampleEvery == kSampleEvery / 2) {
        b.apb.read(INY_REG_ERR_FIRST_CLASS, [&](uint32_t v, uint64_t) { samples.push_back({v, 0, 0}); });
        b.apb.read(INY_REG_ERR_FIRST_ADDR_LO, [&](uint32_t v, uint64_t) { samples.back().lo = v; });
        b.apb.read(INY_REG_ERR_FIRST_ADDR_HI, [&](uint32_t v, uint64_t) { samples.back().hi = v; });
        b.apb.write(INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
      }
      b.step();
      if (f.probe.completions != seen) {
        seen = f.probe.completions;
        last = b.cycle();
      }
      *longest = std::max(*longest, b.cycle() - last);
    }
    *done = f.probe.completions - before;
  };

  uint64_t warm = 0, quiet_done = 0, quiet_gap = 0, storm_done = 0, storm_gap = 0;
  window(false, &warm, &quiet_gap);  // the stream reaches its steady rate
  window(false, &quiet_done, &quiet_gap);
  window(true, &storm_done, &storm_gap);
  for (auto &engine : b.engines) engine->refill = nullptr;
  if (b.fatal()) return false;
  printf("%s: %llu reads completed in %llu cycles without the storm (longest gap %llu cycles), %llu with it (%.1f%%, "
         "longest gap %llu cycles), %llu WritePull messages to read CQID %u\n",
         g_test, static_cast<unsigned long long>(quiet_done), static_cast<unsigned long long>(kWindow),
         static_cast<unsigned long long>(quiet_gap), static_cast<unsigned long long>(storm_done),
         quiet_done ? 100.0 * storm_done / quiet_done : 0.0, static_cast<unsigned long long>(storm_gap),
         static_cast<unsigned long long>(sent), cqid);
  if (storm_gap >= kStallMost || storm_done == 0)
    FAIL(b, "no read completed for %llu cycles during the storm of illegal messages",
         static_cast<unsigned long long>(storm_gap));

  // every message taken, then the count
  if (!every(b, 32, [&] {
        return count_events(h, from, Link::H2dRsp, x, iny::h2d_rsp::WritePull) >= static_cast<int>(sent);
      }, 4000, "the storm messages"))
    return false;
  b.run(32);
  const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(err_class::IllegalMessage));
  if (count != sent)
    FAIL(b, "ERR_COUNT%d is %u after %llu illegal messages", err_class::IllegalMessage, count,
         static_cast<unsigned long long>(sent));
  const uint64_t addr = x << 6;
  int bad = 0;
  for (const Sample &s : samples) {
    const uint32_t cls = (s.first_class & INY_ERR_FIRST_CLASS_MASK) >> INY_ERR_FIRST_CLASS_SHIFT;
    const uint32_t id = (s.first_class & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
    const bool valid = s.first_class & INY_ERR_FIRST_VALID_MASK;
    const bool uqid = s.first_class & INY_ERR_FIRST_ID_IS_UQID_MASK;
    if (!valid || cls != err_class::IllegalMessage || id != cqid || uqid || s.lo != static_cast<uint32_t>(addr) ||
        s.hi != static_cast<uint32_t>(addr >> 32)) {
      if (bad++ < 4)
        FAIL(b, "first-error record 0x%08x address 0x%05x_%08x, expected class %d, CQID %u and address 0x%llx",
             s.first_class, s.hi, s.lo, err_class::IllegalMessage, cqid, static_cast<unsigned long long>(addr));
    }
  }
  printf("%s: ERR_COUNT%d %u, %zu first-error records sampled, %d wrong\n", g_test, err_class::IllegalMessage, count,
         samples.size(), bad);
  if (samples.size() < kWindow / kSampleEvery) FAIL(b, "only %zu first-error records sampled", samples.size());

  // The streamed reads must drain. If they are stuck, a link-down clears the block for the end of the test.
  const uint64_t drain_from = b.cycle();
  while (f.probe.answered() + 1 < f.probe.ops.size() && b.cycle() < drain_from + 6000 && !b.fatal()) b.run(32);
  if (b.fatal()) return false;
  if (f.probe.answered() + 1 < f.probe.ops.size()) {
    FAIL(b, "%zu streamed reads still open 6000 cycles after the storm ended", f.probe.ops.size() - 1 - f.probe.answered());
    if (!b.retrain_link(4)) return false;
    b.run_until([&] { return all_idle(b); }, 20000, "the reads aborted by the link-down");
    return wrap_up(b, f);
  }

  // the read answered at last, unchanged by the storm
  h.release_answer(x, b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 10000, "the held read")) return false;
  const Op *held = f.probe.find(false, x);
  if (!held || !held->answered || held->resp != iny::axi_resp::OKAY)
    FAIL(b, "the read of line 0x%llx behind the storm did not complete with OKAY", static_cast<unsigned long long>(x));
  if (count_events(h, from, Link::D2hReq, x) != 1) FAIL(b, "the storm made line 0x%llx send a second request",
                                                        static_cast<unsigned long long>(x));
  return wrap_up(b, f);
}

// ILLEGAL ANSWERS TO BUSY TRACKERS
// H2D Rsp messages with an opcode or GO state outside the enums, or one the request does not allow, name a read
// tracker and a write tracker that are waiting for their answers. Each is dropped and logged with the CQID and
// the tracker's line, and both requests then complete normally.
bool body_illegal_rsp_busy(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "illegal_rsp_busy", kTickEnd);
  HostModel &h = b.host;
  h.knobs.hold_answers = true;
  const uint64_t x = fresh(0x36, 1), y = fresh(0x36, 6);
  const size_t from = h.events.size();
  b.engines[0]->push(read_burst(x, 0));
  AxiBurst w = line_burst(rng, true, y, 1, 0, 2);
  b.engines[1]->push(w);
  if (!b.run_until([&] {
        return first_event(h, from, Link::D2hReq, x) && first_event(h, from, Link::D2hReq, y);
      }, 3000, "the two requests"))
    return false;
  const uint32_t cx = first_event(h, from, Link::D2hReq, x)->id;
  const uint32_t cy = first_event(h, from, Link::D2hReq, y)->id;
  b.run(16);

  struct Bad {
    uint32_t opcode, cqid, go_state;
    uint64_t line;
    const char *what;
  };
  const Bad bad[] = {
      {7, cx, 0, x, "opcode 7 outside h2d_rsp_op_e on the read"},
      {iny::h2d_rsp::ExtCmp, cx, 0, x, "ExtCmp on the read"},
      {iny::h2d_rsp::GO, cx, 5, x, "GO state 5 outside go_state_e on the read"},
      {iny::h2d_rsp::GO, cy, iny::go_state::M, y, "GO-M on the ItoMWr"},
      {7, cy, 0, y, "opcode 7 on the ItoMWr"},
  };
  // The record is cleared before each message so that every one is checked for its own CQID and line.
  for (const Bad &m : bad) {
    csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
    f.log.clear_first();
    h.send_raw_rsp(m.opcode, m.cqid, m.go_state, 0x500);
    const uint64_t sent = b.cycle();
    b.run(40);
    f.log.event(err_class::IllegalMessage, sent, m.cqid, false, m.line);
    expect_log(b, g_test, f.log, m.what);
  }
  uint8_t bad_data[kLineBytes];
  memset(bad_data, 0xA5, sizeof bad_data);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();
  h.send_raw_data(cy, bad_data, false);
  b.run(40);
  f.log.event(err_class::IllegalMessage, b.cycle(), cy, false, y);
  expect_log(b, g_test, f.log, "H2D Data on the ItoMWr");

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 10000, "the held answers")) return false;
  const Op *read = f.probe.find(false, x);
  const Op *write = f.probe.find(true, y);
  if (!read || read->resp != iny::axi_resp::OKAY) FAIL(b, "read of X did not complete with OKAY");
  if (!write || write->resp != iny::axi_resp::OKAY) FAIL(b, "strong write of Y did not complete with OKAY");
  const auto pulls = events_of(h, from, Link::D2hData, y, 0);
  if (pulls.size() != 1 || memcmp(pulls.front()->data, w.beats[0].data, kLineBytes))
    FAIL(b, "ItoMWr of Y sent %zu pull data messages, expected one with the written line", pulls.size());
  if (events_of(h, from, Link::D2hReq, x).size() != 1 || events_of(h, from, Link::D2hReq, y).size() != 1)
    FAIL(b, "a dropped message made a line send a second request");
  expect_log(b, g_test, f.log, "after the held answers");
  return wrap_up(b, f);
}

namespace {

// ILLEGAL DROPS FOLLOWED BY THE LEGAL ANSWER
enum DropKind : int { kDropDirtyEvict, kDropWrInv, kDropItoMWr, kDropRdOwn, kDropKinds };

const char *drop_kind_name(int kind) {
  static const char *names[] = {"DirtyEvict of an M line ahead of a full strong write",
                                "WrInv of a partial strong write", "ItoMWr of a full strong write",
                                "RdOwn of a partial ownership write"};
  return names[kind];
}

constexpr uint32_t kDropRequest[] = {iny::d2h_req::DirtyEvict, iny::d2h_req::WrInv, iny::d2h_req::ItoMWr,
                                     iny::d2h_req::RdOwn};
constexpr uint64_t kGroupDrop = 0xA0;
constexpr uint64_t kDropQuiet = 400;  // cycles the tracker must stay as it was after the drop

// X is held at the host, answered GO_WritePull_Drop, and must then show nothing for kDropQuiet cycles: no data,
// no new request for X, no AXI answer. The drop is logged once as ILLEGAL_DROP with its CQID and line. The held
// legal answer then completes the operation with OKAY, and the data reaching the host is the data written.
bool drop_round(Bench &b, Frame &f, Rng &rng, int round, int kind) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(kGroupDrop, round % 4, 8 + round, 0);
  AxiEngine &port = *b.engines[(round + kind) % kPorts];
  const std::string name = std::string(drop_kind_name(kind)) + ", round " + std::to_string(round);

  Bytes base = host_line(h, x);
  if (kind == kDropDirtyEvict) {
    const AxiBurst own = write_of(rng, x, 1, iny::write_class::Ownership);
    port.push(own);
    if (!settle(b, 20000, "the ownership write that makes X M")) return false;
    base = write_value(base, own);
  }
  AxiBurst op;
  if (kind == kDropRdOwn)
    op = write_of(rng, x, 2, iny::write_class::Ownership, true);
  else
    op = write_of(rng, x, 2, iny::write_class::Strong, kind == kDropWrInv);
  const Bytes want = write_value(base, op);

  // the request of X, held
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_answers = true;
  port.push(op);
  const LinkEvent *request = nullptr;
  if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 3000,
                   "the request of X"))
    return false;
  if (request->opcode != kDropRequest[kind])
    FAIL(b, "%s: line 0x%llx sent opcode %u, expected %u", name.c_str(), ull(x), request->opcode,
         kDropRequest[kind]);
  const uint32_t cqid = request->id;
  b.run(16);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();

  // the drop changes nothing
  const size_t drop_from = h.events.size();
  h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, cqid, iny::go_state::I, 0);
  if (!b.run_until([&] { return rsp_event(h, drop_from, cqid, iny::h2d_rsp::GO_WritePull_Drop) != nullptr; }, 200,
                   "the GO_WritePull_Drop"))
    return false;
  const uint64_t dropped = rsp_event(h, drop_from, cqid, iny::h2d_rsp::GO_WritePull_Drop)->cycle;
  f.log.event(err_class::IllegalDrop, dropped, cqid, false, x);
  b.run(kDropQuiet);
  if (!events_of(h, drop_from, Link::D2hData, x).empty())
    FAIL(b, "%s: data left for line 0x%llx after the GO_WritePull_Drop for CQID %u", name.c_str(), ull(x), cqid);
  if (!events_of(h, drop_from, Link::D2hReq, x).empty())
    FAIL(b, "%s: line 0x%llx sent a new request after the GO_WritePull_Drop, so CQID %u was retired",
         name.c_str(), ull(x), cqid);
  const Op *axi = f.probe.find(true, x, ops_from);
  if (axi && axi->answered)
    FAIL(b, "%s: the write of line 0x%llx was answered %s %lld cycles after the GO_WritePull_Drop, before any "
         "legal answer",
         name.c_str(), ull(x), axi->resp == iny::axi_resp::OKAY ? "OKAY" : "SLVERR",
         static_cast<long long>(axi->answer) - static_cast<long long>(dropped));
  expect_log(b, g_test, f.log, name.c_str());

  // the legal answer completes it
  release_all(b);
  if (!settle(b, 20000, "the legal answer after the drop")) return false;
  axi = f.probe.find(true, x, ops_from);
  if (!axi || !axi->answered || axi->resp != iny::axi_resp::OKAY)
    FAIL(b, "%s: the write of line 0x%llx %s after the legal answer", name.c_str(), ull(x),
         axi && axi->answered ? "answered SLVERR" : "not answered");
  if (events_of(h, from, Link::D2hReq, x, static_cast<int>(kDropRequest[kind])).size() != 1)
    FAIL(b, "%s: line 0x%llx sent %zu requests of the dropped kind, expected one", name.c_str(), ull(x),
         events_of(h, from, Link::D2hReq, x, static_cast<int>(kDropRequest[kind])).size());

  // data at the host
  if (kind == kDropDirtyEvict) {
    const auto pulls = events_of(h, from, Link::D2hData, x, 0);
    if (pulls.size() != 2) {
      FAIL(b, "%s: %zu pull data messages for line 0x%llx, expected the DirtyEvict and the ItoMWr", name.c_str(),
           pulls.size(), ull(x));
    } else {
      if (!same_bytes(pulls[0]->data, base) || pulls[0]->bogus)
        FAIL(b, "%s: the DirtyEvict of line 0x%llx did not send the M data once with Bogus 0", name.c_str(),
             ull(x));
      if (!same_bytes(pulls[1]->data, want))
        FAIL(b, "%s: the ItoMWr of line 0x%llx did not send the written data", name.c_str(), ull(x));
    }
  } else if (kind == kDropRdOwn) {
    if (!events_of(h, from, Link::D2hData, x, 0).empty())
      FAIL(b, "%s: pull data for line 0x%llx, which the write left in M", name.c_str(), ull(x));
    const size_t read_from = f.probe.ops.size();
    b.engines[(round + kind + 1) % kPorts]->push(read_burst(x, 3));
    if (!settle(b, 20000, "the read of the merged line")) return false;
    const Op *read = f.probe.find(false, x, read_from);
    if (!read || !read->answered || !same_bytes(read->data, want))
      FAIL(b, "%s: the read of line 0x%llx did not return the fill merged with the write", name.c_str(), ull(x));
    const size_t flush_from = h.events.size();
    b.engines[(round + kind + 2) % kPorts]->push(write_of(rng, x, 4, iny::write_class::Flush));
    if (!settle(b, 20000, "the flush of the merged line")) return false;
    if (events_of(h, flush_from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size() != 1)
      FAIL(b, "%s: the flush of line 0x%llx sent no DirtyEvict", name.c_str(), ull(x));
    expect_pull(b, flush_from, x, want, ~0ull, name.c_str());
  } else {
    expect_pull(b, from, x, want, op.beats[0].strb, name.c_str());
  }
  expect_host(b, x, want, name.c_str());
  return !b.fatal();
}

// MESSAGES FOR FREE CQIDS
constexpr uint64_t kGroupFree = 0xA8;

struct FreeTarget {
  uint32_t cqid;
  std::string what;
};

// One H2D Rsp for a CQID whose tracker is free is logged as ILLEGAL_MESSAGE with its CQID and address 0.
bool free_message(Bench &b, Frame &f, uint32_t opcode, const FreeTarget &target) {
  HostModel &h = b.host;
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();
  const size_t from = h.events.size();
  h.send_raw_rsp(opcode, target.cqid, iny::go_state::E, 0x155);
  if (!b.run_until([&] { return rsp_event(h, from, target.cqid, opcode) != nullptr; }, 200, "the message"))
    return false;
  f.log.event(err_class::IllegalMessage, rsp_event(h, from, target.cqid, opcode)->cycle, target.cqid, false, 0);
  b.run(40);
  if (h.events.size() != from + 1) FAIL(b, "the block answered a message for free %s", target.what.c_str());
  const std::string when = std::string(opcode == iny::h2d_rsp::GO_WritePull_Drop ? "GO_WritePull_Drop" : "opcode ") +
                           (opcode == iny::h2d_rsp::GO_WritePull_Drop ? "" : std::to_string(opcode)) + " for " +
                           target.what;
  expect_log(b, g_test, f.log, when.c_str());
  return !b.fatal();
}

// The CQID of a request that has just retired.
bool retired_cqid(Bench &b, int n, const AxiBurst &burst, FreeTarget *out, const char *what) {
  HostModel &h = b.host;
  const uint64_t line = burst.addr >> 6;
  const size_t from = h.events.size();
  b.engines[n % kPorts]->push(burst);
  if (!settle(b, 20000, what)) return false;
  const LinkEvent *request = first_event(h, from, Link::D2hReq, line);
  if (!request) {
    FAIL(b, "%s: line 0x%llx sent no request", what, ull(line));
    return false;
  }
  out->cqid = request->id;
  out->what = std::string(what) + " CQID " + std::to_string(request->id);
  return true;
}

}  // namespace

// ILLEGAL DROPS, THEN THE LEGAL ANSWER
// GO_WritePull_Drop answers a DirtyEvict, a WrInv, an ItoMWr and a RdOwn, twice each in rotating banks and ports.
// The tracker must stay as it was until the held legal answer completes it, and the data must reach the host.
bool body_drop_then_answer(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "drop_then_answer", kSettingsEnd);
  int round = 0;
  for (int repeat = 0; repeat < 2; ++repeat)
    for (int kind = 0; kind < kDropKinds; ++kind)
      if (!drop_round(b, f, rng, round++, kind)) return false;
  printf("%s: %d drops, each followed by its legal answer\n", g_test, round);
  return wrap_up(b, f);
}

// MESSAGES FOR FREE CQIDS
// GO_WritePull_Drop and one other H2D Rsp opcode for a read, write, CLFlush and CacheFlushed CQID that no
// tracker holds, for CQIDs whose request has just retired, and for a CQID above 324. Each is logged as
// ILLEGAL_MESSAGE with its CQID and address 0, and the block answers nothing.
bool body_drop_free_cqid(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "drop_free_cqid", kSettingsEnd);
  std::vector<FreeTarget> targets;
  targets.push_back({static_cast<uint32_t>(rng.below(iny::kCqidReadEnd)), "read"});
  targets.push_back({iny::kCqidWriteBase + static_cast<uint32_t>(rng.below(64)), "unbound write"});
  targets.push_back({iny::kCqidClflushBase + static_cast<uint32_t>(rng.below(4)), "CLFlush"});
  targets.push_back({iny::kCqidCacheFlushed, "CacheFlushed"});
  targets.push_back({iny::kCqidCacheFlushed + 1 + static_cast<uint32_t>(rng.below(4095 - iny::kCqidCacheFlushed)),
                     "out of range"});
  for (auto &target : targets) target.what += " CQID " + std::to_string(target.cqid);

  int messages = 0;
  auto send_both = [&](const FreeTarget &target) {
    if (!free_message(b, f, iny::h2d_rsp::GO_WritePull_Drop, target)) return false;
    uint32_t other = static_cast<uint32_t>(rng.below(7));
    if (other == iny::h2d_rsp::GO_WritePull_Drop) other = iny::h2d_rsp::ExtCmp;
    messages += 2;
    return free_message(b, f, other, target);
  };
  for (const FreeTarget &target : targets)
    if (!send_both(target)) return false;

  const AxiBurst after[] = {
      read_burst(bank_line(kGroupFree, 0, 3, 0), 1),
      write_of(rng, bank_line(kGroupFree, 1, 3, 0), 2, iny::write_class::Strong),
      write_of(rng, bank_line(kGroupFree, 2, 3, 0), 3, iny::write_class::Weak),
      write_of(rng, bank_line(kGroupFree, 3, 3, 0), 4, iny::write_class::Flush),
  };
  const char *after_what[] = {"retired read", "retired strong write", "retired weak write", "retired CLFlush"};
  for (int k = 0; k < 4; ++k) {
    FreeTarget retired;
    if (!retired_cqid(b, k, after[k], &retired, after_what[k]) || !send_both(retired)) return false;
    targets.push_back(retired);
  }

  // the block still serves the lines
  const size_t ops_from = f.probe.ops.size();
  for (int k = 0; k < 4; ++k) {
    b.engines[k]->push(read_burst(bank_line(kGroupFree, k, 4, 0), 5));
    b.engines[k]->push(write_of(rng, bank_line(kGroupFree, k, 5, 0), 6, static_cast<uint32_t>(k)));
  }
  if (!settle(b, 20000, "the operations after the messages")) return false;
  expect_okay(b, f, ops_from, "after the messages");
  printf("%s: %d messages for %zu free CQIDs\n", g_test, messages, targets.size());
  return wrap_up(b, f);
}
