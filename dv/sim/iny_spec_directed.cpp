#include "iny_spec_directed.h"

#include <algorithm>
#include <deque>
#include <functional>
#include <map>
#include <set>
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

// TIMING
constexpr uint64_t kAnswerSlack = 64;  // from a timeout to its AXI answer, B and R backpressure included
constexpr uint64_t kAtOnce = 200;      // answers given without a D2H message
constexpr uint64_t kEitherBefore = 2;  // bursts from A-2 to A+1 around activation may take either outcome

const char *g_test = "spec";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

// AXI OPERATIONS
// Every burst of these tests covers one line, so one AXI answer belongs to one line operation.
struct Op {
  bool write = false;
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;
  uint64_t accept = 0;
  bool answered = false;
  uint32_t resp = 0;
  uint64_t answer = 0;
  bool zero = true;
  uint8_t data[kLineBytes] = {};
};

class OpProbe {
 public:
  void attach(Bench &b) {
    ops.clear();
    for (auto &lanes : open_)
      for (auto &ports : lanes)
        for (auto &ids : ports) ids.clear();
    for (auto &engine : b.engines) {
      const int port = engine->port();
      engine->on_ar = [this, port](const AxiBurst &burst, uint64_t c) { take(false, port, burst, c); };
      engine->on_aw = [this, port](const AxiBurst &burst, uint64_t c) { take(true, port, burst, c); };
      engine->on_r = [this](const AxiR &r) { answer(false, r.port, r.id, r.resp, r.cycle, r.data, r.last); };
      engine->on_b = [this](const AxiB &x) { answer(true, x.port, x.id, x.resp, x.cycle, nullptr, true); };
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

  const Op *find(bool write, uint64_t line) const {
    for (const Op &op : ops)
      if (op.write == write && op.line == line) return &op;
    return nullptr;
  }

  size_t answered() const {
    size_t n = 0;
    for (const Op &op : ops) n += op.answered;
    return n;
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

  void answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data, bool last) {
    auto &queue = open_[write][port][id & (kAxiIds - 1)];
    if (queue.empty()) return;
    Op &op = ops[queue.front()];
    if (resp != iny::axi_resp::OKAY) op.resp = resp;
    if (data) {
      memcpy(op.data, data, kLineBytes);
      for (int i = 0; i < kLineBytes; ++i) op.zero = op.zero && !data[i];
    }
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

size_t count_channel(const HostModel &h, size_t from, Link channel) {
  size_t n = 0;
  for (size_t i = from; i < h.events.size(); ++i) n += h.events[i].channel == channel;
  return n;
}

const char *rsp_name(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "none";
}

// ADDRESS PLAN
// Groups 0x30 and up belong to these tests. Fresh lines spread over the four banks and stay below set 64.
uint64_t fresh(uint64_t group, int n) { return bank_line(group, n % 4, n / 4 % 64, n / 256); }

// STEPS
void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = false;
  b.host.release_answers(b.cycle());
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
bool bind_write_cqids(Bench &b, Rng &rng, uint64_t group, int port_base = 0) {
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

// With answers held, 15 reads of the other lines of the set leave every way but the one of X waiting for a
// fill, so the next miss in the set must take X as its victim.
bool fill_ways(Bench &b, uint64_t x, int port = 1) {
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

bool same(const uint8_t *a, const std::vector<uint8_t> &b) { return !memcmp(a, b.data(), kLineBytes); }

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

// Leaves the block as the common end of a scenario expects it: no holds, no tick, an empty log.
bool wrap_up(Bench &b, Frame &f) {
  if (b.fatal()) return false;
  release_all(b);
  b.run_until([&] { return all_idle(b); }, 60000, "the end of the test");
  set_tick(b, 0);
  clear_log(b, f.log);
  OpProbe::detach(b);
  b.host.stats.poison = b.host.stats.go_err = b.host.stats.wr_err = 0;
  return !b.fatal();
}

// Operations accepted before cycle `before` that had not completed when the next link-down came (a cycle of
// downs, in order) must have failed with zero read data, and none of their lines may be requested on D2H Req
// after the first link-down. An answer within kDownGrace cycles of the fall may still be the operation's own.
constexpr uint64_t kDownGrace = 4;

void expect_failed_before(Bench &b, const OpProbe &probe, uint64_t before, const std::vector<uint64_t> &downs,
                          size_t events_from, const char *what) {
  int failed = 0, wrong = 0;
  for (const Op &op : probe.ops) {
    if (op.accept >= before) continue;
    uint64_t down = downs.back();
    for (uint64_t d : downs) {
      if (d >= op.accept) {
        down = d;
        break;
      }
    }
    if (op.answered && op.answer <= down + kDownGrace) continue;
    const uint64_t since = downs.front();
    ++failed;
    if (!op.answered) {
      FAIL(b, "%s: %s port %d ID %u line 0x%llx accepted at %llu never answered", what, op.write ? "write" : "read",
           op.port, op.id, static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.accept));
      ++wrong;
      continue;
    }
    if (op.resp != iny::axi_resp::SLVERR || (!op.write && !op.zero)) {
      if (wrong++ < 8)
        FAIL(b, "%s: %s port %d ID %u line 0x%llx accepted at %llu answered %s%s at %llu, expected SLVERR", what,
             op.write ? "write" : "read", op.port, op.id, static_cast<unsigned long long>(op.line),
             static_cast<unsigned long long>(op.accept), op.resp == iny::axi_resp::OKAY ? "OKAY" : "SLVERR",
             !op.write && !op.zero ? " with nonzero data" : "", static_cast<unsigned long long>(op.answer));
    }
    for (const LinkEvent *e : events_of(b.host, events_from, Link::D2hReq, op.line)) {
      if (e->cycle <= since) continue;
      if (wrong++ < 8)
        FAIL(b, "%s: line 0x%llx of an operation accepted at %llu was requested at %llu", what,
             static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.accept),
             static_cast<unsigned long long>(e->cycle));
      break;
    }
  }
  printf("%s: %s: %d operations open at a link-down and accepted before cycle %llu, %d answered wrongly\n", g_test,
         what, failed,
         static_cast<unsigned long long>(before), wrong);
}

}  // namespace

// SETUP
void setup_spec_directed(Bench &b) {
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

// TWO LINK-DOWNS
// Reads and writes of every class wait in the ports with D2H Req credits at zero, and port 3 holds back the W
// data of its writes, so they stay in the port. The link goes down, comes back with the credits still held, takes
// more waiting work and goes down again. Port 3 then sends its W data. Every operation accepted before the second
// activation fails, none of their lines is requested afterwards, and new work is served.
bool body_link_down_twice(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "link_down_twice");
  HostModel &h = b.host;
  const size_t events_from = h.events.size();
  if (!drain_req_credits(b, 0x30)) return false;
  AxiEngine &held_w = *b.engines[kPorts - 1];
  held_w.knobs.w_gap = 1.0;

  auto load = [&](uint64_t group, int count) {
    for (int n = 0; n < count; ++n) {
      const uint64_t line = fresh(group, n);
      const uint8_t id = static_cast<uint8_t>(n / kPorts % kAxiIds);
      if (n % 3 == 0)
        b.engines[n % kPorts]->push(read_burst(line, id));
      else
        b.engines[n % kPorts]->push(line_burst(rng, true, line, 1, id, static_cast<uint8_t>(n % 4)));
    }
  };
  load(0x31, 96);
  if (!until_accepts_stop(b, 300, 8000)) return false;
  const uint64_t first_down = b.cycle();
  printf("%s: first link-down at %llu with %zu operations accepted\n", g_test,
         static_cast<unsigned long long>(first_down), f.probe.ops.size());
  b.set_link(false);
  b.run(4);
  if (!b.wait_recovery_done()) return false;
  b.run(8);
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the first activation")) return false;

  load(0x32, 64);
  if (!until_accepts_stop(b, 200, 8000)) return false;
  const uint64_t second_down = b.cycle();
  b.set_link(false);
  b.run(4);
  if (!b.wait_recovery_done()) return false;
  b.run(8);
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the second activation")) return false;
  const uint64_t active = b.active_at();
  printf("%s: second link-down at %llu, link active again at %llu, %zu operations accepted\n", g_test,
         static_cast<unsigned long long>(second_down), static_cast<unsigned long long>(active),
         f.probe.ops.size());
  release_all(b);
  held_w.knobs.w_gap = 0.0;

  // new work after the second activation
  const size_t before_new = f.probe.ops.size();
  load(0x33, 32);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "every operation to finish")) return false;

  expect_failed_before(b, f.probe, active - kEitherBefore, {first_down, second_down}, events_from,
                       "operations accepted before the second activation");
  int served = 0;
  for (size_t i = before_new; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (op.accept <= active + 1) continue;
    ++served;
    if (op.resp != iny::axi_resp::OKAY)
      FAIL(b, "%s line 0x%llx accepted at %llu after the activation answered SLVERR", op.write ? "write" : "read",
           static_cast<unsigned long long>(op.line), static_cast<unsigned long long>(op.accept));
  }
  if (served == 0) FAIL(b, "no operation was accepted after the second activation");
  printf("%s: %d operations after the second activation served\n", g_test, served);
  return wrap_up(b, f);
}

// ECC IN FOUR BANKS
// Four lines in each bank hold a double-bit error and four a single-bit error. After a lone read of a double-bit
// line, the four ports read them at once, one bank each. Each read counts once in its class, and the record keeps
// the lone read.
namespace {

bool inject_and_fill(Bench &b, uint64_t line, bool two_bits, uint32_t bit_a, uint32_t bit_b) {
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
  if (two_bits) b.scoreboard.poison_line(line, b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the read of an injected line")) return false;
  if (csr_read(b, INY_REG_ECC_INJECT_CTRL) & INY_ECC_INJECT_ARM_MASK)
    FAIL(b, "ECC_INJECT_CTRL.ARM still 1 after the fill of line 0x%llx", static_cast<unsigned long long>(line));
  return !b.fatal();
}

}  // namespace

bool body_ecc_four_banks(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "ecc_four_banks");
  set_tick(b, 0);
  std::vector<uint64_t> lines;
  std::set<uint64_t> doubles;
  constexpr int kPerBank = 4;
  for (int k = 0; k < kPerBank; ++k) {
    for (int bank = 0; bank < 4; ++bank) {
      const uint32_t word = static_cast<uint32_t>((bank + k) % 8);
      const uint64_t d = bank_line(0x34, bank, 20 + k, 0);
      const uint64_t s = bank_line(0x34, bank, 28 + k, 0);
      if (!inject_and_fill(b, d, true, 64 * word + 3, 64 * word + 40)) return false;
      if (!inject_and_fill(b, s, false, 64 * word + 17, 0)) return false;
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

// WRITE TIMEOUTS IN BULK
// 48 strong and 16 weak writes are issued within one tick period while the host holds every write-class
// answer, so they time out together. Each write answers SLVERR inside the timeout window, TIMEOUT counts 64,
// and ORPHAN_COUNT reads 64. The late answers then free every orphan and each line reaches host memory once.
bool body_write_timeout_bulk(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "write_timeout_bulk");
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

// ILLEGAL ANSWERS TO BUSY TRACKERS
// H2D Rsp messages with an opcode or GO state outside the enums, or one the request does not allow, name a read
// tracker and a write tracker that are waiting for their answers. Each is dropped and logged with the CQID and
// the tracker's line, and both requests then complete normally.
bool body_illegal_rsp_busy(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "illegal_rsp_busy");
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

// BURST OF DIRTY VICTIMS
// Eight sets are filled with M lines, and 16 misses into each set run while the host holds every write-class
// answer, so far more dirty victims want a write tracker than there are write CQIDs. At most 64 write CQIDs may be
// open, none is reused while open, and once the host answers each victim leaves exactly once with its M data.
bool body_victim_burst(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "victim_burst");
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

bool cancel_run(Bench &b, Rng &rng, int index, bool dirty, bool by_cqids) {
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
         rsp_name(answer), rsp_name(expect));
  if (dirty && (data.size() != 1 || data.front()->bogus || memcmp(data.front()->data, written, kLineBytes)))
    FAIL(b, "run %d (%s): %zu snoop data messages for dirty X, expected one with the M data and Bogus 0", index, how,
         data.size());
  if (!dirty && !data.empty()) FAIL(b, "run %d (%s): snoop data for clean X", index, how);
  if (evicts) FAIL(b, "run %d (%s): %d evicts of X after the snoop took it", index, how, evicts);
  printf("%s: run %d %s X, %s, answer %s, snoop data %zu, evicts %d\n", g_test, index, dirty ? "dirty" : "clean", how,
         rsp_name(answer), data.size(), evicts);
  return !b.fatal();
}

}  // namespace

bool body_cancel_unbound_evict(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "cancel_unbound_evict");
  int index = 0;
  for (int by_cqids = 0; by_cqids < 2; ++by_cqids)
    for (int dirty = 1; dirty >= 0; --dirty)
      for (int repeat = 0; repeat < 2; ++repeat)
        if (!cancel_run(b, rng, index++, dirty != 0, by_cqids != 0)) return false;
  expect_log(b, g_test, f.log, "after the snoops");
  return wrap_up(b, f);
}

// ANSWERS FOR WRITE CQIDS NOT BOUND
// Strong writes wait with D2H Req credits at zero, so their write-tracker entries hold no CQID. An H2D Rsp of
// every write-class opcode and an H2D Data for each write CQID are dropped and logged as ILLEGAL_MESSAGE with
// address 0, nothing is sent on D2H Data, and the writes complete normally once credits return.
bool body_rsp_unbound_cqid(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "rsp_unbound_cqid");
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
  begin(b, f, "cqid_rebind_dup");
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

// LINK-DOWN WITH BOUND AND UNBOUND ENTRIES
// Every write CQID is bound to a held strong write, dirty victims and more strong writes wait for a CQID, and
// reads wait for fills. A link-down fails every operation, counts each dirty line once in DIRTY_LOST and frees
// every CQID, so 64 new strong writes run at once afterwards.
bool body_link_down_unbound(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "link_down_unbound");
  HostModel &h = b.host;
  constexpr int kDirty = 6;
  std::vector<uint64_t> dirty;
  for (int n = 0; n < kDirty; ++n) {
    const uint64_t x = bank_line(0x40, n % 4, 10 + n, 0);
    uint8_t written[kLineBytes];
    if (!own_line(b, rng, x, true, written)) return false;
    dirty.push_back(x);
  }
  h.knobs.go_m = 0.0;
  const size_t events_from = h.events.size();
  h.knobs.hold_answers = true;
  for (int n = 0; n < kDirty; ++n)
    if (!fill_ways(b, dirty[n], n % kPorts)) return false;
  if (!bind_write_cqids(b, rng, 0x41)) return false;
  for (int n = 0; n < kDirty; ++n)
    b.engines[n % kPorts]->push(read_burst(set_mate(dirty[n], 16), static_cast<uint8_t>(n)));
  for (int n = 0; n < 8; ++n)
    b.engines[n % kPorts]->push(line_burst(rng, true, fresh(0x42, n), 1, static_cast<uint8_t>(8 + n), 2));
  if (!until_accepts_stop(b, 300, 8000)) return false;

  const uint64_t down = b.cycle();
  b.set_link(false);
  b.run(4);
  if (!b.wait_recovery_done()) return false;
  b.run(8);
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the activation")) return false;
  const uint64_t active = b.active_at();
  release_all(b);
  if (!b.run_until([&] { return engines_idle(b); }, 20000, "the failed operations")) return false;
  expect_failed_before(b, f.probe, active - kEitherBefore, {down}, events_from,
                       "operations accepted before the activation");
  // the record holds one of the lost lines, in an order the block chooses
  const LogRegisters seen = read_log(b);
  const uint64_t recorded = (static_cast<uint64_t>(seen.addr_hi) << 32 | seen.addr_lo) >> 6;
  if (std::find(dirty.begin(), dirty.end(), recorded) == dirty.end())
    FAIL(b, "ERR_FIRST_ADDR line 0x%llx is none of the dirty lines", static_cast<unsigned long long>(recorded));
  f.log.event(err_class::DirtyLost, down, 0, false, recorded);
  f.log.events(err_class::DirtyLost, kDirty - 1, down);
  expect_log(b, g_test, f.log, "after the link-down");

  // every CQID is free again
  const size_t ops_from = f.probe.ops.size();
  h.stats.most_open_writes = 0;
  for (int n = 0; n < 64; ++n)
    b.engines[n % kPorts]->push(line_burst(rng, true, fresh(0x43, n), 1, static_cast<uint8_t>(n / kPorts), 2));
  h.knobs.hold_writes = true;
  if (!b.run_until([&] { return h.open_writes() == 64; }, 6000, "64 new strong writes to bind a CQID each"))
    return false;
  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the new strong writes")) return false;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i)
    if (f.probe.ops[i].resp != iny::axi_resp::OKAY)
      FAIL(b, "strong write to line 0x%llx after recovery answered SLVERR",
           static_cast<unsigned long long>(f.probe.ops[i].line));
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
  begin(b, f, "write_stall_reads");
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
