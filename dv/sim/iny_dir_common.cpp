#include "iny_dir_common.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

using iny::ErrorLogModel;
using iny::LogRegisters;

bool csr_write(Bench &b, uint32_t addr, uint32_t data, uint8_t strb) {
  b.apb.write(addr, data, nullptr, strb);
  return b.run_until([&] { return b.apb.idle(); }, 100, "an APB write");
}

uint32_t csr_read(Bench &b, uint32_t addr) {
  bool ok = true;
  return b.read_csr(addr, &ok);
}

void set_tick(Bench &b, uint32_t tick) {
  b.csr.timeout_tick = tick;
  csr_write(b, INY_REG_TIMEOUT_TICK, tick);
  b.scoreboard.set_timeout_tick(tick, b.cycle());
}

LogRegisters read_log(Bench &b) {
  LogRegisters r{};
  for (int n = 0; n < iny::kErrClasses; ++n) r.count[n] = csr_read(b, INY_REG_ERR_COUNT(n));
  r.first_class = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  r.addr_lo = csr_read(b, INY_REG_ERR_FIRST_ADDR_LO);
  r.addr_hi = csr_read(b, INY_REG_ERR_FIRST_ADDR_HI);
  r.irq_status = csr_read(b, INY_REG_IRQ_STATUS);
  r.orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  return r;
}

void print_log(const char *test, const char *name, const LogRegisters &r) {
  printf("%s: %s counts", test, name);
  for (int n = 0; n < iny::kErrClasses; ++n) printf(" %u", r.count[n]);
  printf(", first 0x%08x address 0x%05x_%08x, IRQ_STATUS 0x%03x, ORPHAN_COUNT %u\n", r.first_class, r.addr_hi,
         r.addr_lo, r.irq_status, r.orphans);
}

bool expect_log(Bench &b, const char *test, const ErrorLogModel &model, const char *when) {
  const LogRegisters want = model.registers();
  const LogRegisters seen = read_log(b);
  int cls = -1;
  const char *field = ErrorLogModel::differs(want, seen, &cls);
  if (!field) return true;
  if (cls >= 0)
    errors().fail(b.cycle(), test, "%s: %s%d is %u, the model expects %u", when, field, cls, seen.count[cls],
                  want.count[cls]);
  else
    errors().fail(b.cycle(), test, "%s: %s differs from the model", when, field);
  print_log(test, "expected", want);
  print_log(test, "seen", seen);
  return false;
}

void clear_log(Bench &b, ErrorLogModel &model) {
  for (int n = 0; n < iny::kErrClasses; ++n) csr_write(b, INY_REG_ERR_COUNT(n), 0);
  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  model.clear_counts();
  model.clear_status(INY_IRQ_MASK);
  model.clear_first();
}

namespace directed {

const char *g_test = "directed";

// HOST SETUP
void setup_host(Bench &b, const HostSetup &setup) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = setup.lat_ns;
  k.go_i = 0.0;
  k.go_s = 0.0;
  if (setup.go_m) k.go_m = *setup.go_m;
  k.data_jitter = setup.data_jitter;
  if (setup.clean_drop) k.clean_drop = *setup.clean_drop;
  if (setup.exact_writes) {
    k.extcmp_first = 0.0;
    k.wrinv_split = 0.0;
  }
  if (setup.req_ready) k.req_ready = *setup.req_ready;
  if (setup.req_depth) k.req_depth = *setup.req_depth;
  if (setup.rsp_depth) k.rsp_depth = *setup.rsp_depth;
  if (setup.rsp_two_lanes) k.rsp_two_lanes = *setup.rsp_two_lanes;
  if (setup.go_delay) k.go_delay = *setup.go_delay;
  if (setup.data_delay) k.data_delay = *setup.data_delay;
  if (setup.answer_behind_snoop) k.answer_behind_snoop = true;
  b.host.record = true;
}

namespace {

HostSetup plain_host() { return HostSetup(); }

HostSetup drop_host() {
  HostSetup s;
  s.clean_drop = 0.5;
  return s;
}

HostSetup clean_host() {
  HostSetup s;
  s.go_m = 0.0;
  s.clean_drop = 0.0;
  return s;
}

HostSetup exact_host() {
  HostSetup s = clean_host();
  s.exact_writes = true;
  return s;
}

HostSetup ready_host() {
  HostSetup s;
  s.go_m = 0.0;
  s.req_ready = 1.0;
  return s;
}

HostSetup rsp_credit_host() {
  HostSetup s;
  s.rsp_depth = 4;
  return s;
}

HostSetup window_host() {
  HostSetup s;
  s.lat_ns = 30.0;
  s.go_m = 0.0;
  s.data_jitter = 2;
  s.req_depth = 4;
  s.rsp_two_lanes = 1.0;
  s.go_delay = 0;
  s.data_delay = 2;
  s.answer_behind_snoop = true;
  return s;
}

}  // namespace

const HostSetup kPlainHost = plain_host();
const HostSetup kDropHost = drop_host();
const HostSetup kCleanHost = clean_host();
const HostSetup kExactHost = exact_host();
const HostSetup kReadyHost = ready_host();
const HostSetup kRspCreditHost = rsp_credit_host();
const HostSetup kWindowHost = window_host();

// FRAME STEPS
namespace {

Steps quiet_end() { return Steps(); }

Steps tick_end() {
  Steps s;
  s.tick = TickAtEnd::Clear;
  s.clear_host_stats = true;
  return s;
}

Steps record_end() {
  Steps s = tick_end();
  s.record = true;
  s.reset_engines = true;
  return s;
}

Steps log_end() {
  Steps s;
  s.check_log = true;
  s.tick = TickAtEnd::IfSet;
  return s;
}

Steps settings_end() {
  Steps s = log_end();
  s.restore_settings = true;
  return s;
}

Steps held_start() {
  Steps s;
  s.hold_answers = true;
  s.release = false;
  s.drain = false;
  s.tick = TickAtEnd::Clear;
  return s;
}

}  // namespace

const Steps kQuietEnd = quiet_end();
const Steps kTickEnd = tick_end();
const Steps kRecordEnd = record_end();
const Steps kLogEnd = log_end();
const Steps kSettingsEnd = settings_end();
const Steps kHeldStart = held_start();

// SETTINGS
void set_weak_cap(Bench &b, int cap) {
  b.csr.weak_write_cap = cap;
  csr_write(b, INY_REG_WEAK_WRITE_CAP, static_cast<uint32_t>(cap));
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
}

void set_ordered(Bench &b, int port, uint16_t mask) {
  b.csr.ordered_mask[port] = mask;
  csr_write(b, INY_REG_ORDERED_ID(port), mask);
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
}

// Two illegal H2D Rsp messages (CQID 400, free of any tracker) set class ILLEGAL_MESSAGE.
void make_illegal(Bench &b) {
  b.host.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0);
  b.run(40);
}

// AXI OPERATIONS
void OpProbe::attach(Bench &b) {
  ops.clear();
  read_beats = 0;
  for (auto &kind : open_)
    for (auto &port : kind)
      for (auto &id : port) id.clear();
  for (auto &engine : b.engines) {
    const int port = engine->port();
    engine->on_ar = [this, port](const AxiBurst &burst, uint64_t c) { take(false, port, burst, c); };
    engine->on_aw = [this, port](const AxiBurst &burst, uint64_t c) { take(true, port, burst, c); };
    engine->on_r = [this](const AxiR &r) { answer(false, r.port, r.id, r.resp, r.cycle, r.data, r.last); };
    engine->on_b = [this](const AxiB &x) { answer(true, x.port, x.id, x.resp, x.cycle, nullptr, true); };
  }
}

void OpProbe::detach(Bench &b) {
  for (auto &engine : b.engines) {
    engine->on_ar = nullptr;
    engine->on_aw = nullptr;
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
}

const Op *OpProbe::find(bool write, uint64_t line, size_t from) const {
  for (size_t i = from; i < ops.size(); ++i)
    if (ops[i].write == write && ops[i].line == line) return &ops[i];
  return nullptr;
}

const Op *OpProbe::find_last(bool write, uint64_t line, size_t from) const {
  const Op *found = nullptr;
  for (size_t i = from; i < ops.size(); ++i)
    if (ops[i].write == write && ops[i].line == line) found = &ops[i];
  return found;
}

size_t OpProbe::answered(size_t from) const {
  size_t n = 0;
  for (size_t i = from; i < ops.size(); ++i) n += ops[i].answered;
  return n;
}

size_t OpProbe::failed(size_t from) const {
  size_t n = 0;
  for (size_t i = from; i < ops.size(); ++i) n += ops[i].answered && ops[i].resp != iny::axi_resp::OKAY;
  return n;
}

void OpProbe::take(bool write, int port, const AxiBurst &burst, uint64_t cycle) {
  Op op;
  op.write = write;
  op.port = port;
  op.id = burst.id;
  op.line = burst.addr >> 6;
  op.beats = burst.len + 1;
  op.accept = cycle;
  open_[write][port][burst.id & (kAxiIds - 1)].push_back(ops.size());
  ops.push_back(op);
}

void OpProbe::answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data,
                     bool last) {
  if (!write) ++read_beats;
  auto &queue = open_[write][port][id & (kAxiIds - 1)];
  if (queue.empty()) return;
  Op &op = ops[queue.front()];
  if (resp == iny::axi_resp::OKAY)
    ++op.okay_beats;
  else
    ++op.slverr_beats;
  op.resp = std::max(op.resp, resp);
  if (data) {
    memcpy(op.data, data, kLineBytes);
    for (int i = 0; i < kLineBytes; ++i) op.zero = op.zero && !data[i];
  }
  if (!last) return;
  op.answered = true;
  op.answer = cycle;
  last_answer = cycle;
  ++completions;
  queue.pop_front();
}

// LINK EVENTS
std::vector<const LinkEvent *> events_of(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  std::vector<const LinkEvent *> found;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      found.push_back(&e);
  }
  return found;
}

const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      return &e;
  }
  return nullptr;
}

int count_events(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  int n = 0;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    n += e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode));
  }
  return n;
}

bool seen(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  return !events_of(h, from, channel, line, opcode).empty();
}

const LinkEvent *snoop_of(const HostModel &h, size_t from, uint64_t line) {
  return first_event(h, from, Link::H2dReq, line);
}

const LinkEvent *rsp_for(const HostModel &h, size_t from, uint32_t cqid) {
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dRsp && h.events[i].id == cqid) return &h.events[i];
  return nullptr;
}

const LinkEvent *rsp_event(const HostModel &h, size_t from, uint32_t cqid, uint32_t opcode) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::H2dRsp && e.id == cqid && e.opcode == opcode) return &e;
  }
  return nullptr;
}

size_t requests_of(const HostModel &h, size_t from, uint32_t opcode) {
  size_t n = 0;
  for (size_t i = from; i < h.events.size(); ++i)
    n += h.events[i].channel == Link::D2hReq && h.events[i].opcode == opcode;
  return n;
}

const LinkEvent *wait_event(Bench &b, size_t from, Link channel, uint64_t line, int opcode, uint64_t limit,
                            const char *what) {
  const LinkEvent *e = nullptr;
  b.run_until([&] { return (e = first_event(b.host, from, channel, line, opcode)) != nullptr; }, limit, what);
  return e;
}

bool wait_request(Bench &b, size_t from, uint64_t line, const LinkEvent **request, uint64_t limit, const char *what) {
  return b.run_until([&] { return (*request = first_event(b.host, from, Link::D2hReq, line)) != nullptr; }, limit,
                     what);
}

const char *rsp_name(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "illegal";
}

const char *snoop_rsp_name(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "an unknown opcode";
}

const char *snoop_name(uint32_t op) {
  static const char *names[] = {"SnpData", "SnpInv", "SnpCur"};
  return op < 3 ? names[op] : "snoop";
}

uint32_t pick_snoop_op(Rng &rng) {
  const uint64_t u = rng.below(3);
  return u == 0 ? iny::h2d_req::SnpInv : (u == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
}

// WAITS
void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = false;
  b.host.release_answers(b.cycle());
}

bool settle(Bench &b, uint64_t limit, const char *what) {
  return b.run_until([&] { return all_idle(b); }, limit, what);
}

bool settle(Bench &b, const char *what) { return b.run_until([&] { return all_idle(b); }, 20000, what); }

// Like run_until, for conditions that scan the event record and are checked every few cycles.
bool every(Bench &b, uint64_t step, const std::function<bool()> &done, uint64_t limit, const char *what) {
  const uint64_t start = b.cycle();
  while (!done()) {
    if (b.fatal()) return false;
    if (b.cycle() - start > limit) {
      FAIL(b, "timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      return false;
    }
    b.run(step);
  }
  return true;
}

uint64_t handshakes(Bench &b) {
  uint64_t n = 0;
  for (const auto &engine : b.engines) n += engine->stats.ar + engine->stats.aw;
  return n;
}

// Runs until no AR or AW has been taken for quiet cycles.
bool until_accepts_stop(Bench &b, uint64_t quiet, uint64_t limit) {
  uint64_t last = handshakes(b), since = b.cycle();
  return b.run_until([&] {
    const uint64_t now = handshakes(b);
    if (now != last) {
      last = now;
      since = b.cycle();
    }
    return b.cycle() - since >= quiet;
  }, limit, "the ports to stop taking bursts");
}

void run_to(Bench &b, uint64_t at) {
  while (b.cycle() < at && !b.fatal()) b.step();
}

uint64_t until(Bench &b, uint64_t deadline) { return deadline > b.cycle() ? deadline - b.cycle() : 0; }

// LINE VALUES
Bytes host_line(const HostModel &h, uint64_t line) {
  Bytes v;
  h.line(line, v.data());
  return v;
}

// The line after a one-beat write burst merges into it.
Bytes write_value(const Bytes &before, const AxiBurst &burst) {
  Bytes v = before;
  const WriteBeat &beat = burst.beats[0];
  for (int i = 0; i < kLineBytes; ++i)
    if (beat.strb >> i & 1) v[i] = beat.data[i];
  return v;
}

bool is_pull(uint32_t h2d_rsp_opcode) {
  return h2d_rsp_opcode == iny::h2d_rsp::WritePull || h2d_rsp_opcode == iny::h2d_rsp::GO_WritePull ||
         h2d_rsp_opcode == iny::h2d_rsp::GO_ERR_WritePull || h2d_rsp_opcode == iny::h2d_rsp::Fast_GO_WritePull;
}

bool is_weak(uint32_t d2h_req_opcode) {
  return d2h_req_opcode == iny::d2h_req::WOWrInv || d2h_req_opcode == iny::d2h_req::WOWrInvF;
}

bool same_bytes(const uint8_t *seen, const Bytes &want, uint64_t mask) {
  for (int i = 0; i < kLineBytes; ++i)
    if ((mask >> i & 1) && seen[i] != want[i]) return false;
  return true;
}

uint64_t partial_mask(Rng &rng) {
  uint64_t strb = rng.next();
  strb &= ~(1ull << rng.below(64));
  strb |= 1ull << rng.below(64);
  return strb;
}

AxiBurst write_of(Rng &rng, uint64_t line, uint8_t id, uint32_t cls, bool partial) {
  AxiBurst burst = line_burst(rng, true, line, 1, id, static_cast<uint8_t>(cls));
  if (partial) burst.beats[0].strb = partial_mask(rng);
  return burst;
}

bool same(const uint8_t *a, const std::vector<uint8_t> &b) { return !memcmp(a, b.data(), kLineBytes); }

bool zero_line(const uint8_t *data) {
  for (int i = 0; i < kLineBytes; ++i)
    if (data[i]) return false;
  return true;
}

void merge(uint8_t *line, const WriteBeat &beat) {
  for (int i = 0; i < kLineBytes; ++i)
    if (beat.strb >> i & 1) line[i] = beat.data[i];
}

// LINE PREPARATION
// Pushes a burst and returns the cycle of its address handshake.
uint64_t push_op(Bench &b, int port, const AxiBurst &burst) {
  AxiEngine &engine = *b.engines[port];
  const uint64_t before = burst.write ? engine.stats.aw : engine.stats.ar;
  engine.push(burst);
  b.run_until([&] { return (burst.write ? engine.stats.aw : engine.stats.ar) > before; }, 2000,
              "an address handshake");
  return b.cycle() - 1;
}

// Reads of group lines use up the D2H Req credits the block holds, with their answers held.
bool drain_req_credits(Bench &b, uint64_t group) {
  HostModel &h = b.host;
  h.knobs.hold_answers = true;
  h.knobs.hold_req_credits = true;
  b.run(4);
  int next = 0;
  for (int round = 0; round < 8 && h.d2h_req_credits() > 0; ++round) {
    const int credits = h.d2h_req_credits();
    for (int i = 0; i < credits; ++i, ++next)
      b.engines[next % kPorts]->push(read_burst(fresh(group, next), static_cast<uint8_t>(next / kPorts % kAxiIds)));
    b.run_until([&] { return h.d2h_req_credits() == 0; }, 3000, "the block's D2H Req credits to run out");
  }
  if (h.d2h_req_credits() != 0) {
    FAIL(b, "block still holds %d D2H Req credits", h.d2h_req_credits());
    return false;
  }
  return !b.fatal();
}

// Strong writes to group lines, held by the host, until every write CQID is bound.
bool bind_write_cqids(Bench &b, Rng &rng, uint64_t group, int port_base) {
  HostModel &h = b.host;
  h.knobs.hold_writes = true;
  for (int n = 0; n < 64; ++n)
    b.engines[(n + port_base) % kPorts]->push(
        line_burst(rng, true, fresh(group, n), 1, static_cast<uint8_t>(n / kPorts % kAxiIds), 2));
  return b.run_until([&] { return h.open_writes() == 64; }, 6000, "64 write CQIDs bound to held requests");
}

// Reads X, and with dirty set writes the whole line so X ends in M with data the host lacks.
bool own_line(Bench &b, Rng &rng, uint64_t x, bool dirty, uint8_t *written) {
  AxiEngine &engine = *b.engines[0];
  b.host.knobs.go_m = 0.0;
  engine.push(read_burst(x, 0));
  if (!b.run_until([&] { return engine.idle(); }, 20000, "the read of X")) return false;
  if (!dirty) return true;
  AxiBurst write = line_burst(rng, true, x, 1, 0, 0);
  memcpy(written, write.beats[0].data, kLineBytes);
  engine.push(write);
  return b.run_until([&] { return engine.idle(); }, 20000, "the ownership write of X");
}

bool own_line_m(Bench &b, Rng &rng, uint64_t x, bool dirty, uint8_t *written) {
  AxiEngine &engine = *b.engines[0];
  b.host.knobs.go_m = dirty ? 1.0 : 0.0;
  engine.push(read_burst(x, 0));
  if (!b.run_until([&] { return engine.idle(); }, 20000, "the read of X")) return false;
  if (!dirty) return true;
  AxiBurst write = line_burst(rng, true, x, 1, 0, 0);
  memcpy(written, write.beats[0].data, kLineBytes);
  engine.push(write);
  return b.run_until([&] { return engine.idle(); }, 20000, "the ownership write of X");
}

// With answers held, 15 reads of the other lines of the set leave every way but the one of X waiting for a
// fill, so the next miss in the set must take X as its victim.
bool fill_ways(Bench &b, uint64_t x, int port) {
  AxiEngine &engine = *b.engines[port];
  const uint64_t reads = b.host.stats.reads;
  for (int tag = 1; tag <= 15; ++tag) engine.push(read_burst(set_mate(x, tag), static_cast<uint8_t>(tag)));
  return b.run_until([&] { return b.host.stats.reads >= reads + 15; }, 10000, "the reads that fill the set");
}

// Full ownership writes that leave each line in M, with the data kept per line.
bool make_dirty(Bench &b, Rng &rng, const std::vector<uint64_t> &lines,
                std::map<uint64_t, std::vector<uint8_t>> *written) {
  for (size_t n = 0; n < lines.size(); ++n) {
    AxiBurst w = line_burst(rng, true, lines[n], 1, static_cast<uint8_t>(n / kPorts % kAxiIds), 0);
    (*written)[lines[n]].assign(w.beats[0].data, w.beats[0].data + kLineBytes);
    b.engines[n % kPorts]->push(w);
  }
  return b.run_until([&] { return all_idle(b); }, 40000, "the ownership writes");
}

std::string offsets(const std::set<int64_t> &list) {
  std::string text;
  for (int64_t v : list) text += (text.empty() ? "" : " ") + std::to_string(v);
  return text;
}

// FRAME
uint64_t fresh_line(WindowFrame &f, uint64_t group, int bank) {
  const int n = f.serial++;
  return bank_line(group, bank, n % 48, 1 + n / 48);
}

bool answered(const Frame &f, size_t index) { return index < f.probe.ops.size() && f.probe.ops[index].answered; }

bool finish(Bench &b, const char *what) {
  release_all(b);
  return b.run_until([&] { return all_idle(b); }, 40000, what);
}

// EXPECTATIONS
// Every operation since `from` must be answered with OKAY.
void expect_okay(Bench &b, const Frame &f, size_t from, const char *when) {
  for (size_t i = from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (op.answered && op.resp == iny::axi_resp::OKAY) continue;
    FAIL(b, "%s: %s of line 0x%llx on port %d ID %u %s", when, op.write ? "write" : "read", ull(op.line), op.port,
         op.id, op.answered ? "answered SLVERR" : "never answered");
  }
}

// One pull data message of the line since `from`, compared with the expected value under the mask.
void expect_pull(Bench &b, size_t from, uint64_t line, const Bytes &want, uint64_t mask, const char *what) {
  const auto pulls = events_of(b.host, from, Link::D2hData, line, 0);
  if (pulls.size() != 1) {
    FAIL(b, "%s: %zu pull data messages for line 0x%llx, expected one", what, pulls.size(), ull(line));
    return;
  }
  if (pulls[0]->bogus) FAIL(b, "%s: pull data of line 0x%llx carries Bogus", what, ull(line));
  if (!same_bytes(pulls[0]->data, want, mask))
    FAIL(b, "%s: pull data of line 0x%llx differs from the value written", what, ull(line));
}

void expect_host(Bench &b, uint64_t line, const Bytes &want, const char *what) {
  if (host_line(b.host, line) != want) FAIL(b, "%s: host memory of line 0x%llx differs from the value written", what,
                                            ull(line));
}

// ERROR REGISTERS WITHOUT A MODEL
const char *const kClassNames[INY_ERR_CLASSES] = {
    "ECC_CORRECTED", "ECC_UNCORRECTABLE", "POISON_RECEIVED", "GO_ERR", "GO_ERR_WRITEPULL",
    "ILLEGAL_DROP", "ILLEGAL_MESSAGE", "TIMEOUT", "DIRTY_LOST", "FLUSH_ERROR"};

namespace {

// IRQ_STATUS bits cleared by a W1C since the log was last cleared, while their counts stay
uint32_t g_status_cleared = 0;

}  // namespace

LogView read_view(Bench &b) {
  LogView v{};
  for (int n = 0; n < INY_ERR_CLASSES; ++n) v.count[n] = csr_read(b, INY_REG_ERR_COUNT(n));
  v.first = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  v.addr_lo = csr_read(b, INY_REG_ERR_FIRST_ADDR_LO);
  v.addr_hi = csr_read(b, INY_REG_ERR_FIRST_ADDR_HI);
  v.irq_status = csr_read(b, INY_REG_IRQ_STATUS);
  v.orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  return v;
}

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

// TEST FRAME
void begin(Bench &b, const char *name) {
  g_test = name;
  g_axi.clear();
  watch_axi(b);
  b.host.clear_faults();
  set_tick(b, kLogTick);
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

}  // namespace directed
