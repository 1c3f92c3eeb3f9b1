#include "iny_dir_error.h"

#include <algorithm>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;
namespace err_class = iny::err_class;

namespace {

// TIMING
constexpr uint64_t kTimeoutEarliest = 7 * kLogTick;     // after the address handshake
constexpr uint64_t kTimeoutLatest = 8 * kLogTick + 16;  // after the request first shows valid
constexpr uint64_t kLate = 8 * kLogTick + 400;          // fault delay that lands past the timeout
constexpr uint64_t kFlushBound = 4000;                  // a flush that ends with an error

// Link recovery frees every orphan.
bool clear_orphans(Bench &b) {
  if (!b.retrain_link(8) || !b.wait_recovery_done()) return false;
  expect_orphans(b, 0, "after link recovery");
  return !b.fatal();
}

// TRACKER CLASSES
enum class Kind { RdAny, RdShared, RdOwn, RdOwnNoData, Strong, Weak, ClFlush };

uint32_t request_of(Kind kind) {
  switch (kind) {
    case Kind::RdAny: return iny::d2h_req::RdAny;
    case Kind::RdShared: return iny::d2h_req::RdShared;
    case Kind::RdOwn: return iny::d2h_req::RdOwn;
    case Kind::RdOwnNoData: return iny::d2h_req::RdOwnNoData;
    case Kind::Strong: return iny::d2h_req::ItoMWr;
    case Kind::Weak: return iny::d2h_req::WOWrInvF;
    case Kind::ClFlush: return iny::d2h_req::CLFlush;
  }
  return 0;
}

bool is_read_kind(Kind kind) { return kind == Kind::RdAny || kind == Kind::RdShared; }

// The message whose absence makes each class time out.
HostFault awaited(Kind kind, FaultAction action) {
  HostFault f;
  f.action = action;
  f.message = kind == Kind::Strong ? iny::h2d_rsp::GO_WritePull
                                   : (kind == Kind::Weak ? iny::h2d_rsp::ExtCmp : iny::h2d_rsp::GO);
  f.count = 1;
  f.delay = action == FaultAction::Delay ? kLate : 0;
  return f;
}

AxiBurst op_burst(Rng &rng, Kind kind, uint64_t line, uint8_t id, uint8_t *expect) {
  AxiBurst burst;
  switch (kind) {
    case Kind::RdAny:
    case Kind::RdShared: return read_burst(line, id);
    case Kind::RdOwn: burst = partial_write(rng, line, id); break;
    case Kind::RdOwnNoData: burst = line_burst(rng, true, line, 1, id, 0); break;
    case Kind::Strong: burst = line_burst(rng, true, line, 1, id, 2); break;
    case Kind::Weak: burst = line_burst(rng, true, line, 1, id, 1); break;
    case Kind::ClFlush: burst = line_burst(rng, true, line, 1, id, 3); break;
  }
  if (expect && kind != Kind::ClFlush) merge(expect, burst.beats[0]);
  return burst;
}

struct Orphan {
  uint64_t line = 0;
  uint32_t cqid = 0;
  uint64_t accept = 0;
  uint64_t valid = 0;
  uint64_t answer = 0;
  size_t events_from = 0;
  uint8_t expect[kLineBytes];  // the line with the write merged in
};

// Issues one line operation of the class, with the caller's fault armed, and checks the timeout at the ports
// and in the error log.
bool time_out(Bench &b, Rng &rng, Kind kind, uint64_t line, int port, uint8_t id, Orphan *o) {
  HostModel &h = b.host;
  o->line = line;
  o->events_from = h.events.size();
  h.line(line, o->expect);
  const AxiBurst burst = op_burst(rng, kind, line, id, o->expect);
  const size_t axi_from = g_axi.size();
  o->accept = push_op(b, port, burst);
  const LinkEvent *req = wait_event(b, o->events_from, Link::D2hReq, line, -1, 2000, "the D2H request");
  if (!req) return false;
  if (req->opcode != request_of(kind))
    FAIL(b, "line 0x%llx sent D2H opcode %u, expected %u", static_cast<unsigned long long>(line), req->opcode,
         request_of(kind));
  o->cqid = req->id;
  o->valid = req->cycle;

  const uint64_t limit = until(b, o->valid + kTimeoutLatest + kAnswerSlack);
  const AxiSeen *answer = wait_axi(b, axi_from, burst.write, port, id, limit,
                                   "AXI answer by the timeout (8 ticks and 16 cycles after the request was valid)");
  if (!answer) return false;
  o->answer = answer->cycle;
  if (answer->resp != iny::axi_resp::SLVERR)
    FAIL(b, "timed-out line operation answered resp %u, expected SLVERR", answer->resp);
  if (!burst.write && !zero_line(answer->data)) FAIL(b, "timed-out read returned nonzero data");
  if (answer->cycle < o->accept + kTimeoutEarliest)
    FAIL(b, "AXI answer %llu cycles after the address handshake, a timeout needs at least %llu",
         static_cast<unsigned long long>(answer->cycle - o->accept),
         static_cast<unsigned long long>(kTimeoutEarliest));
  printf("%s: request CQID %u valid at %llu, timed out and answered at %llu (%llu cycles after the request)\n", g_test,
         o->cqid,
         static_cast<unsigned long long>(o->valid), static_cast<unsigned long long>(answer->cycle),
         static_cast<unsigned long long>(answer->cycle - o->valid));

  b.run(8);
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "after the timeout");
  expect_first(b, v, INY_ERR_TIMEOUT, o->cqid, false, line, "after the timeout");
  if (v.orphans != 1) FAIL(b, "after the timeout: ORPHAN_COUNT is %u, expected 1", v.orphans);
  expect_irq(b, INY_ERR_TIMEOUT, "after the timeout");
  return !b.fatal();
}

// A second operation on an orphaned line completes with SLVERR at once, without a D2H message.
void behind_orphan(Bench &b, uint64_t line, int port, uint8_t id, bool write, Rng &rng) {
  const size_t from = b.host.events.size();
  const size_t axi_from = g_axi.size();
  const uint64_t accept = push_op(b, port, write ? line_burst(rng, true, line, 1, id, 0) : read_burst(line, id));
  const AxiSeen *answer = wait_axi(b, axi_from, write, port, id, kAtOnce, "answer to an operation behind an orphan");
  if (!answer) return;
  if (answer->resp != iny::axi_resp::SLVERR)
    FAIL(b, "operation on an orphaned line answered resp %u, expected SLVERR", answer->resp);
  if (!write && !zero_line(answer->data)) FAIL(b, "read of an orphaned line returned nonzero data");
  if (first_event(b.host, from, Link::D2hReq, line))
    FAIL(b, "operation on an orphaned line sent a D2H request");
  printf("%s: operation behind the orphan answered SLVERR %llu cycles after its address handshake\n", g_test,
         static_cast<unsigned long long>(answer->cycle - accept));
}

bool timeout_body(Bench &b, Rng &rng, Kind kind, const char *name) {
  begin(b, name);
  if (kind == Kind::RdShared) {
    CsrSettings s = b.csr;
    s.rd_shared = true;
    s.timeout_tick = kLogTick;
    if (!b.program(s)) return false;
    csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  }
  b.host.add_fault(awaited(kind, FaultAction::Drop));
  const uint64_t x = bank_line(9, 1, 5, 0);
  Orphan o;
  if (!time_out(b, rng, kind, x, 0, 0, &o)) return false;
  behind_orphan(b, x, 1, 1, false, rng);
  behind_orphan(b, x, 2, 2, true, rng);
  if (count_events(b.host, o.events_from, Link::D2hReq, x) != 1)
    FAIL(b, "more than one D2H request for the orphaned line");
  if (!settle(b, "the engines")) return false;
  if (!clear_orphans(b)) return false;

  // normal service once recovery has freed the line
  const size_t from = b.host.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, 3, read_burst(x, 3));
  const AxiSeen *answer = wait_axi(b, axi_from, false, 3, 3, 5000, "read after recovery");
  if (answer && answer->resp != iny::axi_resp::OKAY) FAIL(b, "read after recovery answered SLVERR");
  if (!first_event(b.host, from, Link::D2hReq, x)) FAIL(b, "read after recovery sent no request");
  if (!settle(b, "the read after recovery")) return false;
  return wrap_up(b);
}

}  // namespace

// TIMEOUTS
// The host drops the message each class waits for. The operation must answer SLVERR inside the timeout window,
// log TIMEOUT with its CQID and line, raise irq, count one orphan and fail later operations on the line at once.
bool body_timeout_rd_any(Bench &b, Rng &rng) { return timeout_body(b, rng, Kind::RdAny, "timeout_rd_any"); }
bool body_timeout_rd_shared(Bench &b, Rng &rng) { return timeout_body(b, rng, Kind::RdShared, "timeout_rd_shared"); }
bool body_timeout_rd_own(Bench &b, Rng &rng) { return timeout_body(b, rng, Kind::RdOwn, "timeout_rd_own"); }
bool body_timeout_rd_own_nodata(Bench &b, Rng &rng) {
  return timeout_body(b, rng, Kind::RdOwnNoData, "timeout_rd_own_nodata");
}
bool body_timeout_strong_write(Bench &b, Rng &rng) {
  return timeout_body(b, rng, Kind::Strong, "timeout_strong_write");
}
bool body_timeout_weak_write(Bench &b, Rng &rng) { return timeout_body(b, rng, Kind::Weak, "timeout_weak_write"); }
bool body_timeout_clflush(Bench &b, Rng &rng) { return timeout_body(b, rng, Kind::ClFlush, "timeout_clflush"); }

// CacheFlushed without its GO-I: the flush ends with ERROR, logs TIMEOUT (CQID 324, address 0) and FLUSH_ERROR,
// and AXI traffic runs again.
bool body_timeout_cache_flushed(Bench &b, Rng &) {
  begin(b, "timeout_cache_flushed");
  HostModel &h = b.host;
  HostFault f;
  f.action = FaultAction::Drop;
  f.message = iny::h2d_rsp::GO;
  f.cqid = static_cast<int>(iny::kCqidCacheFlushed);
  h.add_fault(f);

  const uint64_t x = bank_line(9, 2, 6, 0);
  push_op(b, 0, read_burst(x, 0));
  if (!settle(b, "the read before the flush")) return false;
  const size_t from = h.events.size();
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  const LinkEvent *req = wait_event(b, from, Link::D2hReq, 0, iny::d2h_req::CacheFlushed, 5000, "CacheFlushed");
  if (!req) return false;
  const uint64_t valid = req->cycle;
  uint32_t status = 0;
  b.run_until([&] {
    status = csr_read(b, INY_REG_FLUSH_STATUS);
    return (status & INY_FLUSH_STATUS_DONE_MASK) != 0;
  }, kTimeoutLatest + 400, "FLUSH_STATUS.DONE after the CacheFlushed timeout");
  if (b.fatal()) return false;
  b.scoreboard.cache_flushed_orphaned(b.cycle());
  printf("%s: CacheFlushed valid at %llu, FLUSH_STATUS 0x%x at %llu\n", g_test,
         static_cast<unsigned long long>(valid), status, static_cast<unsigned long long>(b.cycle()));
  if (status != (INY_FLUSH_STATUS_DONE_MASK | INY_FLUSH_STATUS_ERROR_MASK))
    FAIL(b, "FLUSH_STATUS is 0x%x after the CacheFlushed timeout, expected DONE and ERROR", status);
  if (b.cycle() < valid + kTimeoutEarliest) FAIL(b, "flush ended before CacheFlushed could time out");

  b.run(8);
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}, {INY_ERR_FLUSH_ERROR, 1}}, "after the CacheFlushed timeout");
  expect_first(b, v, INY_ERR_TIMEOUT, iny::kCqidCacheFlushed, false, 0, "after the CacheFlushed timeout");
  if (v.orphans != 1) FAIL(b, "ORPHAN_COUNT is %u after the CacheFlushed timeout, expected 1", v.orphans);
  expect_irq(b, INY_ERR_FLUSH_ERROR, "after the CacheFlushed timeout");

  // AXI released
  const size_t axi_from = g_axi.size();
  push_op(b, 1, read_burst(bank_line(9, 3, 7, 0), 1));
  const AxiSeen *answer = wait_axi(b, axi_from, false, 1, 1, 3000, "read after the failed flush");
  if (answer && answer->resp != iny::axi_resp::OKAY) FAIL(b, "read after the failed flush answered SLVERR");
  if (!settle(b, "the read after the flush")) return false;
  if (!clear_orphans(b)) return false;
  return wrap_up(b);
}

// LATE ANSWERS
// The awaited message comes after the timeout. The AXI answer stays the SLVERR given at the timeout, the orphan
// leaves ORPHAN_COUNT and the message takes its usual effect.
namespace {

bool late_read(Bench &b, Rng &rng, const char *name, uint32_t go) {
  begin(b, name);
  HostModel &h = b.host;
  h.knobs.go_m = go == iny::go_state::M ? 1.0 : 0.0;
  h.knobs.go_s = go == iny::go_state::S ? 1.0 : 0.0;
  h.knobs.go_i = go == iny::go_state::I ? 1.0 : 0.0;
  h.knobs.go_err = go == iny::go_state::Err ? 1.0 : 0.0;
  HostFault f = awaited(Kind::RdAny, FaultAction::Delay);
  f.go_state = static_cast<int>(go);
  h.add_fault(f);

  const uint64_t x = bank_line(10, 2, 9, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::RdAny, x, 0, 0, &o)) return false;
  const size_t axi_from = g_axi.size();
  const LinkEvent *late = wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::GO, kLate + 200, "the late GO");
  if (!late) return false;
  h.knobs.go_err = 0.0;
  b.run(40);
  expect_orphans(b, 0, "after the late GO");
  if (find_axi(axi_from, false, 0, 0)) FAIL(b, "a second R for the timed-out read after its late GO");

  // E, S and M are installed and hit, I and Err are not cached
  const bool cached = go == iny::go_state::M || go == iny::go_state::E || go == iny::go_state::S;
  const size_t from = h.events.size();
  const size_t read_from = g_axi.size();
  push_op(b, 1, read_burst(x, 1));
  const AxiSeen *answer = wait_axi(b, read_from, false, 1, 1, 3000, "the read after the late GO");
  if (!answer) return false;
  const bool refetch = first_event(h, from, Link::D2hReq, x) != nullptr;
  uint8_t expect[kLineBytes];
  h.line(x, expect);
  if (answer->resp != iny::axi_resp::OKAY)
    FAIL(b, "read after the late GO answered SLVERR");
  else if (memcmp(answer->data, expect, kLineBytes))
    FAIL(b, "read after the late GO returned data other than the host line");
  if (cached && refetch) FAIL(b, "line installed by a late GO was not cached, the read sent a request");
  if (!cached && !refetch) FAIL(b, "line answered by a late GO-I or GO-Err was cached");
  printf("%s: late GO accepted at %llu, read after it %s\n", g_test, static_cast<unsigned long long>(late->cycle),
         refetch ? "missed" : "hit");
  if (!settle(b, "the read after the late GO")) return false;

  b.run(8);
  const LogView v = read_view(b);
  std::map<int, uint32_t> want{{INY_ERR_TIMEOUT, 1}};
  if (go == iny::go_state::Err) want[INY_ERR_GO_ERR] = 1;
  expect_counts(b, v, want, "at the end");
  expect_first(b, v, INY_ERR_TIMEOUT, o.cqid, false, x, "at the end");
  return wrap_up(b);
}

}  // namespace

bool body_late_go_e(Bench &b, Rng &rng) { return late_read(b, rng, "late_go_e", iny::go_state::E); }
bool body_late_go_s(Bench &b, Rng &rng) { return late_read(b, rng, "late_go_s", iny::go_state::S); }
bool body_late_go_i(Bench &b, Rng &rng) { return late_read(b, rng, "late_go_i", iny::go_state::I); }
bool body_late_go_err(Bench &b, Rng &rng) { return late_read(b, rng, "late_go_err", iny::go_state::Err); }

// A partial ownership write times out before its GO-M. The late GO-M installs the line with the write merged in,
// and the modified line reaches the host exactly once, here through a SnpInv.
bool body_late_go_m(Bench &b, Rng &rng) {
  begin(b, "late_go_m");
  HostModel &h = b.host;
  h.knobs.go_m = 1.0;
  HostFault f = awaited(Kind::RdOwn, FaultAction::Delay);
  f.go_state = iny::go_state::M;
  h.add_fault(f);
  const uint64_t x = bank_line(10, 3, 10, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::RdOwn, x, 0, 0, &o)) return false;
  const size_t axi_from = g_axi.size();
  if (!wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::GO, kLate + 200, "the late GO-M")) return false;
  b.run(40);
  expect_orphans(b, 0, "after the late GO-M");
  if (find_axi(axi_from, true, 0, 0)) FAIL(b, "a second B for the timed-out write after its late GO-M");

  const size_t from = h.events.size();
  if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!settle(b, "the SnpInv after the late GO-M")) return false;
  const LinkEvent *answer = first_event(h, from, Link::D2hRsp, x);
  if (!answer || answer->opcode != iny::d2h_rsp::RspIFwdM)
    FAIL(b, "SnpInv of the line installed by a late GO-M answered %d, expected RspIFwdM",
         answer ? static_cast<int>(answer->opcode) : -1);
  uint8_t host_copy[kLineBytes];
  h.line(x, host_copy);
  if (memcmp(host_copy, o.expect, kLineBytes)) FAIL(b, "host line after the SnpInv is not the merged write");
  int copies = 0;
  for (size_t i = o.events_from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    copies += e.channel == Link::D2hData && e.line == x && !e.bogus;
  }
  if (copies != 1) FAIL(b, "%d copies of the modified line reached the host, expected 1", copies);

  // nothing left to evict
  const size_t flush_from = h.events.size();
  if (!b.flush_cache()) return false;
  if (first_event(h, flush_from, Link::D2hReq, x)) FAIL(b, "the line was evicted again after the SnpInv");

  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "at the end");
  return wrap_up(b);
}

// ItoMWr times out before GO_WritePull. The late pull still sends the written line.
bool body_late_go_writepull(Bench &b, Rng &rng) {
  begin(b, "late_go_writepull");
  HostModel &h = b.host;
  h.add_fault(awaited(Kind::Strong, FaultAction::Delay));
  const uint64_t x = bank_line(10, 0, 11, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::Strong, x, 0, 0, &o)) return false;
  if (!wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::GO_WritePull, kLate + 200, "the late pull"))
    return false;
  const LinkEvent *data = wait_event(b, o.events_from, Link::D2hData, x, 0, 500, "the pull data");
  if (!data) return false;
  if (memcmp(data->data, o.expect, kLineBytes)) FAIL(b, "late pull data is not the written line");
  b.run(40);
  expect_orphans(b, 0, "after the late pull");
  if (!settle(b, "the late pull")) return false;
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "at the end");
  return wrap_up(b);
}

// WOWrInvF gets its Fast_GO_WritePull and times out before ExtCmp. The late ExtCmp frees the orphan.
bool body_late_extcmp(Bench &b, Rng &rng) {
  begin(b, "late_extcmp");
  HostModel &h = b.host;
  h.add_fault(awaited(Kind::Weak, FaultAction::Delay));
  const uint64_t x = bank_line(10, 1, 12, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::Weak, x, 0, 0, &o)) return false;
  const LinkEvent *data = first_event(h, o.events_from, Link::D2hData, x, 0);
  if (!data)
    FAIL(b, "no pull data for the Fast_GO_WritePull before the timeout");
  else if (memcmp(data->data, o.expect, kLineBytes))
    FAIL(b, "pull data is not the written line");
  if (!wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::ExtCmp, kLate + 200, "the late ExtCmp"))
    return false;
  b.run(40);
  expect_orphans(b, 0, "after the late ExtCmp");
  if (!settle(b, "the late ExtCmp")) return false;
  uint8_t host_copy[kLineBytes];
  h.line(x, host_copy);
  if (memcmp(host_copy, o.expect, kLineBytes)) FAIL(b, "host line is not the weak write");
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "at the end");
  return wrap_up(b);
}

// A CleanEvict (clean victim policy 2) made by a CLFlush of an E line times out before GO_WritePull_Drop. The
// CLFlush waiting on it fails at once, and the late Drop retires the orphan without data.
bool body_late_go_writepull_drop(Bench &b, Rng &rng) {
  begin(b, "late_go_writepull_drop");
  HostModel &h = b.host;
  CsrSettings s = b.csr;
  s.clean_policy = iny::clean_policy::Evict;
  s.timeout_tick = kLogTick;
  if (!b.program(s)) return false;
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  h.knobs.clean_drop = 1.0;
  const uint64_t x = bank_line(10, 2, 13, 0);
  push_op(b, 0, read_burst(x, 0));
  if (!settle(b, "the read of X")) return false;

  HostFault f;
  f.action = FaultAction::Delay;
  f.message = iny::h2d_rsp::GO_WritePull_Drop;
  f.delay = kLate;
  h.add_fault(f);
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, 1, line_burst(rng, true, x, 1, 1, 3));
  const LinkEvent *evict = wait_event(b, from, Link::D2hReq, x, iny::d2h_req::CleanEvict, 2000, "the CleanEvict");
  if (!evict) return false;
  const uint32_t cqid = evict->id;
  const AxiSeen *answer = wait_axi(b, axi_from, true, 1, 1, until(b, evict->cycle + kTimeoutLatest + kAnswerSlack),
                                   "B of the CLFlush waiting on the timed-out CleanEvict");
  if (!answer) return false;
  if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "CLFlush behind a timed-out evict answered OKAY");
  if (first_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush)) FAIL(b, "CLFlush sent behind an orphaned evict");
  b.run(8);
  LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "after the CleanEvict timeout");
  expect_first(b, v, INY_ERR_TIMEOUT, cqid, false, x, "after the CleanEvict timeout");
  if (v.orphans != 1) FAIL(b, "ORPHAN_COUNT is %u after the CleanEvict timeout, expected 1", v.orphans);

  if (!wait_event(b, from, Link::H2dRsp, x, iny::h2d_rsp::GO_WritePull_Drop, kLate + 200, "the late Drop"))
    return false;
  b.run(40);
  expect_orphans(b, 0, "after the late Drop");
  if (first_event(h, from, Link::D2hData, x)) FAIL(b, "data sent for a CleanEvict answered GO_WritePull_Drop");

  // the line is free again
  const size_t again = h.events.size();
  const size_t b_from = g_axi.size();
  push_op(b, 2, line_burst(rng, true, x, 1, 2, 3));
  const AxiSeen *flushed = wait_axi(b, b_from, true, 2, 2, 3000, "B of the second CLFlush");
  if (flushed && flushed->resp != iny::axi_resp::OKAY) FAIL(b, "second CLFlush answered SLVERR");
  if (!first_event(h, again, Link::D2hReq, x, iny::d2h_req::CLFlush)) FAIL(b, "second CLFlush sent no CLFlush");
  if (!settle(b, "the second CLFlush")) return false;
  v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "at the end");
  s.clean_policy = 0;
  s.timeout_tick = 0;
  if (!b.program(s)) return false;
  return wrap_up(b);
}

// The late GO-E installs the line. A second H2D Data for the same CQID, sent after the tracker retired, and a raw
// copy of the GO are illegal: each is logged and dropped, and the line stays as it was.
bool body_late_duplicate(Bench &b, Rng &rng) {
  begin(b, "late_duplicate");
  HostModel &h = b.host;
  HostFault go = awaited(Kind::RdAny, FaultAction::Delay);
  go.go_state = iny::go_state::E;
  h.add_fault(go);
  HostFault data;
  data.action = FaultAction::Duplicate;
  data.message = kFaultData;
  data.delay = kLate + 60;
  h.add_fault(data);

  const uint64_t x = bank_line(10, 3, 14, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::RdAny, x, 0, 0, &o)) return false;
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  if (!wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::GO, kLate + 200, "the late GO-E")) return false;
  b.run_until([&] { return count_events(h, o.events_from, Link::H2dData, x) >= 2; }, 400, "the duplicate H2D Data");
  b.run(40);
  h.send_raw_rsp(iny::h2d_rsp::GO, o.cqid, iny::go_state::E, 0);
  b.run(40);
  expect_orphans(b, 0, "after the late GO-E");
  if (!settle(b, "the duplicates")) return false;

  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}, {INY_ERR_ILLEGAL_MESSAGE, 2}}, "after the duplicates");
  expect_first(b, v, INY_ERR_ILLEGAL_MESSAGE, o.cqid, false, 0, "after the duplicates");

  // still cached in E with the host's data
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, 1, read_burst(x, 1));
  const AxiSeen *answer = wait_axi(b, axi_from, false, 1, 1, 2000, "the read after the duplicates");
  if (!answer) return false;
  uint8_t expect[kLineBytes];
  h.line(x, expect);
  if (answer->resp != iny::axi_resp::OKAY || memcmp(answer->data, expect, kLineBytes))
    FAIL(b, "read after the duplicates did not return the host line with OKAY");
  if (first_event(h, from, Link::D2hReq, x)) FAIL(b, "line installed by the late GO-E was not cached");
  if (!settle(b, "the read")) return false;
  return wrap_up(b);
}

// ORDERED WRITE BEHIND AN ORPHANED WEAK WRITE
// ID 15 of port 0 is ordered. While the weak write ahead of it is orphaned, an ordered write fails at once without
// a D2H request. Once the late ExtCmp frees the CQID, ordered writes run again.
bool body_fence_orphan(Bench &b, Rng &rng) {
  begin(b, "fence_orphan");
  HostModel &h = b.host;
  CsrSettings s = b.csr;
  s.ordered_mask[0] = 0x8000;
  s.timeout_tick = kLogTick;
  if (!b.program(s)) return false;
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  HostFault f = awaited(Kind::Weak, FaultAction::Delay);
  f.delay = 8 * kLogTick + 3000;
  h.add_fault(f);

  const uint64_t x = bank_line(11, 0, 15, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::Weak, x, 0, 0, &o)) return false;

  const uint64_t y = bank_line(11, 1, 16, 0);
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  const uint64_t accept = push_op(b, 0, line_burst(rng, true, y, 1, 15, 2));
  const AxiSeen *held = wait_axi(b, axi_from, true, 0, 15, kAtOnce, "B of the ordered write behind the orphan");
  if (!held) return false;
  if (held->resp != iny::axi_resp::SLVERR) FAIL(b, "ordered write behind an orphaned weak write answered OKAY");
  if (first_event(h, from, Link::D2hReq, y)) FAIL(b, "ordered write behind an orphaned weak write was issued");
  printf("%s: ordered write answered %s %llu cycles after its AW\n", g_test,
         held->resp == iny::axi_resp::SLVERR ? "SLVERR" : "OKAY", static_cast<unsigned long long>(held->cycle - accept));

  if (!wait_event(b, o.events_from, Link::H2dRsp, x, iny::h2d_rsp::ExtCmp, f.delay + 200, "the late ExtCmp"))
    return false;
  b.run(40);
  expect_orphans(b, 0, "after the late ExtCmp");
  const size_t again = h.events.size();
  const size_t b_from = g_axi.size();
  push_op(b, 0, line_burst(rng, true, y, 1, 15, 2));
  const AxiSeen *done = wait_axi(b, b_from, true, 0, 15, 3000, "B of the ordered write after the late ExtCmp");
  if (done && done->resp != iny::axi_resp::OKAY) FAIL(b, "ordered write after the late ExtCmp answered SLVERR");
  if (!first_event(h, again, Link::D2hReq, y)) FAIL(b, "ordered write after the late ExtCmp sent no request");
  if (!settle(b, "the ordered write")) return false;
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "at the end");
  s.ordered_mask[0] = 0;
  s.timeout_tick = 0;
  if (!b.program(s)) return false;
  return wrap_up(b);
}

// WHOLE-CACHE FLUSH WITH AN ORPHAN
// The flush finds the orphaned read tracker, ends with DONE and ERROR, sends no CacheFlushed, logs FLUSH_ERROR
// and releases AXI traffic in bounded time.
bool body_flush_orphan(Bench &b, Rng &rng) {
  begin(b, "flush_orphan");
  HostModel &h = b.host;
  h.add_fault(awaited(Kind::RdAny, FaultAction::Drop));
  const uint64_t x = bank_line(12, 0, 17, 0);
  Orphan o;
  if (!time_out(b, rng, Kind::RdAny, x, 0, 0, &o)) return false;
  clear_log(b);

  const size_t from = h.events.size();
  const uint64_t start = b.cycle();
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  uint32_t status = 0;
  b.run_until([&] {
    status = csr_read(b, INY_REG_FLUSH_STATUS);
    return (status & INY_FLUSH_STATUS_DONE_MASK) != 0;
  }, kFlushBound, "FLUSH_STATUS.DONE with an orphan present");
  if (b.fatal()) return false;
  printf("%s: flush ended after %llu cycles with FLUSH_STATUS 0x%x\n", g_test,
         static_cast<unsigned long long>(b.cycle() - start), status);
  if (status != (INY_FLUSH_STATUS_DONE_MASK | INY_FLUSH_STATUS_ERROR_MASK))
    FAIL(b, "FLUSH_STATUS is 0x%x with an orphan present, expected DONE and ERROR", status);
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::D2hReq && h.events[i].opcode == iny::d2h_req::CacheFlushed)
      FAIL(b, "CacheFlushed sent although the flush found an orphan");
  b.run(8);
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_FLUSH_ERROR, 1}}, "after the flush");
  expect_first(b, v, INY_ERR_FLUSH_ERROR, 0, false, 0, "after the flush");
  if (v.orphans != 1) FAIL(b, "ORPHAN_COUNT is %u after the flush, expected 1", v.orphans);

  const size_t axi_from = g_axi.size();
  push_op(b, 1, read_burst(bank_line(12, 1, 18, 0), 1));
  const AxiSeen *answer = wait_axi(b, axi_from, false, 1, 1, 2000, "read after the failed flush");
  if (answer && answer->resp != iny::axi_resp::OKAY) FAIL(b, "read after the failed flush answered SLVERR");
  if (!settle(b, "the read after the flush")) return false;
  if (!clear_orphans(b)) return false;
  return wrap_up(b);
}

// ECC
// The injection is armed for bank, set and way 0 of a set not used before, so the first install into that set,
// which takes the lowest invalid way, carries the flipped bits.
namespace {

int set_of(uint64_t line) { return static_cast<int>(line >> 2) & 0xFF; }

void arm_ecc(Bench &b, uint64_t line, bool two_bits, uint32_t bit_a, uint32_t bit_b) {
  csr_write(b, INY_REG_ECC_INJECT_BITS, bit_a << INY_ECC_INJECT_BIT_A_SHIFT | bit_b << INY_ECC_INJECT_BIT_B_SHIFT);
  csr_write(b, INY_REG_ECC_INJECT_LOC,
            static_cast<uint32_t>(set_of(line)) << INY_ECC_INJECT_SET_SHIFT |
                static_cast<uint32_t>(bank_of(line)) << INY_ECC_INJECT_BANK_SHIFT);
  csr_write(b, INY_REG_ECC_INJECT_CTRL,
            INY_ECC_INJECT_ARM_MASK | (two_bits ? INY_ECC_INJECT_TWO_BITS_MASK : 0) | INY_ECC_INJECT_MATCH_LOC_MASK);
  const uint32_t ctrl = csr_read(b, INY_REG_ECC_INJECT_CTRL);
  if (!(ctrl & INY_ECC_INJECT_ARM_MASK)) FAIL(b, "ECC_INJECT_CTRL reads 0x%x after arming, ARM is 0", ctrl);
}

void expect_disarmed(Bench &b) {
  const uint32_t ctrl = csr_read(b, INY_REG_ECC_INJECT_CTRL);
  if (ctrl & INY_ECC_INJECT_ARM_MASK) FAIL(b, "ECC_INJECT_CTRL.ARM still 1 after the line write it matches");
}

// Reads the line once and returns the answer, with whether a D2H request went out.
const AxiSeen *read_once(Bench &b, uint64_t line, int port, uint8_t id, bool *missed) {
  const size_t from = b.host.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, port, read_burst(line, id));
  const AxiSeen *answer = wait_axi(b, axi_from, false, port, id, 3000, "the read");
  if (missed) *missed = first_event(b.host, from, Link::D2hReq, line) != nullptr;
  settle(b, "the read");
  return answer;
}

// An ownership write of the whole line that installs it in M through RdOwnNoData. The scoreboard learns of the
// double-bit error once the GO has made the line the block's own.
bool own_poisoned(Bench &b, Rng &rng, uint64_t line, std::vector<uint8_t> *written) {
  const size_t from = b.host.events.size();
  AxiBurst w = line_burst(rng, true, line, 1, 0, 0);
  written->assign(w.beats[0].data, w.beats[0].data + kLineBytes);
  push_op(b, 0, w);
  if (!wait_event(b, from, Link::H2dRsp, line, iny::h2d_rsp::GO, 3000, "the GO of the ownership write")) return false;
  b.scoreboard.poison_line(line, b.cycle());
  if (!settle(b, "the ownership write")) return false;
  b.scoreboard.poison_line(line, b.cycle());
  expect_disarmed(b);
  return !b.fatal();
}

}  // namespace

// A single-bit error is corrected, and each read of the line counts once in ECC_CORRECTED without loading
// ERR_FIRST.
bool body_ecc_single(Bench &b, Rng &) {
  begin(b, "ecc_single");
  set_tick(b, 0);
  const uint64_t x = bank_line(16, 1, 30, 0);
  arm_ecc(b, x, false, 70, 0);
  uint8_t expect[kLineBytes];
  b.host.line(x, expect);
  bool missed = false;
  const AxiSeen *answer = read_once(b, x, 0, 0, &missed);
  if (!answer) return false;
  expect_disarmed(b);
  const uint32_t after_fill = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ECC_CORRECTED));
  if (after_fill > 1) FAIL(b, "ERR_COUNT0 is %u after one fill", after_fill);
  for (int n = 1; n <= 2; ++n) {
    answer = read_once(b, x, 1, static_cast<uint8_t>(n), &missed);
    if (!answer) return false;
    if (missed) FAIL(b, "hit %d sent a D2H request", n);
    if (answer->resp != iny::axi_resp::OKAY || memcmp(answer->data, expect, kLineBytes))
      FAIL(b, "hit %d on a line with a single-bit error did not return the corrected line with OKAY", n);
    const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ECC_CORRECTED));
    if (count != after_fill + static_cast<uint32_t>(n))
      FAIL(b, "ERR_COUNT0 is %u after hit %d, expected %u", count, n, after_fill + n);
  }
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_ECC_CORRECTED, after_fill + 2}}, "after the hits");
  if (v.first & INY_ERR_FIRST_VALID_MASK) FAIL(b, "ECC_CORRECTED loaded ERR_FIRST_CLASS (0x%08x)", v.first);
  expect_irq(b, INY_ERR_ECC_CORRECTED, "after the hits");
  return wrap_up(b);
}

// A double-bit error poisons the data read for an AXI hit (SLVERR), counted once per read.
bool body_ecc_double_hit(Bench &b, Rng &) {
  begin(b, "ecc_double_hit");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint64_t x = bank_line(16, 2, 31, 0);
  arm_ecc(b, x, true, 3, 9);
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, 0, read_burst(x, 0));
  b.run_until([&] {
    return first_event(h, from, Link::H2dRsp, x, iny::h2d_rsp::GO) && first_event(h, from, Link::H2dData, x);
  }, 3000, "the fill");
  b.scoreboard.poison_line(x, b.cycle());
  if (!wait_axi(b, axi_from, false, 0, 0, 2000, "the read that fills the line")) return false;
  settle(b, "the fill");
  expect_disarmed(b);
  const uint32_t after_fill = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ECC_UNCORRECTABLE));
  if (after_fill > 1) FAIL(b, "ERR_COUNT1 is %u after one fill", after_fill);
  clear_log(b);
  for (int n = 1; n <= 2; ++n) {
    bool missed = false;
    const AxiSeen *answer = read_once(b, x, 1, static_cast<uint8_t>(n), &missed);
    if (!answer) return false;
    if (missed) FAIL(b, "hit %d sent a D2H request", n);
    if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "hit %d on a line with a double-bit error returned OKAY", n);
    const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ECC_UNCORRECTABLE));
    if (count != static_cast<uint32_t>(n)) FAIL(b, "ERR_COUNT1 is %u after hit %d, expected %d", count, n, n);
  }
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_ECC_UNCORRECTABLE, 2}}, "after the hits");
  expect_first(b, v, INY_ERR_ECC_UNCORRECTABLE, 0, false, x, "after the hits");
  expect_irq(b, INY_ERR_ECC_UNCORRECTABLE, "after the hits");
  return wrap_up(b);
}

// A dirty line with a double-bit error chosen as a victim leaves as DirtyEvict with the poison bit set.
bool body_ecc_double_victim(Bench &b, Rng &rng) {
  begin(b, "ecc_double_victim");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint64_t x = bank_line(16, 3, 32, 0);
  arm_ecc(b, x, true, 100, 101);
  std::vector<uint8_t> written;
  if (!own_poisoned(b, rng, x, &written)) return false;
  clear_log(b);

  const size_t from = h.events.size();
  int mates = 0;
  for (int tag = 1; tag <= 48 && !first_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict); ++tag) {
    read_once(b, set_mate(x, tag), 2, static_cast<uint8_t>(tag % 16), nullptr);
    ++mates;
  }
  if (!settle(b, "the victim")) return false;
  const LinkEvent *evict = first_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
  if (!evict) {
    FAIL(b, "line never chosen as a victim after %d reads of its set", mates);
    return false;
  }
  const LinkEvent *data = first_event(h, from, Link::D2hData, x, 0);
  if (!data)
    FAIL(b, "no pull data for the DirtyEvict");
  else if (!data->poison)
    FAIL(b, "DirtyEvict data of a line with a double-bit error has poison 0");
  printf("%s: victim after %d reads of the set, pull data poison %d\n", g_test, mates, data ? data->poison : -1);
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_ECC_UNCORRECTABLE, 1}}, "after the evict");
  expect_first(b, v, INY_ERR_ECC_UNCORRECTABLE, 0, false, x, "after the evict");
  return wrap_up(b);
}

// A dirty line with a double-bit error answers SnpInv with RspIFwdM and poisoned data.
bool body_ecc_double_snoop(Bench &b, Rng &rng) {
  begin(b, "ecc_double_snoop");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint64_t x = bank_line(16, 0, 33, 0);
  arm_ecc(b, x, true, 512, 5);
  std::vector<uint8_t> written;
  if (!own_poisoned(b, rng, x, &written)) return false;
  clear_log(b);
  const size_t from = h.events.size();
  if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!settle(b, "the snoop")) return false;
  const LinkEvent *answer = first_event(h, from, Link::D2hRsp, x);
  const LinkEvent *data = first_event(h, from, Link::D2hData, x, 1);
  if (!answer || answer->opcode != iny::d2h_rsp::RspIFwdM) FAIL(b, "SnpInv of an M line did not answer RspIFwdM");
  if (!data)
    FAIL(b, "no snoop data");
  else if (!data->poison)
    FAIL(b, "snoop data of a line with a double-bit error has poison 0");
  const LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_ECC_UNCORRECTABLE, 1}}, "after the snoop");
  expect_first(b, v, INY_ERR_ECC_UNCORRECTABLE, 0, false, x, "after the snoop");
  return wrap_up(b);
}

// Poisoned H2D Data with GO-M is installed poisoned: the read fails, a hit fails without counting an ECC class,
// and a SnpInv forwards the line with poison set.
bool body_poison_h2d(Bench &b, Rng &) {
  begin(b, "poison_h2d");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint64_t x = bank_line(16, 1, 34, 0);
  h.knobs.poison = 1.0;
  h.knobs.go_m = 1.0;
  const size_t from = h.events.size();
  bool missed = false;
  const AxiSeen *answer = read_once(b, x, 0, 0, &missed);
  h.knobs.poison = 0.0;
  if (!answer) return false;
  if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "read filled with poisoned data returned OKAY");
  const LinkEvent *req = first_event(h, from, Link::D2hReq, x);
  LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_POISON_RECEIVED, 1}}, "after the fill");
  expect_first(b, v, INY_ERR_POISON_RECEIVED, req ? req->id : 0, false, x, "after the fill");

  answer = read_once(b, x, 1, 1, &missed);
  if (!answer) return false;
  if (missed) FAIL(b, "read of the poisoned line sent a request");
  if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "hit on a poisoned line returned OKAY");

  const size_t snoop_from = h.events.size();
  if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!settle(b, "the snoop")) return false;
  const LinkEvent *data = first_event(h, snoop_from, Link::D2hData, x, 1);
  if (!data)
    FAIL(b, "SnpInv of a poisoned M line sent no data");
  else if (!data->poison)
    FAIL(b, "snoop data of a line installed poisoned has poison 0");
  v = read_view(b);
  expect_counts(b, v, {{INY_ERR_POISON_RECEIVED, 1}}, "after the hit and the snoop");
  return wrap_up(b);
}

// ECC COUNTED ONCE
// Line X of bank 0 holds an injected error. Port 0 reads X among hits in banks 1 to 3, some of them on X's ID
// ahead of it, so X's data waits for its turn to return, with R backpressure in half the cases. Every read of X
// counts exactly once in its class.
namespace {

bool inject_fill(Bench &b, uint64_t line, bool two_bits, uint32_t bit_a, uint32_t bit_b) {
  HostModel &h = b.host;
  csr_write(b, INY_REG_ECC_INJECT_BITS, bit_a << INY_ECC_INJECT_BIT_A_SHIFT | bit_b << INY_ECC_INJECT_BIT_B_SHIFT);
  csr_write(b, INY_REG_ECC_INJECT_LOC,
            static_cast<uint32_t>(line >> 2 & 0x3F) << INY_ECC_INJECT_SET_SHIFT |
                static_cast<uint32_t>(bank_of(line)) << INY_ECC_INJECT_BANK_SHIFT);
  csr_write(b, INY_REG_ECC_INJECT_CTRL,
            INY_ECC_INJECT_ARM_MASK | (two_bits ? INY_ECC_INJECT_TWO_BITS_MASK : 0) | INY_ECC_INJECT_MATCH_LOC_MASK);
  const size_t from = h.events.size();
  b.engines[0]->push(read_burst(line, 0));
  if (!b.run_until([&] {
        return first_event(h, from, Link::H2dRsp, line, iny::h2d_rsp::GO) && first_event(h, from, Link::H2dData, line);
      }, 4000, "the fill of an injected line"))
    return false;
  // A double-bit error poisons the stored copy from its install on.
  if (two_bits) b.scoreboard.poison_line(line, b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the read of an injected line")) return false;
  if (csr_read(b, INY_REG_ECC_INJECT_CTRL) & INY_ECC_INJECT_ARM_MASK)
    FAIL(b, "ECC_INJECT_CTRL.ARM still 1 after the fill of line 0x%llx", static_cast<unsigned long long>(line));
  return !b.fatal();
}

}  // namespace

bool body_ecc_count_once(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "ecc_count_once", kRecordEnd);
  set_tick(b, 0);
  AxiEngine &port = *b.engines[0];

  // hits in banks 1 to 3
  std::vector<uint64_t> others;
  for (int k = 0; k < 31; ++k) others.push_back(bank_line(0x48, 1 + k % 3, 10 + k / 3, 0));
  for (size_t k = 0; k < others.size(); ++k)
    b.engines[k % kPorts]->push(read_burst(others[k], static_cast<uint8_t>(k / kPorts)));
  if (!b.run_until([&] { return all_idle(b); }, 10000, "the fills of the lines in banks 1 to 3")) return false;

  const uint64_t single = bank_line(0x48, 0, 7, 0), dual = bank_line(0x48, 0, 9, 0);
  if (!inject_fill(b, single, false, 64 * 3 + 17, 0)) return false;
  if (!inject_fill(b, dual, true, 64 * 5 + 2, 64 * 5 + 33)) return false;

  const int competing[] = {0, 1, 2, 3, 5, 8, 13, 21, 31};
  int cases = 0;
  for (int two = 0; two < 2; ++two) {
    const uint64_t x = two ? dual : single;
    const int cls = two ? err_class::EccUncorrectable : err_class::EccCorrected;
    for (int n : competing) {
      for (int slow = 0; slow < 2; ++slow) {
        clear_log(b, f.log);
        port.knobs.r_ready = slow ? 0.3 : 1.0;
        const size_t ops_from = f.probe.ops.size();
        const int ahead = n / 2;
        for (int k = 0; k < ahead; ++k) port.push(read_burst(others[k], 2));
        port.push(read_burst(x, 2));
        for (int k = ahead; k < n; ++k) port.push(read_burst(others[k], static_cast<uint8_t>(3 + k % 4)));
        if (!b.run_until([&] { return all_idle(b); }, 6000, "the reads of X and the competing hits")) return false;
        const Op *op = f.probe.find(false, x, ops_from);
        if (!op) {
          FAIL(b, "the read of line 0x%llx was not seen on port 0", static_cast<unsigned long long>(x));
          return false;
        }
        const uint32_t want = two ? iny::axi_resp::SLVERR : iny::axi_resp::OKAY;
        if (op->resp != want)
          FAIL(b, "read of line 0x%llx with a %s error among %d hits answered resp %u", static_cast<unsigned long long>(x),
               two ? "double-bit" : "single-bit", n, op->resp);
        f.log.event(cls, op->answer, 0, false, x);
        const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(cls));
        char what[96];
        snprintf(what, sizeof what, "%s error, %d competing reads, rready %s", two ? "double-bit" : "single-bit", n,
                 slow ? "0.3" : "1");
        printf("%s: %s: ERR_COUNT%d %u, read of X answered %llu cycles after its AR\n", g_test, what, cls, count,
               static_cast<unsigned long long>(op->answer - op->accept));
        expect_log(b, g_test, f.log, what);
        ++cases;
      }
    }
  }
  port.knobs.r_ready = 1.0;
  printf("%s: %d cases\n", g_test, cases);
  return wrap_up(b, f);
}

// ECC IN FOUR BANKS
// Four lines in each bank hold a double-bit error and four a single-bit error. After a lone read of a double-bit
// line, the four ports read them at once, one bank each. Each read counts once in its class, and the record keeps
// the lone read.
bool body_ecc_four_banks(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "ecc_four_banks", kTickEnd);
  set_tick(b, 0);
  std::vector<uint64_t> lines;
  std::set<uint64_t> doubles;
  constexpr int kPerBank = 4;
  for (int k = 0; k < kPerBank; ++k) {
    for (int bank = 0; bank < 4; ++bank) {
      const uint32_t word = static_cast<uint32_t>((bank + k) % 8);
      const uint64_t d = bank_line(0x34, bank, 20 + k, 0);
      const uint64_t s = bank_line(0x34, bank, 28 + k, 0);
      if (!inject_fill(b, d, true, 64 * word + 3, 64 * word + 40)) return false;
      if (!inject_fill(b, s, false, 64 * word + 17, 0)) return false;
      lines.push_back(d);
      lines.push_back(s);
      doubles.insert(d);
    }
  }
  clear_log(b, f.log);
  const size_t lone = f.probe.ops.size();
  b.engines[2]->push(read_burst(lines[0], 5));
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the lone read")) return false;
  if (f.probe.ops.size() != lone + 1) {
    FAIL(b, "the lone read was not seen on the port");
    return false;
  }
  f.log.event(err_class::EccUncorrectable, f.probe.ops[lone].accept, 0, false, lines[0]);
  expect_log(b, g_test, f.log, "after the lone read");

  // Port p reads the lines of bank p in turn, so every bank reads its data array in the same cycles, first the
  // double-bit lines, then the single-bit lines, then both mixed over all banks. Reads of one line follow each
  // other slowly, and ports that read every bank in turn fall into step on one bank, so both are avoided.
  // lines[2 * (4 * k + bank)] is double-bit line k of the bank, the next one its single-bit line
  auto bank_pick = [&](int port, int round, int kind) { return lines[2 * (4 * (round % kPerBank) + port) + kind]; };
  constexpr int kRounds = 256;
  int double_reads = 0, single_reads = 0;
  auto storm = [&](const char *what, const std::function<uint64_t(int port, int round)> &pick) {
    const size_t from = f.probe.ops.size();
    for (int r = 0; r < kRounds; ++r)
      for (int p = 0; p < kPorts; ++p) b.engines[p]->push(read_burst(pick(p, r), static_cast<uint8_t>(r % kAxiIds)));
    if (!b.run_until([&] { return all_idle(b); }, 20000, what)) return false;
    int seen = 0;
    uint64_t first = ~0ull, last = 0;
    for (size_t i = from; i < f.probe.ops.size(); ++i) {
      const Op &op = f.probe.ops[i];
      first = std::min(first, op.answer);
      last = std::max(last, op.answer);
      const bool two = doubles.count(op.line) != 0;
      f.log.event(two ? err_class::EccUncorrectable : err_class::EccCorrected, op.answer, 0, false, op.line);
      (two ? double_reads : single_reads)++;
      ++seen;
      const uint32_t want = two ? iny::axi_resp::SLVERR : iny::axi_resp::OKAY;
      if (op.resp != want)
        FAIL(b, "%s: read of line 0x%llx with a %s error answered resp %u", what,
             static_cast<unsigned long long>(op.line), two ? "double-bit" : "single-bit", op.resp);
    }
    if (seen != kRounds * kPorts) FAIL(b, "%s: %d of %d reads seen", what, seen, kRounds * kPorts);
    printf("%s: %s: %d reads answered over cycles %llu to %llu\n", g_test, what, seen,
           static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
    expect_log(b, g_test, f.log, what);
    return !b.fatal();
  };
  if (!storm("double-bit storm", [&](int p, int r) { return bank_pick(p, r, 0); })) return false;
  if (!storm("single-bit storm", [&](int p, int r) { return bank_pick(p, r, 1); })) return false;
  if (!storm("mixed storm", [&](int p, int r) { return lines[(p * 3 + r) % lines.size()]; })) return false;
  printf("%s: %d reads of double-bit lines and %d of single-bit lines\n", g_test, double_reads, single_reads);
  expect_log(b, g_test, f.log, "after the sustained reads");
  return wrap_up(b, f);
}

// SEVERAL ORPHANS
// Two reads and a full ownership write time out together. ORPHAN_COUNT reads 3 and drops by one at each late GO.
// The late GO-E of the RdOwnNoData still installs the written line, which a SnpInv then forwards. Then a DirtyEvict
// and a CleanEvict that cannot go out for lack of D2H Req credits time out, and each leaves the count when a SnpInv
// cancels it.
bool body_orphan_count(Bench &b, Rng &rng) {
  begin(b, "orphan_count");
  HostModel &h = b.host;
  for (int i = 0; i < 3; ++i) {
    HostFault f = awaited(Kind::RdAny, FaultAction::Delay);
    f.delay = kLate + 300 * static_cast<uint64_t>(i);
    h.add_fault(f);
  }
  const uint64_t lines[3] = {bank_line(20, 0, 41, 0), bank_line(20, 1, 42, 0), bank_line(20, 2, 43, 0)};
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  uint8_t written[kLineBytes];
  h.line(lines[1], written);
  push_op(b, 0, read_burst(lines[0], 0));
  push_op(b, 1, op_burst(rng, Kind::RdOwnNoData, lines[1], 1, written));
  push_op(b, 2, read_burst(lines[2], 2));

  uint32_t cqids[3] = {};
  for (int i = 0; i < 3; ++i) {
    const LinkEvent *req = wait_event(b, from, Link::D2hReq, lines[i], -1, 2000, "the three requests");
    if (!req) return false;
    cqids[i] = req->id;
    const uint64_t deadline = req->cycle + kTimeoutLatest + kAnswerSlack;
    const AxiSeen *answer = wait_axi(b, axi_from, i == 1, i, static_cast<uint32_t>(i),
                                     until(b, deadline),
                                     "AXI answer by the timeout of one of three requests");
    if (!answer) return false;
    if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "operation %d answered OKAY across its timeout", i);
  }
  b.run(8);
  LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 3}}, "after three timeouts");
  const uint32_t first_id = (v.first & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
  int first = -1;
  for (int i = 0; i < 3; ++i)
    if (cqids[i] == first_id) first = i;
  if (first < 0)
    FAIL(b, "ERR_FIRST_CLASS ID %u is none of the timed-out CQIDs", first_id);
  else
    expect_first(b, v, INY_ERR_TIMEOUT, first_id, false, lines[first], "after three timeouts");
  if (v.orphans != 3) FAIL(b, "ORPHAN_COUNT is %u with three orphans", v.orphans);

  // the late GOs arrive in request order, 300 cycles apart
  for (int arrived = 1; arrived <= 3; ++arrived) {
    b.run_until([&] {
      int gos = 0;
      for (size_t i = from; i < h.events.size(); ++i)
        gos += h.events[i].channel == Link::H2dRsp && h.events[i].opcode == iny::h2d_rsp::GO;
      return gos >= arrived;
    }, kLate + 1000, "a late GO");
    if (b.fatal()) return false;
    b.run(40);
    const uint32_t orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
    if (orphans != static_cast<uint32_t>(3 - arrived))
      FAIL(b, "ORPHAN_COUNT is %u after %d late GOs, expected %d", orphans, arrived, 3 - arrived);
  }
  if (!settle(b, "the late GOs")) return false;

  const size_t snoop_from = h.events.size();
  if (!h.snoop(lines[1], iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!settle(b, "the SnpInv")) return false;
  const LinkEvent *data = first_event(h, snoop_from, Link::D2hData, lines[1], 1);
  if (!data || memcmp(data->data, written, kLineBytes))
    FAIL(b, "SnpInv after the late GO-E of a timed-out RdOwnNoData did not forward the written line");

  // an orphaned evict that a snoop cancels leaves the count, dirty and clean
  for (int dirty = 1; dirty >= 0; --dirty) {
    CsrSettings s = b.csr;
    s.clean_policy = dirty ? 0 : iny::clean_policy::Evict;
    if (!b.program(s)) return false;
    const uint64_t x = bank_line(20, 3, 45 + dirty, 0);
    uint8_t line_data[kLineBytes];
    if (!own_line(b, rng, x, dirty, line_data)) return false;
    if (!drain_req_credits(b, 0x2A + static_cast<uint64_t>(dirty))) return false;
    h.knobs.hold_answers = false;
    h.release_answers(b.cycle());

    const size_t evict_from = h.events.size(), b_from = g_axi.size();
    push_op(b, 3, line_burst(rng, true, x, 1, 8, iny::write_class::Strong));
    const AxiSeen *failed = wait_axi(b, b_from, true, 3, 8, kTimeoutLatest + kAnswerSlack + 200,
                                     "B of the write parked on the evict that cannot go out");
    if (!failed) return false;
    if (failed->resp != iny::axi_resp::SLVERR) FAIL(b, "write parked on the timed-out evict answered OKAY");
    b.run(8);
    expect_orphans(b, 1, dirty ? "after the timeout of the DirtyEvict" : "after the timeout of the CleanEvict");
    if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop of the evicted line");
    const LinkEvent *answer = wait_event(b, evict_from, Link::D2hRsp, x, -1, 400, "the snoop of the evicted line");
    if (!answer) return false;
    const uint32_t want = dirty ? iny::d2h_rsp::RspIFwdM : iny::d2h_rsp::RspIHitSE;
    if (answer->opcode != want)
      FAIL(b, "SnpInv of the orphaned %s answered %s, expected %s", dirty ? "DirtyEvict" : "CleanEvict",
           snoop_rsp_name(answer->opcode), snoop_rsp_name(want));
    b.run(40);
    expect_orphans(b, 0, dirty ? "after the snoop cancelled the orphaned DirtyEvict"
                               : "after the snoop cancelled the orphaned CleanEvict");
    h.knobs.hold_req_credits = false;
    if (!settle(b, "the credits given back")) return false;
    if (seen(h, evict_from, Link::D2hReq, x, dirty ? iny::d2h_req::DirtyEvict : iny::d2h_req::CleanEvict))
      FAIL(b, "the %s cancelled by the snoop went out", dirty ? "DirtyEvict" : "CleanEvict");
  }
  CsrSettings s = b.csr;
  s.clean_policy = 0;
  if (!b.program(s)) return false;
  return wrap_up(b);
}
