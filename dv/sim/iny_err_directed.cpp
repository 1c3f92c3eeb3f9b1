#include "iny_err_directed.h"

#include <algorithm>
#include <map>
#include <memory>
#include <string>

#include "iny_dcoh_regs.h"
#include "iny_traffic.h"

namespace {

// TIMING
// A tick of 64 cycles keeps every timeout under 600 cycles.
constexpr uint32_t kTick = 64;
constexpr uint64_t kTimeoutEarliest = 7 * kTick;     // after the address handshake
constexpr uint64_t kTimeoutLatest = 8 * kTick + 16;  // after the request first shows valid
constexpr uint64_t kAnswerSlack = 64;                // from the timeout to the AXI answer
constexpr uint64_t kLate = 8 * kTick + 400;          // fault delay that lands past the timeout
constexpr uint64_t kAtOnce = 200;                    // bound for answers given without a D2H message
constexpr uint64_t kFlushBound = 4000;               // a flush that ends with an error

const char *const kClassNames[INY_ERR_CLASSES] = {
    "ECC_CORRECTED", "ECC_UNCORRECTABLE", "POISON_RECEIVED", "GO_ERR", "GO_ERR_WRITEPULL",
    "ILLEGAL_DROP", "ILLEGAL_MESSAGE", "TIMEOUT", "DIRTY_LOST", "FLUSH_ERROR"};

const char *g_test = "err";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)


void merge(uint8_t *line, const WriteBeat &beat) {
  for (int i = 0; i < kLineBytes; ++i)
    if (beat.strb >> i & 1) line[i] = beat.data[i];
}

bool zero_line(const uint8_t *data) {
  for (int i = 0; i < kLineBytes; ++i)
    if (data[i]) return false;
  return true;
}

// CSR ACCESS
bool csr_write(Bench &b, uint32_t addr, uint32_t data, uint8_t strb = 0xF) {
  b.apb.write(addr, data, nullptr, strb);
  return b.run_until([&] { return b.apb.idle(); }, 100, "an APB write");
}

uint32_t csr_read(Bench &b, uint32_t addr) {
  bool ok = true;
  return b.read_csr(addr, &ok);
}

struct LogView {
  uint32_t count[INY_ERR_CLASSES];
  uint32_t first, addr_lo, addr_hi, irq_status, orphans;
};

LogView read_log(Bench &b) {
  LogView v{};
  for (int n = 0; n < INY_ERR_CLASSES; ++n) v.count[n] = csr_read(b, INY_REG_ERR_COUNT(n));
  v.first = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  v.addr_lo = csr_read(b, INY_REG_ERR_FIRST_ADDR_LO);
  v.addr_hi = csr_read(b, INY_REG_ERR_FIRST_ADDR_HI);
  v.irq_status = csr_read(b, INY_REG_IRQ_STATUS);
  v.orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  return v;
}

// IRQ_STATUS bits cleared by a W1C since the log was last cleared, while their counts stay
uint32_t g_status_cleared = 0;

void clear_log(Bench &b) {
  g_status_cleared = 0;
  for (int n = 0; n < INY_ERR_CLASSES; ++n) csr_write(b, INY_REG_ERR_COUNT(n), 0);
  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
}

// Every class not named must read 0, and IRQ_STATUS must hold exactly the classes counted.
void expect_counts(Bench &b, const LogView &v, const std::map<int, uint32_t> &want, const char *when) {
  uint32_t status = 0;
  for (int n = 0; n < INY_ERR_CLASSES; ++n) {
    auto it = want.find(n);
    const uint32_t expect = it == want.end() ? 0 : it->second;
    if (expect && !(g_status_cleared >> n & 1)) status |= 1u << n;
    if (v.count[n] != expect)
      FAIL(b, "%s: ERR_COUNT%d (%s) is %u, expected %u", when, n, kClassNames[n], v.count[n], expect);
  }
  if (v.irq_status != status)
    FAIL(b, "%s: IRQ_STATUS is 0x%03x, expected 0x%03x", when, v.irq_status, status);
}

void expect_first(Bench &b, const LogView &v, int cls, uint32_t id, bool uqid, uint64_t line, const char *when) {
  const uint32_t want = INY_ERR_FIRST_VALID_MASK | static_cast<uint32_t>(cls) |
                        (uqid ? INY_ERR_FIRST_ID_IS_UQID_MASK : 0) | (id << INY_ERR_FIRST_ID_SHIFT);
  if (v.first != want)
    FAIL(b, "%s: ERR_FIRST_CLASS is 0x%08x, expected 0x%08x (class %s, ID %u)", when, v.first, want,
         kClassNames[cls], id);
  const uint64_t addr = line << 6;
  const uint32_t lo = static_cast<uint32_t>(addr), hi = static_cast<uint32_t>(addr >> 32) & INY_ERR_FIRST_ADDR_HI_MASK;
  if (v.addr_lo != lo || v.addr_hi != hi)
    FAIL(b, "%s: ERR_FIRST_ADDR is 0x%05x_%08x, expected 0x%05x_%08x", when, v.addr_hi, v.addr_lo, hi, lo);
}

void expect_orphans(Bench &b, uint32_t want, const char *when) {
  const uint32_t got = csr_read(b, INY_REG_ORPHAN_COUNT);
  if (got != want) FAIL(b, "%s: ORPHAN_COUNT is %u, expected %u", when, got, want);
}

// irq follows IRQ_STATUS & IRQ_ENABLE one cycle late.
void expect_irq(Bench &b, int cls, const char *when) {
  csr_write(b, INY_REG_IRQ_ENABLE, 1u << cls);
  b.run(3);
  if (!b.dut.top().irq) FAIL(b, "%s: irq low with IRQ_STATUS bit %d set and enabled", when, cls);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK & ~(1u << cls) & ~csr_read(b, INY_REG_IRQ_STATUS));
  b.run(3);
  if (b.dut.top().irq) FAIL(b, "%s: irq high with every set IRQ_STATUS bit disabled", when);
  csr_write(b, INY_REG_IRQ_ENABLE, 1u << cls);
  csr_write(b, INY_REG_IRQ_STATUS, 1u << cls);
  g_status_cleared |= 1u << cls;
  b.run(3);
  if (csr_read(b, INY_REG_IRQ_STATUS) >> cls & 1) FAIL(b, "%s: IRQ_STATUS bit %d survives its W1C", when, cls);
  if (b.dut.top().irq) FAIL(b, "%s: irq high after the W1C of IRQ_STATUS", when);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
}

void set_tick(Bench &b, uint32_t tick) {
  b.csr.timeout_tick = tick;
  csr_write(b, INY_REG_TIMEOUT_TICK, tick);
  b.scoreboard.set_timeout_tick(tick, b.cycle());
}

// AXI ANSWERS
struct AxiSeen {
  bool write;
  int port;
  uint32_t id;
  uint32_t resp;
  uint64_t cycle;
  uint8_t data[kLineBytes];
};

std::vector<AxiSeen> g_axi;

void watch_axi(Bench &b) {
  for (auto &engine : b.engines) {
    engine->on_r = [](const AxiR &r) {
      AxiSeen s{false, r.port, r.id, r.resp, r.cycle, {}};
      memcpy(s.data, r.data, kLineBytes);
      g_axi.push_back(s);
    };
    engine->on_b = [](const AxiB &beat) { g_axi.push_back({true, beat.port, beat.id, beat.resp, beat.cycle, {}}); };
  }
}

uint64_t until(Bench &b, uint64_t deadline) { return deadline > b.cycle() ? deadline - b.cycle() : 0; }

const AxiSeen *find_axi(size_t from, bool write, int port, uint32_t id) {
  for (size_t i = from; i < g_axi.size(); ++i)
    if (g_axi[i].write == write && g_axi[i].port == port && g_axi[i].id == id) return &g_axi[i];
  return nullptr;
}

const AxiSeen *wait_axi(Bench &b, size_t from, bool write, int port, uint32_t id, uint64_t limit, const char *what) {
  const uint64_t start = b.cycle();
  while (!find_axi(from, write, port, id)) {
    if (b.fatal()) return nullptr;
    if (b.cycle() - start > limit) {
      FAIL(b, "no %s within %llu cycles", what, static_cast<unsigned long long>(limit));
      b.host.print_state(stdout);
      return nullptr;
    }
    b.step();
  }
  return find_axi(from, write, port, id);
}

// Pushes a burst and returns the cycle of its address handshake.
uint64_t push_op(Bench &b, int port, const AxiBurst &burst) {
  AxiEngine &engine = *b.engines[port];
  const uint64_t before = burst.write ? engine.stats.aw : engine.stats.ar;
  engine.push(burst);
  b.run_until([&] { return (burst.write ? engine.stats.aw : engine.stats.ar) > before; }, 2000,
              "an address handshake");
  return b.cycle() - 1;
}

// LINK EVENTS
const LinkEvent *find_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      return &e;
  }
  return nullptr;
}

int count_events(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1) {
  int n = 0;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    n += e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode));
  }
  return n;
}

const LinkEvent *wait_event(Bench &b, size_t from, Link channel, uint64_t line, int opcode, uint64_t limit,
                            const char *what) {
  const LinkEvent *e = nullptr;
  b.run_until([&] { return (e = find_event(b.host, from, channel, line, opcode)) != nullptr; }, limit, what);
  return e;
}

bool settle(Bench &b, const char *what) { return b.run_until([&] { return all_idle(b); }, 20000, what); }

// TEST FRAME
void begin(Bench &b, const char *name) {
  g_test = name;
  g_axi.clear();
  watch_axi(b);
  b.host.clear_faults();
  set_tick(b, kTick);
  clear_log(b);
}

// Leaves the block as the common end of a scenario expects it: no faults, no tick, an empty log.
bool wrap_up(Bench &b) {
  if (b.fatal()) return false;
  b.host.clear_faults();
  set_tick(b, 0);
  clear_log(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  b.host.stats.poison = b.host.stats.go_err = b.host.stats.wr_err = 0;
  for (auto &engine : b.engines) {
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
  return !b.fatal();
}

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
  const LogView v = read_log(b);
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
  if (find_event(b.host, from, Link::D2hReq, line))
    FAIL(b, "operation on an orphaned line sent a D2H request");
  printf("%s: operation behind the orphan answered SLVERR %llu cycles after its address handshake\n", g_test,
         static_cast<unsigned long long>(answer->cycle - accept));
}

bool timeout_body(Bench &b, Rng &rng, Kind kind, const char *name) {
  begin(b, name);
  if (kind == Kind::RdShared) {
    CsrSettings s = b.csr;
    s.rd_shared = true;
    s.timeout_tick = kTick;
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
  if (!find_event(b.host, from, Link::D2hReq, x)) FAIL(b, "read after recovery sent no request");
  if (!settle(b, "the read after recovery")) return false;
  return wrap_up(b);
}

}  // namespace

// SETUP
void setup_err_directed(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.go_m = 0.0;
  k.data_jitter = 4;
  k.clean_drop = 0.0;
  k.extcmp_first = 0.0;
  k.wrinv_split = 0.0;
  b.host.record = true;
}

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
  const LogView v = read_log(b);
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
  const bool refetch = find_event(h, from, Link::D2hReq, x) != nullptr;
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
  const LogView v = read_log(b);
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
  const LinkEvent *answer = find_event(h, from, Link::D2hRsp, x);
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
  if (find_event(h, flush_from, Link::D2hReq, x)) FAIL(b, "the line was evicted again after the SnpInv");

  const LogView v = read_log(b);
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
  const LogView v = read_log(b);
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
  const LinkEvent *data = find_event(h, o.events_from, Link::D2hData, x, 0);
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
  const LogView v = read_log(b);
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
  s.timeout_tick = kTick;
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
  if (find_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush)) FAIL(b, "CLFlush sent behind an orphaned evict");
  b.run(8);
  LogView v = read_log(b);
  expect_counts(b, v, {{INY_ERR_TIMEOUT, 1}}, "after the CleanEvict timeout");
  expect_first(b, v, INY_ERR_TIMEOUT, cqid, false, x, "after the CleanEvict timeout");
  if (v.orphans != 1) FAIL(b, "ORPHAN_COUNT is %u after the CleanEvict timeout, expected 1", v.orphans);

  if (!wait_event(b, from, Link::H2dRsp, x, iny::h2d_rsp::GO_WritePull_Drop, kLate + 200, "the late Drop"))
    return false;
  b.run(40);
  expect_orphans(b, 0, "after the late Drop");
  if (find_event(h, from, Link::D2hData, x)) FAIL(b, "data sent for a CleanEvict answered GO_WritePull_Drop");

  // the line is free again
  const size_t again = h.events.size();
  const size_t b_from = g_axi.size();
  push_op(b, 2, line_burst(rng, true, x, 1, 2, 3));
  const AxiSeen *flushed = wait_axi(b, b_from, true, 2, 2, 3000, "B of the second CLFlush");
  if (flushed && flushed->resp != iny::axi_resp::OKAY) FAIL(b, "second CLFlush answered SLVERR");
  if (!find_event(h, again, Link::D2hReq, x, iny::d2h_req::CLFlush)) FAIL(b, "second CLFlush sent no CLFlush");
  if (!settle(b, "the second CLFlush")) return false;
  v = read_log(b);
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

  const LogView v = read_log(b);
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
  if (find_event(h, from, Link::D2hReq, x)) FAIL(b, "line installed by the late GO-E was not cached");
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
  s.timeout_tick = kTick;
  if (!b.program(s)) return false;
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  HostFault f = awaited(Kind::Weak, FaultAction::Delay);
  f.delay = 8 * kTick + 3000;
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
  if (find_event(h, from, Link::D2hReq, y)) FAIL(b, "ordered write behind an orphaned weak write was issued");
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
  if (!find_event(h, again, Link::D2hReq, y)) FAIL(b, "ordered write after the late ExtCmp sent no request");
  if (!settle(b, "the ordered write")) return false;
  const LogView v = read_log(b);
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
  const LogView v = read_log(b);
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

// WHOLE-CACHE FLUSH UNDER TRAFFIC
// Dirty and clean lines are cached, then the flush runs while two ports keep issuing and the host snoops. Checked:
// no allocating request after the start, every DirtyEvict's data on the link before CacheFlushed, CacheFlushed
// exactly once, AXI held from CacheFlushed until its (delayed) GO-I and running again after it, and every dirty
// line in host memory.
bool body_flush_traffic(Bench &b, Rng &rng) {
  begin(b, "flush_traffic");
  set_tick(b, 0);
  HostModel &h = b.host;
  h.knobs.go_m = 0.3;
  h.knobs.go_s = 0.2;

  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> dirty;
  for (int i = 0; i < 48; ++i) {
    const uint64_t line = bank_line(13, i % 4, 20 + i / 4, 0);
    AxiBurst w = line_burst(rng, true, line, 1, static_cast<uint8_t>(i % 16), 0);
    dirty.push_back({line, std::vector<uint8_t>(w.beats[0].data, w.beats[0].data + kLineBytes)});
    b.engines[i % 2]->push(w);
  }
  for (int i = 0; i < 48; ++i) b.engines[2 + i % 2]->push(read_burst(bank_line(13, i % 4, 40 + i / 4, 1), i % 16));
  if (!settle(b, "the warm-up")) return false;

  // traffic on ports 2 and 3 over their own lines, snoops of recent lines
  for (int p = 2; p < kPorts; ++p) {
    b.engines[p]->refill = [p](AxiEngine &e, uint64_t) {
      if (e.queued() >= 2) return;
      Rng &r = e.rng();
      const uint64_t line = bank_line(14, static_cast<int>(r.below(4)), static_cast<int>(r.below(16)), p);
      const uint8_t id = static_cast<uint8_t>(r.below(kAxiIds));
      e.push(r.chance(0.5) ? read_burst(line, id) : line_burst(r, true, line, 1, id, static_cast<uint8_t>(r.below(3))));
    };
  }
  h.knobs.snoop_rate = 0.02;
  b.run(1500);

  HostFault hold;
  hold.action = FaultAction::Delay;
  hold.message = iny::h2d_rsp::GO;
  hold.cqid = static_cast<int>(iny::kCqidCacheFlushed);
  hold.delay = 400;
  h.add_fault(hold);
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  bool started = false;
  uint64_t start = 0;
  b.apb.write(INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK, [&](uint32_t, uint64_t c) {
    started = true;
    start = c;
  });
  b.run_until([&] { return started; }, 100, "the flush start");

  // a second start while BUSY is ignored
  b.run(200);
  const uint32_t busy = csr_read(b, INY_REG_FLUSH_STATUS);
  if (busy != INY_FLUSH_STATUS_BUSY_MASK) FAIL(b, "FLUSH_STATUS is 0x%x while the flush runs, expected BUSY only", busy);
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  uint32_t status = 0;
  b.run_until([&] {
    status = csr_read(b, INY_REG_FLUSH_STATUS);
    return (status & INY_FLUSH_STATUS_DONE_MASK) != 0;
  }, 100000, "the flush under traffic");
  if (b.fatal()) return false;
  const uint64_t done = b.cycle();
  for (int p = 2; p < kPorts; ++p) b.engines[p]->refill = nullptr;
  h.knobs.snoop_rate = 0.0;
  if (status != INY_FLUSH_STATUS_DONE_MASK) FAIL(b, "FLUSH_STATUS is 0x%x after the flush, expected DONE only", status);

  // the link record of the flush
  const LinkEvent *flushed = nullptr;
  int flushed_count = 0;
  uint64_t go_i = 0;
  std::map<uint32_t, uint64_t> evicts;  // CQID, request cycle
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && e.opcode == iny::d2h_req::CacheFlushed) {
      ++flushed_count;
      if (!flushed) flushed = &e;
    } else if (e.channel == Link::D2hReq && e.cycle > start + 32 && e.cycle <= done &&
               (e.opcode <= iny::d2h_req::RdOwnNoData || e.opcode >= iny::d2h_req::WrInv)) {
      FAIL(b, "D2H opcode %u for line 0x%llx at %llu while the flush ran", e.opcode,
           static_cast<unsigned long long>(e.line), static_cast<unsigned long long>(e.cycle));
    }
    if (e.channel == Link::H2dRsp && e.id == iny::kCqidCacheFlushed && e.opcode == iny::h2d_rsp::GO) go_i = e.cycle;
  }
  if (flushed_count != 1) FAIL(b, "%d CacheFlushed requests for one flush", flushed_count);
  if (flushed) {
    int dirty_evicts = 0;
    for (size_t i = from; i < h.events.size(); ++i) {
      const LinkEvent &e = h.events[i];
      if (e.cycle >= flushed->cycle) break;
      if (e.channel != Link::D2hReq || e.opcode != iny::d2h_req::DirtyEvict) continue;
      ++dirty_evicts;
      const LinkEvent *data = find_event(h, i, Link::D2hData, e.line, 0);
      if (!data || data->cycle > flushed->cycle)
        FAIL(b, "DirtyEvict of line 0x%llx had not sent its data when CacheFlushed went out",
             static_cast<unsigned long long>(e.line));
    }
    for (size_t i = axi_from; i < g_axi.size(); ++i)
      if (g_axi[i].cycle > flushed->cycle + 32 && go_i && g_axi[i].cycle <= go_i)
        FAIL(b, "AXI answer on port %d at %llu between CacheFlushed and its GO-I", g_axi[i].port,
             static_cast<unsigned long long>(g_axi[i].cycle));
    printf("%s: flush started at %llu, %d DirtyEvicts, CacheFlushed at %llu, GO-I at %llu, DONE read at %llu\n",
           g_test, static_cast<unsigned long long>(start), dirty_evicts, static_cast<unsigned long long>(flushed->cycle),
           static_cast<unsigned long long>(go_i), static_cast<unsigned long long>(done));
  }
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the traffic after the flush")) return false;
  b.run(2000);
  int later = 0;
  for (size_t i = from; i < h.events.size(); ++i)
    later += h.events[i].channel == Link::D2hReq && h.events[i].opcode == iny::d2h_req::CacheFlushed;
  if (later != 1) FAIL(b, "%d CacheFlushed requests after a START written while BUSY", later);
  status = csr_read(b, INY_REG_FLUSH_STATUS);
  if (status != INY_FLUSH_STATUS_DONE_MASK) FAIL(b, "FLUSH_STATUS is 0x%x after the flush, expected DONE only", status);
  bool resumed = false;
  for (size_t i = axi_from; i < g_axi.size(); ++i) resumed = resumed || (go_i && g_axi[i].cycle > go_i);
  if (!resumed) FAIL(b, "no AXI answer after the GO-I of CacheFlushed");

  for (const auto &entry : dirty) {
    uint8_t host_copy[kLineBytes];
    h.line(entry.first, host_copy);
    if (memcmp(host_copy, entry.second.data(), kLineBytes))
      FAIL(b, "dirty line 0x%llx did not reach host memory by the flush", static_cast<unsigned long long>(entry.first));
  }
  return wrap_up(b);
}

// CLFLUSH IN EVERY STATE
// CLFlush of lines held in M, E, S and I, of a line with a fill pending and of a line with a DirtyEvict pending.
// M leaves as DirtyEvict ahead of the CLFlush, clean lines leave silently, and the CLFlush waits for a pending
// tracker before it is sent. Every B is OKAY and a later read misses.
namespace {

bool clflush_one(Bench &b, Rng &rng, const char *state, uint64_t x, bool pending_fill, bool pending_evict) {
  HostModel &h = b.host;
  uint8_t written[kLineBytes] = {};
  const bool dirty = !strcmp(state, "M");
  h.knobs.go_m = 0.0;
  h.knobs.go_s = !strcmp(state, "S") ? 1.0 : 0.0;
  if (dirty) {
    AxiBurst w = line_burst(rng, true, x, 1, 0, 0);
    memcpy(written, w.beats[0].data, kLineBytes);
    push_op(b, 0, w);
  } else if (strcmp(state, "I")) {
    push_op(b, 0, read_burst(x, 0));
  }
  if (!settle(b, "the set-up of the line")) return false;

  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  if (pending_fill || pending_evict) h.knobs.hold_answers = true;
  if (pending_fill) {
    push_op(b, 0, read_burst(x, 0));
    if (!wait_event(b, from, Link::D2hReq, x, -1, 2000, "the read request")) return false;
  }
  if (pending_evict) {
    push_op(b, 0, line_burst(rng, true, x, 1, 0, 3));
    if (!wait_event(b, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict, 2000, "the DirtyEvict")) return false;
  }
  push_op(b, 1, line_burst(rng, true, x, 1, 1, 3));
  b.run(200);
  if ((pending_fill || pending_evict) && find_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush))
    FAIL(b, "%s: CLFlush sent while the line's tracker was waiting for the host", state);
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!wait_axi(b, axi_from, true, 1, 1, 5000, "B of the CLFlush")) return false;
  if (!settle(b, "the CLFlush")) return false;

  const AxiSeen *answer = find_axi(axi_from, true, 1, 1);
  if (answer->resp != iny::axi_resp::OKAY) FAIL(b, "%s: CLFlush answered SLVERR", state);
  const int flushes = count_events(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
  const int evicts = count_events(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
  if (flushes != (pending_evict ? 2 : 1)) FAIL(b, "%s: %d CLFlush requests", state, flushes);
  if (evicts != (dirty ? 1 : 0)) FAIL(b, "%s: %d DirtyEvict requests", state, evicts);
  if (count_events(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvict) ||
      count_events(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvictNoData))
    FAIL(b, "%s: clean evict with the silent clean victim policy", state);
  if (dirty) {
    const LinkEvent *evict = find_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
    const LinkEvent *flush = find_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
    if (evict && flush && flush->cycle < evict->cycle) FAIL(b, "%s: CLFlush ahead of the DirtyEvict", state);
    uint8_t host_copy[kLineBytes];
    h.line(x, host_copy);
    if (memcmp(host_copy, written, kLineBytes)) FAIL(b, "%s: host line is not the written data", state);
  }
  if (pending_fill) {
    const LinkEvent *flush = find_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
    const LinkEvent *fill = find_event(h, from, Link::H2dData, x);
    if (flush && fill && flush->cycle < fill->cycle) FAIL(b, "%s: CLFlush sent before the fill completed", state);
  }

  // flushed from the cache
  const size_t again = h.events.size();
  push_op(b, 2, read_burst(x, 2));
  if (!settle(b, "the read after the CLFlush")) return false;
  if (!find_event(h, again, Link::D2hReq, x)) FAIL(b, "%s: read after the CLFlush hit", state);
  printf("%s: CLFlush of a line in %s%s%s: %d DirtyEvict, %d CLFlush, B %s\n", g_test, state,
         pending_fill ? " with a fill pending" : "", pending_evict ? " with a DirtyEvict pending" : "", evicts, flushes,
         answer->resp ? "SLVERR" : "OKAY");
  return !b.fatal();
}

}  // namespace

bool body_clflush_states(Bench &b, Rng &rng) {
  begin(b, "clflush_states");
  set_tick(b, 0);
  if (!clflush_one(b, rng, "M", bank_line(15, 0, 21, 0), false, false)) return false;
  if (!clflush_one(b, rng, "E", bank_line(15, 1, 22, 0), false, false)) return false;
  if (!clflush_one(b, rng, "S", bank_line(15, 2, 23, 0), false, false)) return false;
  if (!clflush_one(b, rng, "I", bank_line(15, 3, 24, 0), false, false)) return false;
  if (!clflush_one(b, rng, "I", bank_line(15, 0, 25, 0), true, false)) return false;
  if (!clflush_one(b, rng, "M", bank_line(15, 1, 26, 0), false, true)) return false;
  const LogView v = read_log(b);
  expect_counts(b, v, {}, "at the end");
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
  if (missed) *missed = find_event(b.host, from, Link::D2hReq, line) != nullptr;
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
  const LogView v = read_log(b);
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
    return find_event(h, from, Link::H2dRsp, x, iny::h2d_rsp::GO) && find_event(h, from, Link::H2dData, x);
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
  const LogView v = read_log(b);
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
  for (int tag = 1; tag <= 48 && !find_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict); ++tag) {
    read_once(b, set_mate(x, tag), 2, static_cast<uint8_t>(tag % 16), nullptr);
    ++mates;
  }
  if (!settle(b, "the victim")) return false;
  const LinkEvent *evict = find_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
  if (!evict) {
    FAIL(b, "line never chosen as a victim after %d reads of its set", mates);
    return false;
  }
  const LinkEvent *data = find_event(h, from, Link::D2hData, x, 0);
  if (!data)
    FAIL(b, "no pull data for the DirtyEvict");
  else if (!data->poison)
    FAIL(b, "DirtyEvict data of a line with a double-bit error has poison 0");
  printf("%s: victim after %d reads of the set, pull data poison %d\n", g_test, mates, data ? data->poison : -1);
  const LogView v = read_log(b);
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
  const LinkEvent *answer = find_event(h, from, Link::D2hRsp, x);
  const LinkEvent *data = find_event(h, from, Link::D2hData, x, 1);
  if (!answer || answer->opcode != iny::d2h_rsp::RspIFwdM) FAIL(b, "SnpInv of an M line did not answer RspIFwdM");
  if (!data)
    FAIL(b, "no snoop data");
  else if (!data->poison)
    FAIL(b, "snoop data of a line with a double-bit error has poison 0");
  const LogView v = read_log(b);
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
  const LinkEvent *req = find_event(h, from, Link::D2hReq, x);
  LogView v = read_log(b);
  expect_counts(b, v, {{INY_ERR_POISON_RECEIVED, 1}}, "after the fill");
  expect_first(b, v, INY_ERR_POISON_RECEIVED, req ? req->id : 0, false, x, "after the fill");

  answer = read_once(b, x, 1, 1, &missed);
  if (!answer) return false;
  if (missed) FAIL(b, "read of the poisoned line sent a request");
  if (answer->resp != iny::axi_resp::SLVERR) FAIL(b, "hit on a poisoned line returned OKAY");

  const size_t snoop_from = h.events.size();
  if (!h.snoop(x, iny::h2d_req::SnpInv)) FAIL(b, "host refused the snoop");
  if (!settle(b, "the snoop")) return false;
  const LinkEvent *data = find_event(h, snoop_from, Link::D2hData, x, 1);
  if (!data)
    FAIL(b, "SnpInv of a poisoned M line sent no data");
  else if (!data->poison)
    FAIL(b, "snoop data of a line installed poisoned has poison 0");
  v = read_log(b);
  expect_counts(b, v, {{INY_ERR_POISON_RECEIVED, 1}}, "after the hit and the snoop");
  return wrap_up(b);
}

// REGISTERS
namespace {

struct Reg {
  uint32_t addr;
  const char *name;
  uint32_t reset;
  uint32_t rw;  // bits written and read back
};

// Reset values read straight after rst_n rises. STATUS reads RECOVERY during the sweep and the registered pin.
const Reg kRegs[] = {
    {INY_REG_CTRL, "CTRL", INY_CTRL_RESET, 0xF},
    {INY_REG_SNOOP_DATA_BOUND, "SNOOP_DATA_BOUND", INY_SNOOP_DATA_BOUND_RESET, INY_SNOOP_DATA_BOUND_MASK},
    {INY_REG_TIMEOUT_TICK, "TIMEOUT_TICK", INY_TIMEOUT_TICK_RESET, INY_TIMEOUT_TICK_MASK},
    {INY_REG_WEAK_WRITE_CAP, "WEAK_WRITE_CAP", INY_WEAK_WRITE_CAP_RESET, INY_WEAK_WRITE_CAP_MASK},
    {INY_REG_ORDERED_ID0, "ORDERED_ID0", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID1, "ORDERED_ID1", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID2, "ORDERED_ID2", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID3, "ORDERED_ID3", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_FLUSH_CTRL, "FLUSH_CTRL", 0, 0},
    {INY_REG_FLUSH_STATUS, "FLUSH_STATUS", 0, 0},
    {INY_REG_PERF_CTRL, "PERF_CTRL", 0, 0},
    {INY_REG_ORPHAN_COUNT, "ORPHAN_COUNT", 0, 0},
    {INY_REG_ERR_FIRST_CLASS, "ERR_FIRST_CLASS", 0, 0},
    {INY_REG_ERR_FIRST_ADDR_LO, "ERR_FIRST_ADDR_LO", 0, 0},
    {INY_REG_ERR_FIRST_ADDR_HI, "ERR_FIRST_ADDR_HI", 0, 0},
    {INY_REG_IRQ_STATUS, "IRQ_STATUS", 0, 0},
    {INY_REG_IRQ_ENABLE, "IRQ_ENABLE", 0, INY_IRQ_MASK},
    {INY_REG_ECC_INJECT_CTRL, "ECC_INJECT_CTRL", 0, INY_ECC_INJECT_TWO_BITS_MASK | INY_ECC_INJECT_MATCH_LOC_MASK},
    {INY_REG_ECC_INJECT_BITS, "ECC_INJECT_BITS", 0, INY_ECC_INJECT_BIT_A_MASK | INY_ECC_INJECT_BIT_B_MASK},
    {INY_REG_ECC_INJECT_LOC, "ECC_INJECT_LOC", 0,
     0x3Fu | INY_ECC_INJECT_WAY_MASK | INY_ECC_INJECT_BANK_MASK},
    {INY_REG_PERF_LOOKUPS, "PERF_LOOKUPS", 0, 0},
    {INY_REG_PERF_HITS, "PERF_HITS", 0, 0},
    {INY_REG_PERF_MISSES, "PERF_MISSES", 0, 0},
    {INY_REG_PERF_SNOOPS, "PERF_SNOOPS", 0, 0},
    {INY_REG_PERF_EVICTIONS, "PERF_EVICTIONS", 0, 0},
    {INY_REG_PERF_PULLS, "PERF_PULLS", 0, 0},
};

bool mapped(uint32_t addr) {
  if (addr == INY_REG_STATUS) return true;
  if (addr >= INY_REG_ERR_COUNT(0) && addr <= INY_REG_ERR_COUNT(INY_ERR_CLASSES - 1)) return true;
  for (const Reg &r : kRegs)
    if (r.addr == addr) return true;
  return false;
}

// Every mapped register except the counters that traffic moves.
std::map<uint32_t, uint32_t> dump(Bench &b) {
  std::map<uint32_t, uint32_t> values;
  for (const Reg &r : kRegs) values[r.addr] = csr_read(b, r.addr);
  for (int n = 0; n < INY_ERR_CLASSES; ++n) values[INY_REG_ERR_COUNT(n)] = csr_read(b, INY_REG_ERR_COUNT(n));
  return values;
}

void expect_reg(Bench &b, uint32_t addr, uint32_t want, const char *what) {
  const uint32_t got = csr_read(b, addr);
  if (got != want) FAIL(b, "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

// Two illegal H2D Rsp messages (CQID 400, free of any tracker) set class ILLEGAL_MESSAGE.
void make_illegal(Bench &b) {
  b.host.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0);
  b.run(40);
}

}  // namespace

bool body_apb_registers(Bench &b, Rng &) {
  begin(b, "apb_registers");
  HostModel &h = b.host;

  // reset values
  b.set_reset(true);
  b.run(6);
  b.set_reset(false);
  for (const Reg &r : kRegs) expect_reg(b, r.addr, r.reset, r.name);
  for (int n = 0; n < INY_ERR_CLASSES; ++n) expect_reg(b, INY_REG_ERR_COUNT(n), 0, "ERR_COUNT reset");
  expect_reg(b, INY_REG_STATUS, INY_STATUS_RECOVERY_MASK | INY_STATUS_LINK_UP_MASK, "STATUS during the sweep");

  // every access takes the two cycles of a zero-wait-state transfer
  {
    uint64_t issued = b.cycle(), done_at = 0;
    b.apb.read(INY_REG_CTRL, [&](uint32_t, uint64_t c) { done_at = c; });
    b.run_until([&] { return done_at != 0; }, 20, "an APB read");
    if (done_at - issued > 2) FAIL(b, "APB read took %llu cycles", static_cast<unsigned long long>(done_at - issued));
  }

  CsrSettings s = b.csr;
  s.timeout_tick = 0;
  if (!b.program(s) || !b.wait_recovery_done() || !b.retrain_link(4)) return false;
  clear_log(b);
  expect_reg(b, INY_REG_STATUS, INY_STATUS_LINK_ACTIVE_MASK | INY_STATUS_LINK_UP_MASK, "STATUS with the link active");

  // RW: all ones, zero and a pattern, reserved bits read 0
  const std::map<uint32_t, uint32_t> programmed = dump(b);
  for (const Reg &r : kRegs) {
    if (!r.rw) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      uint32_t data = pattern;
      if (r.addr == INY_REG_ECC_INJECT_CTRL) data &= ~INY_ECC_INJECT_ARM_MASK;
      if (r.addr == INY_REG_ECC_INJECT_LOC) data &= ~0xC0u;
      csr_write(b, r.addr, data);
      expect_reg(b, r.addr, data & r.rw, r.name);
    }
    csr_write(b, r.addr, programmed.at(r.addr));
  }
  if (!b.program(s)) return false;

  // strobes on an RW register, and address bits [1:0]
  csr_write(b, INY_REG_TIMEOUT_TICK, 0x00123456);
  csr_write(b, INY_REG_TIMEOUT_TICK, 0xFFFFFFFF, 0x2);
  expect_reg(b, INY_REG_TIMEOUT_TICK, 0x0012FF56, "TIMEOUT_TICK after a write with strobe 0x2");
  csr_write(b, INY_REG_TIMEOUT_TICK, 0xFFFFFFFF, 0x0);
  expect_reg(b, INY_REG_TIMEOUT_TICK, 0x0012FF56, "TIMEOUT_TICK after a write with no strobe");
  csr_write(b, INY_REG_TIMEOUT_TICK, 0);
  csr_write(b, INY_REG_WEAK_WRITE_CAP + 2, 17);
  expect_reg(b, INY_REG_WEAK_WRITE_CAP, 17, "WEAK_WRITE_CAP written at offset +2");
  for (uint32_t low = 1; low < 4; ++low)
    expect_reg(b, INY_REG_WEAK_WRITE_CAP + low, 17, "WEAK_WRITE_CAP read at an unaligned offset");
  csr_write(b, INY_REG_WEAK_WRITE_CAP, static_cast<uint32_t>(s.weak_write_cap));

  // RO registers ignore writes
  make_illegal(b);
  const std::map<uint32_t, uint32_t> before = dump(b);
  for (uint32_t addr : {INY_REG_FLUSH_STATUS, INY_REG_STATUS, INY_REG_ORPHAN_COUNT, INY_REG_ERR_FIRST_ADDR_LO,
                        INY_REG_ERR_FIRST_ADDR_HI, INY_REG_PERF_LOOKUPS, INY_REG_PERF_HITS, INY_REG_PERF_MISSES,
                        INY_REG_PERF_SNOOPS, INY_REG_PERF_EVICTIONS, INY_REG_PERF_PULLS})
    csr_write(b, addr, 0xFFFFFFFF);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, 0x7FFFFFFF);
  const std::map<uint32_t, uint32_t> after = dump(b);
  for (const auto &entry : before)
    if (after.at(entry.first) != entry.second)
      FAIL(b, "0x%03x changed from 0x%08x to 0x%08x on writes to read-only registers", entry.first, entry.second,
           after.at(entry.first));

  // unmapped addresses read 0 and ignore writes
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped(addr)) continue;
    if (addr > 0x100 && addr % 0x40) continue;
    csr_write(b, addr, 0xFFFFFFFF);
    expect_reg(b, addr, 0, "unmapped address");
  }
  const std::map<uint32_t, uint32_t> unmapped = dump(b);
  for (const auto &entry : before)
    if (unmapped.at(entry.first) != entry.second)
      FAIL(b, "0x%03x changed from 0x%08x to 0x%08x on writes to unmapped addresses", entry.first, entry.second,
           unmapped.at(entry.first));

  // the illegal message: class 6, CQID 400, address 0
  LogView v = read_log(b);
  expect_counts(b, v, {{INY_ERR_ILLEGAL_MESSAGE, 1}}, "after the illegal message");
  expect_first(b, v, INY_ERR_ILLEGAL_MESSAGE, 400, false, 0, "after the illegal message");

  // W1C: IRQ_STATUS bit by bit under strobes, ERR_FIRST_CLASS.VALID
  csr_write(b, INY_REG_IRQ_STATUS, 0xFFFFFFFF, 0x2);
  expect_reg(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE, "IRQ_STATUS after a W1C with strobe 0x2");
  csr_write(b, INY_REG_IRQ_STATUS, ~(1u << INY_ERR_ILLEGAL_MESSAGE));
  expect_reg(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE, "IRQ_STATUS after a W1C of other bits");
  csr_write(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE);
  expect_reg(b, INY_REG_IRQ_STATUS, 0, "IRQ_STATUS after its W1C");
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK, 0x7);
  if (!(csr_read(b, INY_REG_ERR_FIRST_CLASS) & INY_ERR_FIRST_VALID_MASK))
    FAIL(b, "ERR_FIRST_CLASS.VALID cleared by a write whose byte 3 strobe was 0");
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK, 0x8);
  expect_reg(b, INY_REG_ERR_FIRST_CLASS, 0, "ERR_FIRST_CLASS after clearing VALID");
  expect_reg(b, INY_REG_ERR_FIRST_ADDR_LO, 0, "ERR_FIRST_ADDR_LO after clearing VALID");
  expect_reg(b, INY_REG_ERR_FIRST_ADDR_HI, 0, "ERR_FIRST_ADDR_HI after clearing VALID");

  // re-armed: the next error loads the record, while VALID stays, later ones do not
  h.send_raw_rsp(iny::h2d_rsp::ExtCmp, 500, iny::go_state::I, 0);
  b.run(40);
  make_illegal(b);
  v = read_log(b);
  expect_first(b, v, INY_ERR_ILLEGAL_MESSAGE, 500, false, 0, "after re-arming");

  // WC: a write with no strobe keeps the count, any strobe clears it
  const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE));
  if (count != 3) FAIL(b, "ERR_COUNT6 is %u after three illegal messages", count);
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, 0x0);
  expect_reg(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), count, "ERR_COUNT6 after a write with no strobe");
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, 0x4);
  expect_reg(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, "ERR_COUNT6 after a write with strobe 0x4");

  // W1S: PERF_CTRL.CLEAR and FLUSH_CTRL.START read 0 and act
  for (int i = 0; i < 4; ++i) push_op(b, i, read_burst(bank_line(17, i, 35, 0), 0));
  if (!settle(b, "the reads for the counters")) return false;
  if (!csr_read(b, INY_REG_PERF_LOOKUPS)) FAIL(b, "PERF_LOOKUPS is 0 after four reads");
  csr_write(b, INY_REG_PERF_CTRL, 0);
  if (!csr_read(b, INY_REG_PERF_LOOKUPS)) FAIL(b, "writing 0 to PERF_CTRL cleared the counters");
  csr_write(b, INY_REG_PERF_CTRL, INY_PERF_CTRL_CLEAR_MASK);
  expect_reg(b, INY_REG_PERF_CTRL, 0, "PERF_CTRL");
  for (uint32_t addr = INY_REG_PERF_LOOKUPS; addr <= INY_REG_PERF_PULLS; addr += 4)
    expect_reg(b, addr, 0, "PERF counter after PERF_CTRL.CLEAR");
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  expect_reg(b, INY_REG_FLUSH_CTRL, 0, "FLUSH_CTRL");
  b.run_until([&] { return csr_read(b, INY_REG_FLUSH_STATUS) & INY_FLUSH_STATUS_DONE_MASK; }, 20000, "the flush");
  expect_reg(b, INY_REG_FLUSH_STATUS, INY_FLUSH_STATUS_DONE_MASK, "FLUSH_STATUS after a flush");

  // ECC_INJECT_CTRL.ARM: W1S, writing 0 keeps it, a line write consumes it (bit 600 flips nothing)
  csr_write(b, INY_REG_ECC_INJECT_BITS, 600);
  csr_write(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK);
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK, "ECC_INJECT_CTRL armed");
  csr_write(b, INY_REG_ECC_INJECT_CTRL, 0);
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK, "ECC_INJECT_CTRL after writing 0");
  push_op(b, 0, read_burst(bank_line(17, 0, 36, 0), 0));
  if (!settle(b, "the read that consumes the injection")) return false;
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, 0, "ECC_INJECT_CTRL after a line write");
  csr_write(b, INY_REG_ECC_INJECT_BITS, 0);

  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  v = read_log(b);
  expect_counts(b, v, {}, "at the end");
  return wrap_up(b);
}

// INTERRUPT: EVENT WINS OVER W1C
// The delay from an illegal H2D Rsp to irq is measured first. Then the message is placed so that its event falls
// one cycle before, on, or one cycle after the edge where a W1C of the same bit takes effect. On the edge itself
// the bit must stay set and irq must not drop.
bool body_irq_event_wins(Bench &b, Rng &) {
  begin(b, "irq_event_wins");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint32_t bit = 1u << INY_ERR_ILLEGAL_MESSAGE;
  csr_write(b, INY_REG_IRQ_ENABLE, bit);

  // calibration: transfer edge to the first cycle irq is high
  size_t from = h.events.size();
  h.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0);
  uint64_t rise = 0;
  b.run_until([&] {
    if (b.dut.top().irq) rise = b.cycle();
    return rise != 0;
  }, 200, "irq after an illegal message");
  if (!rise) return false;
  const LinkEvent *sent = nullptr;
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dRsp && h.events[i].id == 400) sent = &h.events[i];
  if (!sent) return false;
  // irq is registered from IRQ_STATUS: the bit sets on the edge before irq, which is seen one cycle later
  const int64_t latency = static_cast<int64_t>(rise) - 2 - static_cast<int64_t>(sent->cycle);
  printf("%s: illegal message to IRQ_STATUS in %lld cycles\n", g_test, static_cast<long long>(latency));

  std::map<int, bool> covered;
  for (int attempt = 0; attempt < 20 && covered.size() < 3; ++attempt) {
    // a message queued now transfers on the next edge but one, a W1C queued now takes effect one edge later
    const int want = attempt % 5 - 2;
    const int64_t message_after = 1 + want - latency;
    from = h.events.size();
    uint64_t w1c_edge = 0;
    auto w1c = [&] { b.apb.write(INY_REG_IRQ_STATUS, bit, [&](uint32_t, uint64_t c) { w1c_edge = c; }); };
    auto send = [&] { h.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0); };
    if (message_after >= 0) {
      w1c();
      b.run(static_cast<uint64_t>(message_after));
      send();
    } else {
      send();
      b.run(static_cast<uint64_t>(-message_after));
      w1c();
    }
    bool dropped = false;
    for (int i = 0; i < 60; ++i) {
      b.step();
      if (!b.dut.top().irq) dropped = true;
    }
    sent = nullptr;
    for (size_t i = from; i < h.events.size(); ++i)
      if (h.events[i].channel == Link::H2dRsp && h.events[i].id == 400) sent = &h.events[i];
    if (!sent || !w1c_edge) continue;
    const int64_t offset = static_cast<int64_t>(sent->cycle + latency) - static_cast<int64_t>(w1c_edge);
    const bool set = csr_read(b, INY_REG_IRQ_STATUS) & bit;
    if (offset < -1 || offset > 1) {
      if (!set) csr_write(b, INY_REG_IRQ_STATUS, 0);
      if (!set) make_illegal(b);
      continue;
    }
    covered[static_cast<int>(offset)] = true;
    printf("%s: event %+lld cycles from the W1C edge: IRQ_STATUS bit %d, irq %s\n", g_test,
           static_cast<long long>(offset), set, dropped ? "dropped" : "stayed high");
    if (offset >= 0 && !set) FAIL(b, "event %+lld cycles from a W1C of its bit was lost", static_cast<long long>(offset));
    if (offset == 0 && dropped) FAIL(b, "irq dropped when the event and the W1C fell on one edge");
    if (offset < 0 && set) FAIL(b, "W1C one cycle after the event left the bit set");
    if (!set) make_illegal(b);
  }
  if (!covered.count(0)) FAIL(b, "could not place the event on the W1C edge (covered %zu offsets)", covered.size());

  const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE));
  printf("%s: %u illegal messages counted\n", g_test, count);
  return wrap_up(b);
}

// DIRTY LINES LOST BY RECOVERY
// Five lines in M and one line whose DirtyEvict waits for its pull when link_up falls. The abort loses the evict
// data and the sweep loses the five M lines: DIRTY_LOST counts six, the first record is the evict's line, and
// reads after recovery return the host's old data.
bool body_dirty_lost_sweep(Bench &b, Rng &rng) {
  begin(b, "dirty_lost_sweep");
  set_tick(b, 0);
  HostModel &h = b.host;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 5; ++i) {
    const uint64_t line = bank_line(18, i % 4, 40 + i, 0);
    lines.push_back(line);
    push_op(b, i % 4, line_burst(rng, true, line, 1, static_cast<uint8_t>(i), 0));
  }
  const uint64_t z = bank_line(18, 1, 50, 0);
  push_op(b, 0, line_burst(rng, true, z, 1, 7, 0));
  if (!settle(b, "the ownership writes")) return false;
  std::vector<std::vector<uint8_t>> before;
  for (uint64_t line : lines) {
    uint8_t data[kLineBytes];
    h.line(line, data);
    before.emplace_back(data, data + kLineBytes);
  }

  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  push_op(b, 1, line_burst(rng, true, z, 1, 8, 3));
  if (!wait_event(b, from, Link::D2hReq, z, iny::d2h_req::DirtyEvict, 2000, "the DirtyEvict")) return false;
  b.run(20);
  b.set_link(false);
  h.knobs.hold_answers = false;
  if (!wait_axi(b, axi_from, true, 1, 8, 3000, "B of the CLFlush aborted by recovery")) return false;
  if (find_axi(axi_from, true, 1, 8)->resp != iny::axi_resp::SLVERR) FAIL(b, "CLFlush aborted by recovery answered OKAY");
  b.run(8);
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the block's H2D credits")) return false;
  if (!b.wait_recovery_done()) return false;

  const LogView v = read_log(b);
  expect_counts(b, v, {{INY_ERR_DIRTY_LOST, 6}}, "after recovery");
  expect_first(b, v, INY_ERR_DIRTY_LOST, 0, false, z, "after recovery");
  expect_irq(b, INY_ERR_DIRTY_LOST, "after recovery");

  for (size_t i = 0; i < lines.size(); ++i) {
    const size_t read_from = g_axi.size();
    push_op(b, 2, read_burst(lines[i], static_cast<uint8_t>(i)));
    const AxiSeen *answer = wait_axi(b, read_from, false, 2, static_cast<uint32_t>(i), 3000, "answer to a read after recovery");
    if (!answer) return false;
    if (answer->resp != iny::axi_resp::OKAY || memcmp(answer->data, before[i].data(), kLineBytes))
      FAIL(b, "read of lost line 0x%llx after recovery is not the host's old data with OKAY",
           static_cast<unsigned long long>(lines[i]));
  }
  if (!settle(b, "the reads after recovery")) return false;
  return wrap_up(b);
}

// SEVERAL ORPHANS
// Two reads and a full ownership write time out together. ORPHAN_COUNT reads 3 and drops by one at each late GO.
// The late GO-E of the RdOwnNoData still installs the written line, which a SnpInv then forwards.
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
  LogView v = read_log(b);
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
  const LinkEvent *data = find_event(h, snoop_from, Link::D2hData, lines[1], 1);
  if (!data || memcmp(data->data, written, kLineBytes))
    FAIL(b, "SnpInv after the late GO-E of a timed-out RdOwnNoData did not forward the written line");
  return wrap_up(b);
}
