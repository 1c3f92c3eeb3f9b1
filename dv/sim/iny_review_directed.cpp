#include "iny_review_directed.h"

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

const char *g_test = "review";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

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

// AXI OPERATIONS
// One record per burst. Reads keep every beat's response, so a burst of several lines is judged beat by beat.
struct Op {
  bool write = false;
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;  // line of the first beat
  int beats = 1;
  uint64_t accept = 0;
  bool answered = false;
  uint64_t answer = 0;
  uint32_t resp = 0;  // worst response seen
  int okay_beats = 0;
  int slverr_beats = 0;
  bool zero = true;
};

class OpProbe {
 public:
  void attach(Bench &b) {
    ops.clear();
    for (auto &kinds : open_)
      for (auto &ports : kinds)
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

  const Op *find(bool write, uint64_t line, size_t from = 0) const {
    for (size_t i = from; i < ops.size(); ++i)
      if (ops[i].write == write && ops[i].line == line) return &ops[i];
    return nullptr;
  }

  size_t answered(size_t from = 0) const {
    size_t n = 0;
    for (size_t i = from; i < ops.size(); ++i) n += ops[i].answered;
    return n;
  }

  std::vector<Op> ops;
  uint64_t last_answer = 0;
  uint64_t completions = 0;

 private:
  void take(bool write, int port, const AxiBurst &burst, uint64_t cycle) {
    Op op;
    op.write = write;
    op.port = port;
    op.id = burst.id;
    op.line = burst.addr >> 6;
    op.beats = burst.len + 1;
    op.accept = cycle;
    open_[write][port][burst.id].push_back(ops.size());
    ops.push_back(op);
  }

  void answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data, bool last) {
    auto &queue = open_[write][port][id & (kAxiIds - 1)];
    if (queue.empty()) return;
    Op &op = ops[queue.front()];
    if (resp == iny::axi_resp::OKAY)
      ++op.okay_beats;
    else
      ++op.slverr_beats;
    op.resp = std::max(op.resp, resp);
    if (data)
      for (int i = 0; i < kLineBytes; ++i) op.zero = op.zero && !data[i];
    if (!last) return;
    op.answered = true;
    op.answer = cycle;
    last_answer = cycle;
    ++completions;
    queue.pop_front();
  }

  std::deque<size_t> open_[2][kPorts][kAxiIds];
};

// LINK EVENTS
const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1) {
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

// D2H Rsp messages per UQID, for the snoops accepted since an event index.
std::map<uint32_t, int> answers_per_snoop(const HostModel &h, size_t from) {
  std::map<uint32_t, int> count;
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dReq) count[h.events[i].id];
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::D2hRsp) ++count[h.events[i].id];
  return count;
}

// STEPS
struct Frame {
  OpProbe probe;
  ErrorLogModel log;
};

void begin(Bench &b, Frame &f, const char *name) {
  g_test = name;
  b.host.clear_faults();
  b.host.record = true;
  f.probe.attach(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  clear_log(b, f.log);
}

void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = false;
  b.host.release_answers(b.cycle());
}

// Leaves the block as the end of a scenario expects it: no holds, no tick, an empty log.
bool wrap_up(Bench &b, Frame &f) {
  if (b.fatal()) return false;
  release_all(b);
  for (auto &engine : b.engines) engine->knobs = EngineKnobs();
  b.run_until([&] { return all_idle(b); }, 60000, "the end of the test");
  set_tick(b, 0);
  clear_log(b, f.log);
  OpProbe::detach(b);
  b.host.stats.poison = b.host.stats.go_err = b.host.stats.wr_err = 0;
  return !b.fatal();
}

bool wait_request(Bench &b, size_t from, uint64_t line, const LinkEvent **request, uint64_t limit, const char *what) {
  return b.run_until([&] { return (*request = first_event(b.host, from, Link::D2hReq, line)) != nullptr; }, limit,
                     what);
}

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

// Fresh lines of a group, spread over the four banks and kept below set 64.
uint64_t fresh(uint64_t group, int n) { return bank_line(group, n % 4, n / 4 % 64, n / 256); }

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

}  // namespace

// LINK-DOWN WITH A FENCE
// Port 0 issues a weak full-line write (the packet) whose answers the host holds, then a write on an ordered ID
// (the descriptor) whose W data it holds back. link_up falls and rises during the sweep, and the descriptor's W
// data goes in around the opening of the ports. Both writes fail, and host memory keeps the old descriptor. A
// 16-line read burst that waits in a full port at a link-down then fails on every beat.
namespace {

constexpr uint8_t kOrderedId = 8;

struct FenceTiming {
  uint64_t rise;  // cycles from link_up low to link_up high
  int w_after;    // cycles from the opening of the ports to the descriptor's W data, negative for before the rise
};

bool fence_round(Bench &b, Frame &f, Rng &rng, int round, const FenceTiming &t) {
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[0];
  const uint64_t packet = fresh(0x40, 2 * round), descriptor = fresh(0x40, 2 * round + 1);
  const size_t events_from = h.events.size(), ops_from = f.probe.ops.size();

  h.knobs.hold_writes = true;
  port.push(line_burst(rng, true, packet, 1, 1, iny::write_class::Weak));
  const LinkEvent *request = nullptr;
  if (!wait_request(b, events_from, packet, &request, 3000, "the packet's request")) return false;
  if (request->opcode != iny::d2h_req::WOWrInvF)
    FAIL(b, "round %d: full weak write of the packet sent opcode %u, not WOWrInvF", round, request->opcode);

  port.knobs.w_gap = 1.0;
  const uint8_t cls = round % 2 ? iny::write_class::Weak : iny::write_class::Strong;
  port.push(line_burst(rng, true, descriptor, 1, kOrderedId, cls));
  if (!b.run_until([&] { return f.probe.find(true, descriptor, ops_from) != nullptr; }, 2000, "the descriptor's AW"))
    return false;
  b.run(8);

  // link-down, rise during the sweep
  const uint64_t down = b.cycle();
  b.set_link(false);
  if (t.w_after < 0) {
    b.run(t.rise - 2);
    port.knobs.w_gap = 0.0;
    b.run(2);
  } else {
    b.run(t.rise);
  }
  const bool in_sweep = b.ports_open_at() == 0;
  b.set_link(true);
  if (!b.run_until([&] { return b.ports_open_at() != 0; }, 8000, "the AXI ports to open")) return false;
  if (t.w_after >= 0) {
    b.run(static_cast<uint64_t>(t.w_after));
    port.knobs.w_gap = 0.0;
  }
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the activation")) return false;
  if (!b.run_until([&] {
        const Op *p = f.probe.find(true, packet, ops_from), *d = f.probe.find(true, descriptor, ops_from);
        return p && d && p->answered && d->answered;
      }, 4000, "the B of the packet and the descriptor"))
    return false;

  const Op *p = f.probe.find(true, packet, ops_from), *d = f.probe.find(true, descriptor, ops_from);
  printf("%s: round %d, link_up low at %llu and high %llu cycles later%s, ports open at %llu, link active at %llu, "
         "descriptor W %d cycles after the opening, packet B %s at %llu, descriptor B %s at %llu\n",
         g_test, round, static_cast<unsigned long long>(down), static_cast<unsigned long long>(t.rise),
         in_sweep ? " (in the sweep)" : " (after the sweep)", static_cast<unsigned long long>(b.ports_open_at()),
         static_cast<unsigned long long>(b.active_at()), t.w_after, p->resp ? "SLVERR" : "OKAY",
         static_cast<unsigned long long>(p->answer), d->resp ? "SLVERR" : "OKAY",
         static_cast<unsigned long long>(d->answer));
  if (!in_sweep) FAIL(b, "round %d: link_up rose after the ports opened, so the round does not test its case", round);
  if (p->resp != iny::axi_resp::SLVERR)
    FAIL(b, "round %d: packet write to line 0x%llx held at the link-down answered OKAY", round,
         static_cast<unsigned long long>(packet));
  if (d->resp != iny::axi_resp::SLVERR)
    FAIL(b, "round %d: descriptor write to line 0x%llx accepted before the link-down answered OKAY", round,
         static_cast<unsigned long long>(descriptor));
  const int descriptor_requests = count_events(h, events_from, Link::D2hReq, descriptor);
  const int packet_requests = count_events(h, events_from, Link::D2hReq, packet);
  if (descriptor_requests || packet_requests != 1)
    FAIL(b, "round %d: %d requests for the descriptor and %d for the packet, expected none and one", round,
         descriptor_requests, packet_requests);
  uint8_t memory[kLineBytes], old[kLineBytes];
  h.line(descriptor, memory);
  h.initial_line(descriptor, old);
  if (memcmp(memory, old, kLineBytes))
    FAIL(b, "round %d: host memory of descriptor line 0x%llx no longer holds the old descriptor", round,
         static_cast<unsigned long long>(descriptor));
  h.knobs.hold_writes = false;
  port.knobs.w_gap = 0.0;
  return b.run_until([&] { return all_idle(b); }, 20000, "the end of the round");
}

bool burst_round(Bench &b, Frame &f, int round, uint64_t rise) {
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[0];
  const size_t ops_from = f.probe.ops.size();
  const uint64_t filler = 0x46 + round;

  // D2H Req credits used up by held reads on ports 1 to 3
  h.knobs.hold_answers = true;
  h.knobs.hold_req_credits = true;
  b.run(4);
  int next = 0;
  for (int pass = 0; pass < 8 && h.d2h_req_credits() > 0; ++pass) {
    const int credits = h.d2h_req_credits();
    for (int i = 0; i < credits; ++i, ++next)
      b.engines[1 + next % 3]->push(read_burst(fresh(0x41 + round, next), static_cast<uint8_t>(next / 3 % kAxiIds)));
    b.run_until([&] { return h.d2h_req_credits() == 0; }, 3000, "the block's D2H Req credits to run out");
  }
  if (h.d2h_req_credits()) {
    FAIL(b, "burst round %d: block still holds %d D2H Req credits", round, h.d2h_req_credits());
    return false;
  }

  // the burst sits among misses that fill the port
  port.knobs.max_reads = 256;
  const uint64_t base = (0x44ull + round) << 32;
  for (int n = 0; n < 8; ++n) port.push(read_burst(fresh(filler, n), static_cast<uint8_t>(n % 4)));
  AxiBurst burst = read_burst(base, 9);
  burst.len = 15;
  port.push(burst);
  for (int n = 8; n < 200; ++n) port.push(read_burst(fresh(filler, n), static_cast<uint8_t>(n % 4)));
  if (!until_accepts_stop(b, 300, 20000)) return false;
  const Op *big = f.probe.find(false, base, ops_from);
  if (!big) {
    FAIL(b, "burst round %d: the 16-line burst was not accepted before port 0 stopped taking reads", round);
    return false;
  }
  const bool full = !*b.dut.axi[0].arready && port.reads_queued() > 0;
  const uint64_t down = b.cycle();
  b.set_link(false);
  h.knobs.hold_answers = h.knobs.hold_req_credits = false;
  b.run(rise);
  const bool in_sweep = b.ports_open_at() == 0;
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the activation")) return false;
  if (!b.run_until([&] {
        const Op *op = f.probe.find(false, base, ops_from);
        return op && op->answered;
      }, 20000, "the 16-line burst"))
    return false;

  big = f.probe.find(false, base, ops_from);
  int before = 0, wrong = 0;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (op.accept >= down) continue;
    ++before;
    if (op.answered && (op.okay_beats || !op.zero)) ++wrong;
  }
  printf("%s: burst round %d, link_up low at %llu with arready %s and %d reads still queued, high %llu cycles "
         "later%s, 16-line burst accepted at %llu: %d SLVERR and %d OKAY beats%s, %d reads accepted before the "
         "drop, %d of them with OKAY beats or data\n",
         g_test, round, static_cast<unsigned long long>(down), full ? "low" : "high", port.reads_queued(),
         static_cast<unsigned long long>(rise), in_sweep ? " (in the sweep)" : " (after the sweep)",
         static_cast<unsigned long long>(big->accept), big->slverr_beats, big->okay_beats,
         big->zero ? "" : ", nonzero data", before, wrong);
  if (!full) FAIL(b, "burst round %d: port 0 was still taking reads at the link-down", round);
  if (big->slverr_beats != 16 || big->okay_beats || !big->zero)
    FAIL(b, "burst round %d: 16-line burst at 0x%llx answered %d OKAY beats and %d SLVERR beats%s, expected 16 "
         "SLVERR with zero data",
         round, static_cast<unsigned long long>(base << 6), big->okay_beats, big->slverr_beats,
         big->zero ? "" : " with nonzero data");
  if (wrong) FAIL(b, "burst round %d: %d reads accepted before the link-down returned OKAY beats or data", round, wrong);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the reads queued behind the link-down")) return false;
  port.knobs.max_reads = EngineKnobs().max_reads;
  return !b.fatal();
}

}  // namespace

bool body_link_down_fence(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "link_down_fence");
  set_ordered(b, 0, static_cast<uint16_t>(1u << kOrderedId));
  const FenceTiming timings[] = {{8, 0}, {40, 1}, {90, 2}, {150, 3}, {200, 5}, {30, -1}, {120, -1}, {12, 8}};
  int round = 0;
  for (const FenceTiming &t : timings)
    if (!fence_round(b, f, rng, round++, t)) return false;
  if (!burst_round(b, f, 0, 8) || !burst_round(b, f, 1, 150)) return false;
  set_ordered(b, 0, 0);
  expect_log(b, g_test, f.log, "after the link-downs");
  return wrap_up(b, f);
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
  begin(b, f, "ecc_count_once");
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

// ILLEGAL-MESSAGE STORM
// One read is left unanswered, and WritePull for its CQID arrives every other cycle for 10,000 cycles while the
// four ports stream reads of other lines. Reads go on completing, each message is counted, and every sampled
// first-error record names the unanswered read. The same stream without the storm gives the reference rate.
bool body_illegal_storm(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "illegal_storm");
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

// WEAK-WRITE CAP
// With WEAK_WRITE_CAP at 1 a second weak write to the bank waits for the first, whose ExtCmp lands from 4 cycles
// before to 4 cycles after the second write's last W beat. Every B must come, and the second request goes out
// only after the first ExtCmp. Then the weak writes that hold the cap time out with their answers held, and a
// higher cap, or their late answers, must let the weak write that waits behind them issue and complete.
namespace {

constexpr int kOffsetMost = 4;

// Returns the offset reached (ExtCmp transfer minus the last W transfer of the second write) in *offset.
bool cap_round(Bench &b, Frame &f, Rng &rng, int round, int target, int64_t *delta, int64_t *offset, bool *lost) {
  HostModel &h = b.host;
  AxiEngine &first = *b.engines[0], &second = *b.engines[1];
  const uint64_t a = bank_line(0x4E, 0, round % 64, 2 * (round / 64)), c = set_mate(a, 1);
  const size_t events_from = h.events.size(), ops_from = f.probe.ops.size();

  h.knobs.hold_writes = true;
  first.push(line_burst(rng, true, a, 1, 1, iny::write_class::Weak));
  const LinkEvent *request = nullptr;
  if (!wait_request(b, events_from, a, &request, 3000, "the first weak write")) return false;
  h.knobs.hold_writes = false;
  second.knobs.w_gap = 1.0;
  second.push(line_burst(rng, true, c, 1, 2, iny::write_class::Weak));
  if (!b.run_until([&] { return f.probe.find(true, c, ops_from) != nullptr; }, 2000, "the second weak write's AW"))
    return false;
  b.run(8);

  // The W beat shows one cycle after the knob changes, so it is released one cycle early.
  const uint64_t answer_at = b.cycle() + 16;
  const uint64_t w_at = static_cast<uint64_t>(static_cast<int64_t>(answer_at) + *delta - target - 1);
  const uint64_t w_before = second.stats.w;
  uint64_t w_cycle = 0;
  bool answered = false;
  const LinkEvent *ext = nullptr;
  while (!w_cycle || !ext) {
    if (b.fatal()) return false;
    if (b.cycle() > answer_at + 600) {
      FAIL(b, "cap round %d: no ExtCmp or no W transfer within 600 cycles", round);
      return false;
    }
    if (!answered && b.cycle() >= answer_at) {
      h.release_answer(a, b.cycle());
      answered = true;
    }
    if (b.cycle() >= w_at) second.knobs.w_gap = 0.0;
    b.step();
    if (!w_cycle && second.stats.w != w_before) w_cycle = b.cycle() - 1;
    if (!ext) ext = first_event(h, events_from, Link::H2dRsp, a, iny::h2d_rsp::ExtCmp);
  }
  *delta = static_cast<int64_t>(ext->cycle) - static_cast<int64_t>(answer_at);
  *offset = static_cast<int64_t>(ext->cycle) - static_cast<int64_t>(w_cycle);
  const uint64_t ext_cycle = ext->cycle;

  // A lost B is reported and the round is closed by a link-down, so that the sweep goes on.
  const uint64_t wait_from = b.cycle();
  while (b.cycle() < wait_from + 3000 && !b.fatal()) {
    const Op *x = f.probe.find(true, a, ops_from), *y = f.probe.find(true, c, ops_from);
    if (x && y && x->answered && y->answered) break;
    b.step();
  }
  if (b.fatal()) return false;
  {
    const Op *x = f.probe.find(true, a, ops_from), *y = f.probe.find(true, c, ops_from);
    if (!x->answered || !y->answered) {
      const LinkEvent *second_request = first_event(h, events_from, Link::D2hReq, c);
      FAIL(b, "cap round %d: ExtCmp of the first weak write at %llu, last W of the second at %llu (offset %lld): "
           "no B for the %s write after 3000 cycles, second request %s",
           round, static_cast<unsigned long long>(ext_cycle), static_cast<unsigned long long>(w_cycle),
           static_cast<long long>(*offset), x->answered ? "second" : "first",
           second_request ? "sent" : "never sent");
      *lost = true;
      if (!b.retrain_link(4)) return false;
      return b.run_until([&] { return all_idle(b); }, 4000, "the writes aborted by the link-down");
    }
  }
  const Op *x = f.probe.find(true, a, ops_from), *y = f.probe.find(true, c, ops_from);
  const LinkEvent *later = first_event(h, events_from, Link::D2hReq, c);
  if (x->resp || y->resp)
    FAIL(b, "cap round %d (offset %lld): weak writes answered %u and %u, expected OKAY", round,
         static_cast<long long>(*offset), x->resp, y->resp);
  if (!later || later->cycle <= ext_cycle)
    FAIL(b, "cap round %d: second weak write's request at %llu, not after the first ExtCmp at %llu with "
         "WEAK_WRITE_CAP 1",
         round, static_cast<unsigned long long>(later ? later->cycle : 0), static_cast<unsigned long long>(ext_cycle));
  printf("%s: cap round %d, target %d, offset %lld, second request %llu cycles after the ExtCmp\n", g_test, round,
           target, static_cast<long long>(*offset),
           static_cast<unsigned long long>(later && later->cycle > ext_cycle ? later->cycle - ext_cycle : 0));
  return b.run_until([&] { return all_idle(b); }, 4000, "the end of the cap round");
}

// Weak writes hold all `cap` slots, time out with their answers held, and another weak write waits behind them.
// It is let go by a higher cap, or with raise false by the late answers of the orphans.
bool orphan_cap(Bench &b, Frame &f, Rng &rng, int cap, bool raise) {
  HostModel &h = b.host;
  constexpr uint32_t kTick = 64;
  set_weak_cap(b, cap);
  set_tick(b, kTick);
  clear_log(b, f.log);
  const size_t events_from = h.events.size(), ops_from = f.probe.ops.size();

  h.knobs.hold_writes = true;
  std::vector<uint64_t> held;
  for (int k = 0; k < cap; ++k) {
    held.push_back(bank_line(0x4F, k % 4, 8 * cap + k, raise ? 0 : 2));
    b.engines[0]->push(line_burst(rng, true, held.back(), 1, static_cast<uint8_t>(1 + k), iny::write_class::Weak));
  }
  if (!b.run_until([&] {
        for (uint64_t line : held)
          if (!first_event(h, events_from, Link::D2hReq, line)) return false;
        return true;
      }, 3000, "the weak writes that take the cap"))
    return false;
  h.knobs.hold_writes = false;

  const uint64_t waiter = bank_line(0x4F, 0, 8 * cap + 7, raise ? 1 : 3);
  b.engines[1]->push(line_burst(rng, true, waiter, 1, 3, iny::write_class::Weak));
  if (!b.run_until([&] {
        for (uint64_t line : held) {
          const Op *op = f.probe.find(true, line, ops_from);
          if (!op || !op->answered) return false;
        }
        return true;
      }, 8 * kTick + 2000, "the timeouts of the weak writes that hold the cap"))
    return false;
  for (uint64_t line : held)
    if (f.probe.find(true, line, ops_from)->resp != iny::axi_resp::SLVERR)
      FAIL(b, "cap %d: weak write to line 0x%llx with its answers held completed with OKAY", cap,
           static_cast<unsigned long long>(line));

  // the waiter stays behind the orphans
  b.run(20 * kTick);
  const Op *wait_op = f.probe.find(true, waiter, ops_from);
  const bool early_request = first_event(h, events_from, Link::D2hReq, waiter) != nullptr;
  const bool early_answer = wait_op && wait_op->answered;
  const uint32_t timeouts = csr_read(b, INY_REG_ERR_COUNT(err_class::Timeout));
  const uint32_t orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  printf("%s: cap %d held by %d orphans (TIMEOUT count %u, ORPHAN_COUNT %u), waiting weak write %s after %llu "
         "cycles\n",
         g_test, cap, cap, timeouts, orphans,
         early_request ? "already requested" : (early_answer ? "answered without a request" : "still waiting"),
         static_cast<unsigned long long>(20 * kTick));
  if (early_request)
    FAIL(b, "cap %d: weak write to line 0x%llx was requested while %d orphaned weak writes held the cap", cap,
         static_cast<unsigned long long>(waiter), cap);
  if (timeouts != static_cast<uint32_t>(cap) || orphans != static_cast<uint32_t>(cap))
    FAIL(b, "cap %d: TIMEOUT count %u and ORPHAN_COUNT %u after %d weak-write timeouts", cap, timeouts, orphans, cap);

  // a higher cap or the late answers let the waiter go
  const uint64_t raised = b.cycle();
  char how[64];
  if (raise) {
    snprintf(how, sizeof how, "WEAK_WRITE_CAP raised to %d", cap + 1);
    set_weak_cap(b, cap + 1);
  } else {
    snprintf(how, sizeof how, "the late answers of the orphans released");
    h.release_answers(b.cycle());
  }
  while (b.cycle() < raised + 4000 && !b.fatal()) {
    const Op *op = f.probe.find(true, waiter, ops_from);
    if (op && op->answered) break;
    b.run(8);
  }
  if (b.fatal()) return false;
  wait_op = f.probe.find(true, waiter, ops_from);
  if (!wait_op || !wait_op->answered) {
    FAIL(b, "cap %d: %s at %llu, the waiting weak write to line 0x%llx %s within 4000 cycles", cap, how,
         static_cast<unsigned long long>(raised), static_cast<unsigned long long>(waiter),
         first_event(h, events_from, Link::D2hReq, waiter) ? "was requested but not answered"
                                                            : "was never requested and never completed");
    // A link-down aborts the waiter and frees the orphans, so the next case starts clean.
    if (!b.retrain_link(4)) return false;
    if (!b.run_until([&] { return all_idle(b); }, 4000, "the writes aborted by the link-down")) return false;
    set_tick(b, 0);
    clear_log(b, f.log);
    return !b.fatal();
  }
  wait_op = f.probe.find(true, waiter, ops_from);
  const LinkEvent *request = first_event(h, events_from, Link::D2hReq, waiter);
  printf("%s: cap %d, %s at %llu, waiting weak write requested at %llu and answered %s at %llu\n", g_test, cap, how,
         static_cast<unsigned long long>(raised), static_cast<unsigned long long>(request ? request->cycle : 0),
         wait_op->resp ? "SLVERR" : "OKAY", static_cast<unsigned long long>(wait_op->answer));
  if (!request || wait_op->resp != iny::axi_resp::OKAY)
    FAIL(b, "cap %d: weak write behind the orphans %s after %s", cap,
         request ? "answered SLVERR" : "completed without a request", how);

  // late answers free the orphans
  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the late answers")) return false;
  b.run(32);
  if (const uint32_t left = csr_read(b, INY_REG_ORPHAN_COUNT))
    FAIL(b, "cap %d: ORPHAN_COUNT %u after the late answers", cap, left);
  set_tick(b, 0);
  clear_log(b, f.log);
  return !b.fatal();
}

}  // namespace

bool body_weak_cap_wake(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_cap_wake");
  HostKnobs &k = b.host.knobs;
  const double write_latency = k.wr_lat_ns;
  k.wr_lat_ns = 10.0;  // ExtCmp 1 to 3 cycles after Fast_GO_WritePull
  k.extcmp_first = 0.0;
  set_weak_cap(b, 1);

  std::set<int64_t> reached, lost_at;
  int64_t delta = 4;
  int rounds = 0;
  for (; rounds < 80 && static_cast<int>(reached.size()) < 2 * kOffsetMost + 1; ++rounds) {
    int target = -kOffsetMost;
    while (reached.count(target) && target < kOffsetMost) ++target;
    int64_t offset = 0;
    bool lost = false;
    if (!cap_round(b, f, rng, rounds, target, &delta, &offset, &lost)) return false;
    if (offset >= -kOffsetMost && offset <= kOffsetMost) reached.insert(offset);
    if (lost) lost_at.insert(offset);
  }
  std::string lost_list;
  for (int64_t offset : lost_at) lost_list += " " + std::to_string(offset);
  printf("%s: %d rounds reached %zu of the %d ExtCmp offsets from -%d to +%d cycles, B lost at offsets:%s\n", g_test,
         rounds, reached.size(), 2 * kOffsetMost + 1, kOffsetMost, kOffsetMost, lost_list.empty() ? " none" : lost_list.c_str());
  clear_log(b, f.log);
  if (static_cast<int>(reached.size()) < 2 * kOffsetMost + 1)
    FAIL(b, "only %zu of the ExtCmp offsets were reached", reached.size());

  if (!orphan_cap(b, f, rng, 1, true) || !orphan_cap(b, f, rng, 2, true) || !orphan_cap(b, f, rng, 1, false))
    return false;
  set_weak_cap(b, 32);
  k.wr_lat_ns = write_latency;
  return wrap_up(b, f);
}

// SNOOP ANSWERS
// A lone snoop, back-to-back snoops over the four banks, a snoop that waits for an install while many others
// reuse the trackers around it, and a D2H Rsp held on offer across a link-down. Every snoop gets exactly one
// D2H Rsp, and none after recovery carries a UQID from before the link-down.
namespace {

// Every snoop accepted since `from` must have exactly one D2H Rsp. Returns the number of snoops.
int expect_one_answer(Bench &b, size_t from, const char *what) {
  const auto per = answers_per_snoop(b.host, from);
  int wrong = 0;
  for (const auto &entry : per)
    if (entry.second != 1 && wrong++ < 4)
      FAIL(b, "%s: snoop UQID %u got %d D2H Rsp messages", what, entry.first, entry.second);
  return static_cast<int>(per.size());
}

const LinkEvent *snoop_of(const HostModel &h, size_t from, uint64_t line) {
  return first_event(h, from, Link::H2dReq, line);
}

const LinkEvent *answer_of(const HostModel &h, size_t from, uint32_t uqid) {
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::D2hRsp && h.events[i].id == uqid) return &h.events[i];
  return nullptr;
}

const char *rsp_name(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "an unknown opcode";
}

bool cache_lines(Bench &b, const std::vector<uint64_t> &lines) {
  for (size_t k = 0; k < lines.size(); ++k)
    b.engines[k % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(k / kPorts % kAxiIds)));
  return b.run_until([&] { return all_idle(b); }, 20000, "the reads that cache the snooped lines");
}

}  // namespace

bool body_snoop_rsp_count(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "snoop_rsp_count");
  HostModel &h = b.host;
  constexpr int kLines = 32;
  std::vector<uint64_t> lines;
  for (int k = 0; k < kLines; ++k) lines.push_back(bank_line(0x50, k % 4, k / 4, 0));
  if (!cache_lines(b, lines)) return false;

  // (a) lone snoops of a cached line and of an uncached one
  for (uint64_t line : {lines[0], bank_line(0x50, 1, 60, 0)}) {
    const size_t from = h.events.size();
    h.snoop(line, iny::h2d_req::SnpData);
    if (!b.run_until([&] { return all_idle(b); }, 2000, "a lone snoop")) return false;
    const int snoops = expect_one_answer(b, from, "lone snoop");
    if (snoops != 1) FAIL(b, "lone snoop of line 0x%llx: %d snoops seen", static_cast<unsigned long long>(line), snoops);
  }

  // (b) back to back, each to the next bank, D2H Rsp ready high
  {
    const size_t from = h.events.size();
    for (int k = 0; k < kLines; ++k)
      h.snoop(lines[k], k % 3 == 0 ? iny::h2d_req::SnpInv : (k % 3 == 1 ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur));
    if (!b.run_until([&] { return all_idle(b); }, 4000, "the back-to-back snoops")) return false;
    const int snoops = expect_one_answer(b, from, "back-to-back snoops");
    uint64_t first_req = ~0ull, last_req = 0, first_rsp = ~0ull, last_rsp = 0, rsps = 0;
    for (size_t i = from; i < h.events.size(); ++i) {
      const LinkEvent &e = h.events[i];
      if (e.channel == Link::H2dReq) {
        first_req = std::min(first_req, e.cycle);
        last_req = std::max(last_req, e.cycle);
      } else if (e.channel == Link::D2hRsp) {
        first_rsp = std::min(first_rsp, e.cycle);
        last_rsp = std::max(last_rsp, e.cycle);
        ++rsps;
      }
    }
    printf("%s: %d back-to-back snoops accepted over cycles %llu to %llu, %llu D2H Rsp over cycles %llu to %llu\n",
           g_test, snoops, static_cast<unsigned long long>(first_req), static_cast<unsigned long long>(last_req),
           static_cast<unsigned long long>(rsps), static_cast<unsigned long long>(first_rsp),
           static_cast<unsigned long long>(last_rsp));
    if (snoops != kLines) FAIL(b, "back-to-back snoops: %d of %d seen", snoops, kLines);
    if (last_req - first_req != kLines - 1)
      FAIL(b, "back-to-back snoops took %llu cycles to be accepted, so they were not back to back",
           static_cast<unsigned long long>(last_req - first_req + 1));
  }

  // (c) a snoop waits for an install while other snoops reuse the trackers, then its install and a new snoop's
  // answer fall together
  constexpr uint64_t kDataHold = 1200;
  constexpr int kRounds = 11;
  for (int round = 0; round < kRounds; ++round) {
    const int offset = -16 + 2 * round;  // new snoop's transfer minus the held H2D Data's
    const uint64_t y = bank_line(0x51, round % 4, 16 + round, 0);
    const size_t from = h.events.size();
    h.knobs.go_delay = 0;
    h.knobs.data_delay = static_cast<int>(kDataHold);
    b.engines[round % kPorts]->push(read_burst(y, 5));
    if (!b.run_until([&] { return first_event(h, from, Link::H2dRsp, y, iny::h2d_rsp::GO) != nullptr; }, 3000,
                     "the GO of the read that the snoop waits for"))
      return false;
    h.knobs.go_delay = h.knobs.data_delay = -1;
    const uint64_t go = first_event(h, from, Link::H2dRsp, y, iny::h2d_rsp::GO)->cycle;
    b.run(16);
    if (!h.snoop(y, iny::h2d_req::SnpInv)) FAIL(b, "reuse round %d: the host could not snoop line 0x%llx", round,
                                                static_cast<unsigned long long>(y));
    const uint64_t data_at = go + kDataHold;
    int others = 0, next = round;
    while (b.cycle() + 40 < data_at && !b.fatal()) {
      if (b.cycle() % 3 == 0 && h.snoop(lines[next % kLines], iny::h2d_req::SnpCur)) ++others;
      ++next;
      b.step();
    }
    const int bank = round % 2 ? bank_of(y) : (bank_of(y) + 1) % 4;
    uint64_t z = 0;
    const uint64_t z_at = static_cast<uint64_t>(static_cast<int64_t>(data_at) + offset);
    b.run_until([&] { return b.cycle() >= z_at; }, 200, "the new snoop's cycle");
    for (int k = 0; k < kLines && !z; ++k) {
      const uint64_t line = lines[(round * 5 + k) % kLines];
      if (bank_of(line) == bank && h.snoop(line, iny::h2d_req::SnpData)) z = line;
    }
    if (!z) {
      FAIL(b, "reuse round %d: no line of bank %d was free for the new snoop", round, bank);
      return false;
    }
    if (!b.run_until([&] { return all_idle(b); }, 6000, "the waiting snoop and the new one")) {
      FAIL(b, "reuse round %d: a snoop was never answered", round);
      return false;
    }
    expect_one_answer(b, from, "snoop tracker reuse");
    const LinkEvent *data = first_event(h, from, Link::H2dData, y);
    const LinkEvent *wait_req = snoop_of(h, from, y);
    const LinkEvent *new_req = nullptr;
    for (size_t i = from; i < h.events.size(); ++i)
      if (h.events[i].channel == Link::H2dReq && h.events[i].line == z) new_req = &h.events[i];
    const LinkEvent *wait_rsp = wait_req ? answer_of(h, from, wait_req->id) : nullptr;
    const LinkEvent *new_rsp = new_req ? answer_of(h, from, new_req->id) : nullptr;
    if (!data || !wait_rsp || !new_rsp) {
      FAIL(b, "reuse round %d: missing H2D Data, or a D2H Rsp for the waiting or the new snoop", round);
      continue;
    }
    printf("%s: reuse round %d, %d other snoops while one waited, H2D Data at %llu, new snoop of bank %d at %+lld, "
           "answers at %+lld (waiting, %s) and %+lld (new)\n",
           g_test, round, others, static_cast<unsigned long long>(data->cycle), bank,
           static_cast<long long>(new_req->cycle - data->cycle),
           static_cast<long long>(wait_rsp->cycle - data->cycle),
           rsp_name(wait_rsp->opcode),
           static_cast<long long>(new_rsp->cycle - data->cycle));
    if (wait_rsp->cycle < data->cycle)
      FAIL(b, "reuse round %d: the snoop of line 0x%llx was answered at %llu, before the H2D Data of its GO at %llu",
           round, static_cast<unsigned long long>(y), static_cast<unsigned long long>(wait_rsp->cycle),
           static_cast<unsigned long long>(data->cycle));
  }

  // (d) a D2H Rsp on offer with ready low across a link-down
  for (int round = 0; round < 2; ++round) {
    const uint64_t v = bank_line(0x52, round, 5, 0);
    if (!cache_lines(b, {v})) return false;
    h.knobs.rsp_ready = 0.0;
    const size_t offer_from = h.events.size();
    h.snoop(v, iny::h2d_req::SnpInv);
    int shown = 0;
    if (!b.run_until([&] {
          shown = b.dut.top().d2h_rsp_valid ? shown + 1 : 0;
          return shown >= 8;
        }, 500, "a D2H Rsp on offer"))
      return false;
    // UQIDs of the snoops still open at the link-down. The host reuses UQIDs, so answered ones may come back.
    std::set<uint32_t> old;
    for (const auto &entry : answers_per_snoop(h, offer_from))
      if (entry.second == 0) old.insert(entry.first);
    const size_t down_from = h.events.size();
    const uint64_t down = b.cycle();
    b.set_link(false);
    if (round == 0) {
      b.run(4);
      if (!b.wait_recovery_done()) return false;
      b.run(8);
    } else {
      b.run(20);
    }
    b.set_link(true);
    if (!b.run_until([&] { return h.link_active(); }, 20000, "the activation")) return false;
    h.knobs.rsp_ready = 1.0;
    const size_t after = h.events.size();
    for (int k = 0; k < 16; ++k) h.snoop(lines[k], k % 2 ? iny::h2d_req::SnpInv : iny::h2d_req::SnpData);
    h.snoop(v, iny::h2d_req::SnpData);
    if (!b.run_until([&] { return all_idle(b); }, 4000, "the snoops after recovery")) return false;
    int stale = 0, fresh_answers = 0;
    for (size_t i = down_from; i < h.events.size(); ++i) {
      const LinkEvent &e = h.events[i];
      if (e.channel != Link::D2hRsp) continue;
      if (old.count(e.id) && stale++ < 4)
        FAIL(b, "link-down round %d: D2H Rsp at %llu carries UQID %u of a snoop from before the link-down at %llu",
             round, static_cast<unsigned long long>(e.cycle), e.id, static_cast<unsigned long long>(down));
      fresh_answers += !old.count(e.id);
    }
    const int snoops = expect_one_answer(b, after, "snoops after recovery");
    printf("%s: link-down round %d at %llu with a D2H Rsp on offer for UQID %s, link_up high %s, %d snoops after "
           "recovery, %d answers, %d with the old UQID\n",
           g_test, round, static_cast<unsigned long long>(down), old.size() == 1 ? std::to_string(*old.begin()).c_str() : "?",
           round ? "during the sweep" : "after the sweep", snoops, fresh_answers, stale);
    if (old.size() != 1) FAIL(b, "link-down round %d: %zu snoops open at the link-down, expected one", round, old.size());
    if (snoops != 17) FAIL(b, "link-down round %d: %d of 17 snoops after recovery seen", round, snoops);
  }
  return wrap_up(b, f);
}

// FREE READ TRACKER AFTER A HOLD
// A read of bank 1 waits for its answer while bank 0 is idle. An illegal H2D Rsp names the bank 1 tracker, and
// read misses to bank 0 reach port 0 in every cycle from 3 before to 6 after it. Every read completes, the message
// is logged against the waiting read, and that read completes once answered.
bool body_read_tracker_after_hold(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "read_tracker_after_hold");
  HostModel &h = b.host;
  AxiEngine &port = *b.engines[0];
  const uint64_t held = bank_line(0x53, 1, 3, 0);
  h.knobs.hold_answers = true;
  const size_t from = h.events.size();
  b.engines[3]->push(read_burst(held, 15));
  const LinkEvent *request = nullptr;
  if (!wait_request(b, from, held, &request, 3000, "the bank 1 read")) return false;
  const uint32_t cqid = request->id;
  b.run(8);
  h.knobs.hold_answers = false;

  const uint32_t opcodes[] = {iny::h2d_rsp::WritePull, iny::h2d_rsp::ExtCmp, iny::h2d_rsp::GO_WritePull,
                              iny::h2d_rsp::Fast_GO_WritePull, 7};
  constexpr int kReads = 10;
  constexpr int kBefore = 3;
  int round = 0, earliest = 0, latest = 0;
  for (uint32_t opcode : opcodes) {
    for (int shift = -2; shift <= 2; ++shift, ++round) {
      const size_t ops_from = f.probe.ops.size(), events_from = h.events.size();
      for (int k = 0; k < kReads + 4; ++k) {
        if (k < kReads) {
          const int n = round * kReads + k;
          port.push(read_burst(bank_line(0x54, 0, n % 64, n / 64), static_cast<uint8_t>(k)));
        }
        if (k == kBefore + shift) h.send_raw_rsp(opcode, cqid, iny::go_state::I, 0x300);
        b.step();
      }
      if (!b.run_until([&] { return f.probe.ops.size() - ops_from == kReads && f.probe.answered(ops_from) == kReads; },
                       3000, "the bank 0 reads around the illegal message")) {
        FAIL(b, "round %d (opcode %u, shift %d): %zu of %d bank 0 reads completed", round, opcode, shift,
             f.probe.answered(ops_from), kReads);
        return false;
      }
      const LinkEvent *message = first_event(h, events_from, Link::H2dRsp, held, static_cast<int>(opcode));
      if (!message) {
        FAIL(b, "round %d: the illegal message was not seen on H2D Rsp", round);
        return false;
      }
      f.log.event(err_class::IllegalMessage, message->cycle, cqid, false, held);
      for (size_t i = ops_from; i < f.probe.ops.size(); ++i) {
        const Op &op = f.probe.ops[i];
        const int offset = static_cast<int>(static_cast<int64_t>(op.accept) - static_cast<int64_t>(message->cycle));
        earliest = std::min(earliest, offset);
        latest = std::max(latest, offset);
        if (op.resp != iny::axi_resp::OKAY)
          FAIL(b, "round %d: bank 0 read of line 0x%llx accepted %+d cycles from the illegal message answered SLVERR",
               round, static_cast<unsigned long long>(op.line), offset);
      }
    }
  }
  printf("%s: %d illegal messages for read CQID %u, bank 0 reads accepted from %+d to %+d cycles around them\n",
         g_test, round, cqid, earliest, latest);
  if (earliest > -kBefore || latest < kReads - kBefore - 1)
    FAIL(b, "the bank 0 reads did not cover %d cycles before to %d after the illegal message", kBefore,
         kReads - kBefore - 1);
  b.run(32);
  expect_log(b, g_test, f.log, "after the illegal messages");

  h.release_answer(held, b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the held bank 1 read")) return false;
  const Op *op = f.probe.find(false, held);
  if (!op || op->resp != iny::axi_resp::OKAY)
    FAIL(b, "the bank 1 read named by the illegal messages did not complete with OKAY");
  return wrap_up(b, f);
}
