#include "iny_round_directed.h"

#include <algorithm>
#include <array>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "iny_dcoh_regs.h"
#include "iny_directed_log.h"
#include "iny_log_model.h"
#include "iny_traffic.h"

namespace {

using directed::events_of;
using directed::first_event;
using directed::Op;
using directed::OpProbe;
using directed::set_ordered;
using directed::set_weak_cap;
using iny::ErrorLogModel;
namespace err_class = iny::err_class;

const char *g_test = "round";

#define FAIL(b, ...) errors().fail((b).cycle(), g_test, __VA_ARGS__)

using Bytes = std::array<uint8_t, kLineBytes>;

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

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

bool same_bytes(const uint8_t *seen, const Bytes &want, uint64_t mask = ~0ull) {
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

AxiBurst write_of(Rng &rng, uint64_t line, uint8_t id, uint32_t cls, bool partial = false) {
  AxiBurst burst = line_burst(rng, true, line, 1, id, static_cast<uint8_t>(cls));
  if (partial) burst.beats[0].strb = partial_mask(rng);
  return burst;
}

// STEPS
struct Frame {
  OpProbe probe;
  ErrorLogModel log;
};

void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = false;
  b.host.release_answers(b.cycle());
}

bool settle(Bench &b, uint64_t limit, const char *what) {
  return b.run_until([&] { return all_idle(b); }, limit, what);
}

void begin(Bench &b, Frame &f, const char *name) {
  g_test = name;
  b.host.clear_faults();
  f.probe.attach(b);
  csr_write(b, INY_REG_IRQ_ENABLE, INY_IRQ_MASK);
  clear_log(b, f.log);
}

// Leaves the block as the common end of a scenario expects it: no holds, default settings and an empty log.
bool wrap_up(Bench &b, Frame &f) {
  if (b.fatal()) return false;
  release_all(b);
  settle(b, 60000, "the end of the test");
  expect_log(b, g_test, f.log, "at the end");
  if (b.csr.timeout_tick) set_tick(b, 0);
  if (b.csr.weak_write_cap != 32) set_weak_cap(b, 32);
  for (int p = 0; p < kPorts; ++p)
    if (b.csr.ordered_mask[p]) set_ordered(b, p, 0);
  clear_log(b, f.log);
  OpProbe::detach(b);
  return !b.fatal();
}

// Every operation since `from` must be answered with OKAY.
void expect_okay(Bench &b, const Frame &f, size_t from, const char *when) {
  for (size_t i = from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (op.answered && op.resp == iny::axi_resp::OKAY) continue;
    FAIL(b, "%s: %s of line 0x%llx on port %d ID %u %s", when, op.write ? "write" : "read", ull(op.line), op.port,
         op.id, op.answered ? "answered SLVERR" : "never answered");
  }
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

// Offsets reached, printed at the end of a scenario.
struct Span {
  int64_t low = INT64_MAX, high = INT64_MIN;
  void add(int64_t v) {
    low = std::min(low, v);
    high = std::max(high, v);
  }
};

// WEAK-WRITE CAP AT THE PORTS
// A weak request issued at cycle t holds its tracker at t, and so does every other weak request issued no later
// than t whose last expected H2D Rsp transferred at t or later. All of them were allocated by t, so their
// number is a lower bound of the weak trackers busy at t and must not exceed the cap in force.
struct WeakRequest {
  uint32_t cqid = 0;
  uint64_t line = 0;
  uint64_t issued = 0;
  uint64_t last = 0;  // last expected H2D Rsp, or ~0 while one is missing
  bool fast_go = false, ext_cmp = false;
};

std::vector<WeakRequest> weak_requests(const HostModel &h, size_t from) {
  std::vector<WeakRequest> list;
  std::unordered_map<uint32_t, size_t> open;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && (e.opcode == iny::d2h_req::WOWrInv || e.opcode == iny::d2h_req::WOWrInvF)) {
      WeakRequest r;
      r.cqid = e.id;
      r.line = e.line;
      r.issued = e.cycle;
      r.last = ~0ull;
      open[e.id] = list.size();
      list.push_back(r);
    } else if (e.channel == Link::H2dRsp && open.count(e.id)) {
      WeakRequest &r = list[open[e.id]];
      r.fast_go = r.fast_go || e.opcode == iny::h2d_rsp::Fast_GO_WritePull;
      r.ext_cmp = r.ext_cmp || e.opcode == iny::h2d_rsp::ExtCmp;
      if ((r.fast_go && r.ext_cmp) || e.opcode == iny::h2d_rsp::GO_ERR_WritePull) {
        r.last = e.cycle;
        open.erase(e.id);
      }
    }
  }
  return list;
}

// Returns the most weak trackers found busy at once; the cap of a request comes from cap_at(issue cycle).
template <typename CapAt>
int check_weak_cap(Bench &b, const std::vector<WeakRequest> &list, CapAt cap_at, const char *when) {
  int most = 0;
  for (size_t n = 0; n < list.size(); ++n) {
    const WeakRequest &r = list[n];
    int busy = 1;
    for (size_t m = 0; m < list.size(); ++m)
      if (m != n && list[m].issued <= r.issued && list[m].last >= r.issued) ++busy;
    most = std::max(most, busy);
    const int cap = cap_at(r.issued);
    if (busy > cap)
      FAIL(b, "%s: weak request of line 0x%llx (CQID %u) issued at cycle %llu with %d weak trackers busy, "
           "WEAK_WRITE_CAP %d",
           when, ull(r.line), r.cqid, ull(r.issued), busy, cap);
  }
  return most;
}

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

// FIRST-ERROR TIES
// The H2D input passes its events to the log one a cycle, in the order the messages were accepted, and messages of
// one cycle in the order H2D Rsp lane 0, lane 1, H2D Data. The record therefore takes the message accepted first,
// whatever the classes. The model sees each event at its transfer cycle times four plus its place in that order.
constexpr uint64_t kGroupTie = 0xA9;

enum TieKind : int { kTieFreeFree, kTieFreeDrop, kTieDropFree, kTieRspData, kTieKinds };

const char *tie_kind_name(int kind) {
  static const char *names[] = {"free CQIDs on both lanes", "free CQID on lane 0, illegal drop on lane 1",
                                "illegal drop on lane 0, free CQID on lane 1", "free CQIDs on lane 0 and H2D Data"};
  return names[kind];
}

uint64_t arrival(uint64_t cycle, int place) { return cycle * 4 + static_cast<uint64_t>(place); }

// Returns whether the two messages met in one cycle.
bool tie_round(Bench &b, Frame &f, Rng &rng, int round, int kind, bool *met) {
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  h.knobs.h2d_rsp_stall = h.knobs.h2d_data_stall = 0.0;

  // a busy RdAny for the drops
  uint32_t busy = 0;
  uint64_t busy_line = 0;
  const size_t ops_from = f.probe.ops.size();
  if (kind == kTieFreeDrop || kind == kTieDropFree) {
    busy_line = bank_line(kGroupTie, round % 4, 24 + round, 0);
    const size_t from = h.events.size();
    h.knobs.hold_answers = true;
    b.engines[round % kPorts]->push(read_burst(busy_line, 11));
    const LinkEvent *request = nullptr;
    if (!b.run_until([&] { return (request = first_event(h, from, Link::D2hReq, busy_line)) != nullptr; }, 3000,
                     "the held RdAny"))
      return false;
    busy = request->id;
  }
  const uint32_t free_a = (busy + 64 + static_cast<uint32_t>(rng.below(64))) % iny::kCqidReadEnd;
  const uint32_t free_b = iny::kCqidWriteBase + static_cast<uint32_t>(rng.below(68));

  b.run(40);
  clear_log(b, f.log);
  const size_t from = h.events.size();
  struct Sent {
    uint32_t cqid;
    int cls;
    uint64_t line;
    Link channel;
  };
  std::vector<Sent> sent;
  switch (kind) {
    case kTieFreeFree: {
      const bool low_first = (round / kTieKinds) & 1;
      const uint32_t first = low_first ? free_a : free_b, second = low_first ? free_b : free_a;
      h.send_raw_rsp(iny::h2d_rsp::GO, first, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, second, iny::go_state::I, 0);
      sent = {{first, err_class::IllegalMessage, 0, Link::H2dRsp}, {second, err_class::IllegalMessage, 0, Link::H2dRsp}};
      break;
    }
    case kTieFreeDrop:
      h.send_raw_rsp(iny::h2d_rsp::ExtCmp, free_b, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, busy, iny::go_state::I, 0);
      sent = {{free_b, err_class::IllegalMessage, 0, Link::H2dRsp}, {busy, err_class::IllegalDrop, busy_line, Link::H2dRsp}};
      break;
    case kTieDropFree:
      h.send_raw_rsp(iny::h2d_rsp::GO_WritePull_Drop, busy, iny::go_state::I, 0);
      h.send_raw_rsp(iny::h2d_rsp::GO, free_a, iny::go_state::S, 0);
      sent = {{busy, err_class::IllegalDrop, busy_line, Link::H2dRsp}, {free_a, err_class::IllegalMessage, 0, Link::H2dRsp}};
      break;
    default: {
      uint8_t junk[kLineBytes];
      for (int i = 0; i < kLineBytes; ++i) junk[i] = static_cast<uint8_t>(rng.next());
      h.send_raw_data(free_a, junk, false);
      h.send_raw_rsp(iny::h2d_rsp::GO, free_b, iny::go_state::E, 0);
      sent = {{free_b, err_class::IllegalMessage, 0, Link::H2dRsp}, {free_a, err_class::IllegalMessage, 0, Link::H2dData}};
      break;
    }
  }
  if (!b.run_until([&] { return h.events.size() >= from + 2; }, 200, "the two messages")) return false;

  // the order of acceptance at the ports
  std::vector<std::pair<uint64_t, size_t>> order;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    for (size_t n = 0; n < sent.size(); ++n)
      if (e.channel == sent[n].channel && e.id == sent[n].cqid) order.push_back({e.cycle, n});
  }
  if (order.size() != 2) {
    FAIL(b, "tie round %d (%s): %zu of the two messages seen", round, tie_kind_name(kind), order.size());
    return false;
  }
  *met = order[0].first == order[1].first;
  for (size_t k = 0; k < order.size(); ++k) {
    const Sent &m = sent[order[k].second];
    // lane 0 before lane 1, and H2D Rsp before H2D Data, in one cycle
    const int place = static_cast<int>(order[k].second);
    f.log.event(m.cls, arrival(order[k].first, place), m.cqid, false, m.line, iny::err_source::H2dInput);
  }
  b.run(40);
  const std::string when = "tie round " + std::to_string(round) + ", " + tie_kind_name(kind) +
                           (*met ? ", one cycle" : ", two cycles");
  expect_log(b, g_test, f.log, when.c_str());

  // the drop changed nothing, so the held RdAny completes
  release_all(b);
  if (!settle(b, 20000, "the held read")) return false;
  expect_okay(b, f, ops_from, when.c_str());
  return !b.fatal();
}

// TIMEOUTS ON ONE TICK
// Trackers allocated while TIMEOUT_TICK is 0 keep age 0, so all of them time out on the first eighth tick once it is
// written. A part of the first batch is answered before the second batch is issued, so the second batch reuses
// freed CQIDs and the CQID order differs from the allocation order.
constexpr uint64_t kGroupTick = 0xAA;

struct Issued {
  int port;
  AxiBurst burst;
};

struct TickCase {
  const char *what;
  uint64_t source;
  uint32_t tick;
  bool writes_only;  // the host answers reads and holds write-tracker requests
  std::vector<Issued> first;
  int retire = 0;
  std::vector<Issued> second;
};

struct TickResult {
  int held = 0;
  int on_tick = 0;
  uint32_t recorded = 0;
  uint32_t expected = 0;
};

int g_serial = 0;

// A line no earlier step has touched.
uint64_t fresh_line(int bank) {
  const int n = g_serial++;
  return bank_line(kGroupTick, bank, n % 64, 1 + n / 64);
}

uint64_t line_of(const Issued &op) { return op.burst.addr >> 6; }

uint32_t first_id(const iny::LogRegisters &r) {
  return (r.first_class & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
}

bool wait_requests(Bench &b, size_t from, const std::vector<Issued> &ops, const char *what) {
  return b.run_until([&] {
    for (const Issued &op : ops)
      if (!first_event(b.host, from, Link::D2hReq, line_of(op))) return false;
    return true;
  },
                     4000, what);
}

// Operations since `from` on the given lines, answered SLVERR within half a tick of the first such answer.
int count_on_tick(Bench &b, const Frame &f, size_t from, const std::vector<uint64_t> &lines, bool write,
                  uint32_t tick, const char *what) {
  uint64_t first = ~0ull;
  std::vector<const Op *> ops;
  for (uint64_t line : lines) {
    const Op *op = f.probe.find(write, line, from);
    if (!op || !op->answered || op->resp != iny::axi_resp::SLVERR) {
      FAIL(b, "%s: operation on line 0x%llx %s", what, ull(line),
           !op || !op->answered ? "not answered" : "answered OKAY, expected SLVERR from its timeout");
      continue;
    }
    ops.push_back(op);
    first = std::min(first, op->answer);
  }
  int n = 0;
  for (const Op *op : ops) n += op->answer - first < tick / 2;
  return n;
}

void report_tick(Bench &b, const char *what, const TickResult &r, const std::vector<iny::Expired> &order) {
  constexpr size_t kShown = 12;
  std::string cqids;
  for (size_t n = 0; n < order.size() && n < kShown; ++n)
    cqids += (n ? " " : "") + (order[n].bound ? std::to_string(order[n].cqid) : std::string("unbound"));
  if (order.size() > kShown) cqids += " and " + std::to_string(order.size() - kShown) + " more";
  printf("%s: %s: %d of %d trackers timed out on one tick (logged order %s), ERR_FIRST ID %u, expected %u\n",
         g_test, what, r.on_tick, r.held, cqids.c_str(), r.recorded, r.expected);
  if (r.on_tick < r.held) FAIL(b, "%s: %d of %d trackers timed out on one tick", what, r.on_tick, r.held);
  if (r.on_tick < 2) FAIL(b, "%s: fewer than two trackers timed out on one tick, so no tie was checked", what);
}

bool tick_case(Bench &b, Frame &f, Rng &rng, const TickCase &c, TickResult *out) {
  HostModel &h = b.host;
  const bool write = c.first.front().burst.write;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  (c.writes_only ? h.knobs.hold_writes : h.knobs.hold_answers) = true;

  // first batch, then a part of it answered
  for (const Issued &op : c.first) b.engines[op.port]->push(op.burst);
  if (!wait_requests(b, from, c.first, "the first batch of requests")) return false;
  std::vector<Issued> held = c.first;
  std::vector<uint64_t> retired;
  for (int n = 0; n < c.retire; ++n) {
    // the lowest CQID goes first, so a tracker of the second batch is likely to take it
    size_t pick = rng.below(held.size());
    if (n == 0)
      for (size_t k = 0; k < held.size(); ++k)
        if (first_event(h, from, Link::D2hReq, line_of(held[k]))->id <
            first_event(h, from, Link::D2hReq, line_of(held[pick]))->id)
          pick = k;
    retired.push_back(line_of(held[pick]));
    h.release_answer(retired.back(), b.cycle());
    held.erase(held.begin() + static_cast<std::ptrdiff_t>(pick));
  }
  if (!b.run_until([&] {
        for (uint64_t line : retired) {
          const Op *op = f.probe.find(write, line, ops_from);
          if (!op || !op->answered) return false;
        }
        return true;
      },
                   6000, "the answered part of the first batch"))
    return false;
  for (uint64_t line : retired) {
    const Op *op = f.probe.find(write, line, ops_from);
    if (op->resp != iny::axi_resp::OKAY)
      FAIL(b, "%s: answered operation on line 0x%llx failed", c.what, ull(line));
  }

  // second batch
  b.run(32);
  const size_t second_from = h.events.size();
  for (const Issued &op : c.second) b.engines[op.port]->push(op.burst);
  if (!wait_requests(b, second_from, c.second, "the second batch of requests")) return false;
  held.insert(held.end(), c.second.begin(), c.second.end());

  // the tick
  b.run(200);
  clear_log(b, f.log);
  set_tick(b, c.tick);
  const uint64_t ticking = b.cycle();
  std::vector<uint64_t> lines;
  for (const Issued &op : held) lines.push_back(line_of(op));
  if (!b.run_until([&] {
        for (uint64_t line : lines) {
          const Op *op = f.probe.find(write, line, ops_from);
          if (!op || !op->answered) return false;
        }
        return true;
      },
                   9 * c.tick + 600, "the timeouts"))
    return false;
  set_tick(b, 0);
  b.run(40);

  std::vector<iny::Expired> trackers;
  for (uint64_t line : lines) {
    const LinkEvent *request = first_event(h, from, Link::D2hReq, line);
    trackers.push_back({request->id, true, line});
  }
  const std::vector<iny::Expired> order = f.log.tick_timeouts(c.source, ticking, trackers);
  f.log.orphaned(static_cast<int>(trackers.size()));
  out->held = static_cast<int>(trackers.size());
  out->on_tick = count_on_tick(b, f, ops_from, lines, write, c.tick, c.what);
  out->expected = order.front().cqid;
  out->recorded = first_id(read_log(b));
  report_tick(b, c.what, *out, order);
  expect_log(b, g_test, f.log, c.what);

  // the late answers free the orphans
  clear_log(b, f.log);
  release_all(b);
  if (!settle(b, 20000, "the late answers")) return false;
  b.run(32);
  f.log.orphan_freed(static_cast<int>(trackers.size()));
  expect_log(b, g_test, f.log, (std::string(c.what) + ", after the late answers").c_str());
  return !b.fatal();
}

// Two to four banks take one to three read misses each. The CQIDs of one tick then span the banks and several
// trackers of one bank.
TickCase read_case(Rng &rng) {
  TickCase c{"read trackers", iny::err_source::ReadTrackers, 300, false, {}, 0, {}};
  std::vector<int> banks = {0, 1, 2, 3};
  for (int n = 3; n > 0; --n) std::swap(banks[n], banks[rng.below(n + 1)]);
  banks.resize(2 + rng.below(3));
  int n = 0;
  auto add = [&](std::vector<Issued> &batch, int bank) {
    batch.push_back({n % kPorts, read_burst(fresh_line(bank), static_cast<uint8_t>(4 + n / kPorts))});
    ++n;
  };
  for (int bank : banks)
    for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.first, bank);
  c.retire = static_cast<int>(rng.below(c.first.size()));
  for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.second, banks[rng.below(banks.size())]);
  return c;
}

// Three or four CLFlush writes of lines in I, one or two of them answered, then as many more as there are free
// CLFlush trackers.
TickCase clflush_case(Rng &rng) {
  TickCase c{"CLFlush trackers", iny::err_source::ClflushTrackers, 300, false, {}, 0, {}};
  const int first = 3 + static_cast<int>(rng.below(2));
  for (int n = 0; n < first; ++n)
    c.first.push_back({n % kPorts, write_of(rng, fresh_line(static_cast<int>(rng.below(4))), 8,
                                            iny::write_class::Flush)});
  c.retire = 1 + static_cast<int>(rng.below(2));
  const int second = 1 + static_cast<int>(rng.below(4 - first + c.retire));
  for (int n = 0; n < second; ++n)
    c.second.push_back({(first + n) % kPorts, write_of(rng, fresh_line(static_cast<int>(rng.below(4))), 9,
                                                       iny::write_class::Flush)});
  return c;
}

// Three to six strong and weak writes, full and partial, some of them answered, then one to three more.
TickCase write_case(Rng &rng) {
  TickCase c{"write trackers", iny::err_source::WriteTrackers, 512, true, {}, 0, {}};
  int n = 0;
  auto add = [&](std::vector<Issued> &batch) {
    const uint32_t cls = rng.below(2) ? iny::write_class::Strong : iny::write_class::Weak;
    const uint64_t line = fresh_line(static_cast<int>(rng.below(4)));
    batch.push_back({n % kPorts, write_of(rng, line, static_cast<uint8_t>(n / kPorts), cls, rng.below(2) != 0)});
    ++n;
  };
  for (int k = 3 + static_cast<int>(rng.below(4)); k > 0; --k) add(c.first);
  c.retire = 1 + static_cast<int>(rng.below(c.first.size() - 1));
  for (int k = 1 + static_cast<int>(rng.below(3)); k > 0; --k) add(c.second);
  return c;
}

// BOUND AND UNBOUND WRITE TRACKERS
// Full strong writes beyond the 64 write CQIDs leave trackers that hold no CQID. The host holds every write
// answer, so the 64 bound ones stay bound.
constexpr uint32_t kWriteTick = 1024;
constexpr int kWriteCqids = 64;

uint64_t w_beats(const Bench &b) {
  uint64_t w = 0;
  for (const auto &engine : b.engines) w += engine->stats.w;
  return w;
}

// Pushes full strong writes and waits for every W beat and the allocation allowance after it.
bool push_strong(Bench &b, Rng &rng, int count, std::vector<uint64_t> *lines) {
  const uint64_t before = w_beats(b);
  for (int n = 0; n < count; ++n) {
    lines->push_back(fresh_line((n / kPorts) % 4));
    const uint8_t id = static_cast<uint8_t>((n / kPorts) % kAxiIds);
    b.engines[n % kPorts]->push(write_of(rng, lines->back(), id, iny::write_class::Strong));
  }
  if (!b.run_until([&] { return w_beats(b) >= before + static_cast<uint64_t>(count); }, 6000, "the W beats"))
    return false;
  b.run(200);
  return true;
}

bool all_answered(const Frame &f, size_t from, const std::vector<uint64_t> &lines) {
  for (uint64_t line : lines) {
    const Op *op = f.probe.find(true, line, from);
    if (!op || !op->answered) return false;
  }
  return true;
}

// Eight strong writes, four of them answered, so the writes pushed next take the freed CQIDs out of order. The
// four still held are added to the lines.
bool churn_strong(Bench &b, Frame &f, Rng &rng, std::vector<uint64_t> *lines) {
  HostModel &h = b.host;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> pushed;
  if (!push_strong(b, rng, 8, &pushed)) return false;
  if (!b.run_until([&] {
        for (uint64_t line : pushed)
          if (!first_event(h, from, Link::D2hReq, line)) return false;
        return true;
      },
                   4000, "the eight write requests"))
    return false;
  std::vector<uint64_t> answered;
  for (int n = 0; n < 4; ++n) {
    const size_t pick = rng.below(pushed.size());
    answered.push_back(pushed[pick]);
    h.release_answer(pushed[pick], b.cycle());
    pushed.erase(pushed.begin() + static_cast<std::ptrdiff_t>(pick));
  }
  if (!b.run_until([&] { return all_answered(f, ops_from, answered); }, 6000, "the four answered writes"))
    return false;
  lines->insert(lines->end(), pushed.begin(), pushed.end());
  b.run(32);
  return true;
}

size_t with_request(const HostModel &h, size_t from, const std::vector<uint64_t> &lines) {
  size_t n = 0;
  for (uint64_t line : lines) n += first_event(h, from, Link::D2hReq, line) != nullptr;
  return n;
}

std::vector<iny::Expired> expired_writes(const HostModel &h, size_t from, const std::vector<uint64_t> &lines) {
  std::vector<iny::Expired> list;
  for (uint64_t line : lines) {
    const LinkEvent *request = first_event(h, from, Link::D2hReq, line);
    list.push_back({request ? request->id : 0, request != nullptr, line});
  }
  return list;
}

// The held requests are answered, every unbound tracker then takes a CQID and sends its request once, and the
// orphans leave ORPHAN_COUNT.
bool free_writes(Bench &b, Frame &f, const std::vector<uint64_t> &unbound, int orphans, const char *what) {
  HostModel &h = b.host;
  clear_log(b, f.log);
  const size_t late_from = h.events.size();
  release_all(b);
  if (!settle(b, 60000, "the late write answers")) return false;
  b.run(32);
  for (uint64_t line : unbound) {
    const size_t sent = events_of(h, late_from, Link::D2hReq, line, iny::d2h_req::ItoMWr).size();
    if (sent != 1) FAIL(b, "%s: timed-out write without a CQID on line 0x%llx sent %zu requests once CQIDs were free",
                        what, ull(line), sent);
  }
  f.log.orphan_freed(orphans);
  expect_log(b, g_test, f.log, (std::string(what) + ", after the late answers").c_str());
  return !b.fatal();
}

// 64 bound and 4 to 8 unbound write trackers time out on one tick. The lowest bound CQID is recorded.
bool mixed_tick(Bench &b, Frame &f, Rng &rng, TickResult *out) {
  HostModel &h = b.host;
  const char *what = "bound and unbound write trackers";
  h.knobs.hold_writes = true;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> lines;
  if (!churn_strong(b, f, rng, &lines) ||
      !push_strong(b, rng, kWriteCqids + static_cast<int>(rng.below(5)), &lines))
    return false;
  if (!b.run_until([&] { return with_request(h, from, lines) >= static_cast<size_t>(kWriteCqids); }, 4000,
                   "the 64 write requests"))
    return false;
  b.run(100);
  const std::vector<iny::Expired> trackers = expired_writes(h, from, lines);
  std::vector<uint64_t> unbound;
  for (const iny::Expired &t : trackers)
    if (!t.bound) unbound.push_back(t.line);
  if (lines.size() - unbound.size() != static_cast<size_t>(kWriteCqids))
    FAIL(b, "%s: %zu of %zu strong writes sent a request, expected %d", what, lines.size() - unbound.size(),
         lines.size(), kWriteCqids);

  clear_log(b, f.log);
  set_tick(b, kWriteTick);
  const uint64_t ticking = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, lines); }, 9 * kWriteTick + 800, "the write timeouts"))
    return false;
  set_tick(b, 0);
  b.run(40);

  const std::vector<iny::Expired> order = f.log.tick_timeouts(iny::err_source::WriteTrackers, ticking, trackers);
  f.log.orphaned(static_cast<int>(trackers.size()));
  out->held = static_cast<int>(trackers.size());
  out->on_tick = count_on_tick(b, f, ops_from, lines, true, kWriteTick, what);
  out->expected = order.front().bound ? order.front().cqid : iny::kUnboundId;
  out->recorded = first_id(read_log(b));
  report_tick(b, what, *out, order);
  expect_log(b, g_test, f.log, what);
  return free_writes(b, f, unbound, out->held, what);
}

// 64 bound trackers are aged four or five ticks before 2 to 6 unbound ones are allocated, so the bound ones time
// out three or four ticks ahead of the unbound ones. The second tick has only unbound trackers, and records
// ID 4095 with the line of one of them.
bool unbound_tick(Bench &b, Frame &f, Rng &rng, TickResult *bound_out, TickResult *unbound_out) {
  HostModel &h = b.host;
  h.knobs.hold_writes = true;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  std::vector<uint64_t> bound_lines, unbound_lines;
  if (!churn_strong(b, f, rng, &bound_lines) || !push_strong(b, rng, kWriteCqids - 4, &bound_lines)) return false;
  if (!b.run_until([&] { return with_request(h, from, bound_lines) == bound_lines.size(); }, 4000,
                   "the 64 write requests"))
    return false;
  set_tick(b, kWriteTick);
  b.run(4 * kWriteTick + kWriteTick / 2);
  set_tick(b, 0);
  if (!push_strong(b, rng, 2 + static_cast<int>(rng.below(5)), &unbound_lines)) return false;
  if (with_request(h, from, unbound_lines) != 0)
    FAIL(b, "a strong write sent its request while every write CQID was held");

  // the bound trackers
  const char *bound_what = "bound write trackers aged ahead";
  clear_log(b, f.log);
  set_tick(b, kWriteTick);
  const uint64_t ticking = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, bound_lines); }, 5 * kWriteTick + 800,
                   "the timeouts of the bound writes"))
    return false;
  b.run(40);
  for (uint64_t line : unbound_lines)
    if (const Op *op = f.probe.find(true, line, ops_from); op && op->answered)
      FAIL(b, "write to line 0x%llx without a CQID timed out with the aged trackers", ull(line));
  const std::vector<iny::Expired> bound = expired_writes(h, from, bound_lines);
  const std::vector<iny::Expired> order = f.log.tick_timeouts(iny::err_source::WriteTrackers, ticking, bound);
  f.log.orphaned(static_cast<int>(bound.size()));
  bound_out->held = static_cast<int>(bound.size());
  bound_out->on_tick = count_on_tick(b, f, ops_from, bound_lines, true, kWriteTick, bound_what);
  bound_out->expected = order.front().cqid;
  bound_out->recorded = first_id(read_log(b));
  report_tick(b, bound_what, *bound_out, order);
  expect_log(b, g_test, f.log, bound_what);

  // the unbound trackers, on a later tick
  const char *unbound_what = "unbound write trackers";
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  f.log.clear_first();
  const uint64_t later = b.cycle();
  if (!b.run_until([&] { return all_answered(f, ops_from, unbound_lines); }, 6 * kWriteTick + 800,
                   "the timeouts of the unbound writes"))
    return false;
  set_tick(b, 0);
  b.run(40);
  std::vector<iny::Expired> unbound;
  for (uint64_t line : unbound_lines) unbound.push_back({0, false, line});
  f.log.orphaned(static_cast<int>(unbound.size()));

  // the order among unbound trackers is not specified, so any of them may be recorded
  const iny::LogRegisters seen = read_log(b);
  std::vector<iny::ErrorLogModel> candidates;
  std::vector<iny::Expired> logged;
  for (size_t k = 0; k < unbound.size(); ++k) {
    std::vector<iny::Expired> rotated = unbound;
    std::rotate(rotated.begin(), rotated.begin() + static_cast<std::ptrdiff_t>(k), rotated.end());
    candidates.push_back(f.log);
    logged = candidates.back().tick_timeouts(iny::err_source::WriteTrackers, later, rotated);
  }
  unbound_out->held = static_cast<int>(unbound.size());
  unbound_out->on_tick = count_on_tick(b, f, ops_from, unbound_lines, true, kWriteTick, unbound_what);
  unbound_out->expected = iny::kUnboundId;
  unbound_out->recorded = first_id(seen);
  report_tick(b, unbound_what, *unbound_out, logged);
  bool matched = false;
  for (size_t k = 0; k < candidates.size() && !matched; ++k)
    if (!iny::ErrorLogModel::differs(candidates[k].registers(), seen, nullptr)) {
      matched = true;
      f.log = candidates[k];
    }
  if (!matched) {
    FAIL(b, "%s: the log matches none of the %zu unbound trackers", unbound_what, unbound.size());
    print_log(g_test, "expected one of", candidates[0].registers());
    print_log(g_test, "seen", seen);
    f.log = candidates[0];
  }
  return free_writes(b, f, unbound_lines, bound_out->held + unbound_out->held, unbound_what);
}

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

// WEAK WRITES AT SMALL CAPS
constexpr uint64_t kGroupFence = 0xC0;
constexpr int kPackets = 8;
constexpr uint8_t kDescriptorId = 15;

struct FenceStats {
  int rounds = 0;
  Span gap;  // descriptor request minus the last packet answer
  int most_busy[4] = {};
};

// Port p writes eight weak full lines (two per bank, IDs 0 to 7) and then a full strong descriptor on ordered ID
// 15. With `lowered` nonzero the packets are held at the host until `cap` have been issued, and the cap is then
// written down to `lowered`. Every write completes with OKAY and its data reaches the host, the descriptor's
// request follows the last answer of every packet, and no weak request is issued beyond the cap in force.
bool fence_round(Bench &b, Frame &f, Rng &rng, int round, int cap, int lowered, FenceStats &st) {
  HostModel &h = b.host;
  const int p = round % kPorts;
  AxiEngine &port = *b.engines[p];
  const uint64_t group = kGroupFence + static_cast<uint64_t>(round);
  set_weak_cap(b, cap);
  set_ordered(b, p, static_cast<uint16_t>(1u << kDescriptorId));

  std::map<uint64_t, Bytes> want;
  std::vector<uint64_t> packets;
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  if (lowered) h.knobs.hold_writes = true;
  for (int k = 0; k < kPackets; ++k) {
    packets.push_back(bank_line(group, (k + round) % 4, 8 + k / 4, 0));
    const AxiBurst w = write_of(rng, packets.back(), static_cast<uint8_t>(k), iny::write_class::Weak, k % 3 == 2);
    want[packets.back()] = write_value(host_line(h, packets.back()), w);
    port.push(w);
  }
  const uint64_t descriptor = bank_line(group, round % 4, 20, 0);
  const AxiBurst d = write_of(rng, descriptor, kDescriptorId, iny::write_class::Strong);
  want[descriptor] = write_value(host_line(h, descriptor), d);
  port.push(d);

  uint64_t lowered_at = ~0ull;
  if (lowered) {
    auto issued = [&] { return weak_requests(h, from).size(); };
    if (!b.run_until([&] { return issued() >= static_cast<size_t>(cap); }, 4000, "the weak requests up to the cap"))
      return false;
    b.run(20);
    set_weak_cap(b, lowered);
    lowered_at = b.cycle();
    b.run(200);
    if (issued() != static_cast<size_t>(cap))
      FAIL(b, "round %d: %zu weak requests issued with WEAK_WRITE_CAP %d and every answer held", round, issued(),
           cap);
    release_all(b);
  }
  if (!settle(b, 40000, "the packets and the descriptor")) return false;
  const std::string name = "round " + std::to_string(round) + ", WEAK_WRITE_CAP " + std::to_string(cap) +
                           (lowered ? " lowered to " + std::to_string(lowered) : std::string());
  expect_okay(b, f, ops_from, name.c_str());

  // the descriptor follows every packet
  const auto list = weak_requests(h, from);
  uint64_t last = 0;
  for (uint64_t line : packets) {
    bool found = false;
    for (const WeakRequest &r : list)
      if (r.line == line && r.last != ~0ull) {
        found = true;
        last = std::max(last, r.last);
      }
    if (!found) FAIL(b, "%s: packet line 0x%llx has no completed weak request", name.c_str(), ull(line));
  }
  const LinkEvent *desc_req = first_event(h, from, Link::D2hReq, descriptor, iny::d2h_req::ItoMWr);
  if (!desc_req) {
    FAIL(b, "%s: the descriptor line 0x%llx sent no ItoMWr", name.c_str(), ull(descriptor));
  } else {
    if (desc_req->cycle <= last)
      FAIL(b, "%s: the descriptor's ItoMWr at cycle %llu went out before the last packet answer at %llu",
           name.c_str(), ull(desc_req->cycle), ull(last));
    st.gap.add(static_cast<int64_t>(desc_req->cycle) - static_cast<int64_t>(last));
  }

  // the cap in force at each weak issue
  const int most = check_weak_cap(b, list, [&](uint64_t at) { return at > lowered_at ? lowered : cap; },
                                  name.c_str());
  st.most_busy[cap] = std::max(st.most_busy[cap], most);

  for (const auto &entry : want) expect_host(b, entry.first, entry.second, name.c_str());
  ++st.rounds;
  return !b.fatal();
}

// WHOLE-CACHE FLUSH
constexpr uint64_t kGroupFlush = 0xD0;

struct FlushResult {
  uint64_t cycles = 0;
  size_t evicts = 0;
};

// Starts the flush and checks what the specification gives at the ports: DONE without ERROR, one CacheFlushed
// with CQID 324 and address 0 after the GO_WritePull of every sweep evict, every M line once as DirtyEvict with
// its data, no message for the clean lines, and an empty cache after it.
bool flush_and_check(Bench &b, Frame &f, const std::map<uint64_t, Bytes> &dirty, const std::vector<uint64_t> &clean,
                     const char *what, FlushResult *result) {
  HostModel &h = b.host;
  const size_t from = h.events.size();
  const uint64_t start = b.cycle();
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  uint32_t status = 0;
  for (;;) {
    status = csr_read(b, INY_REG_FLUSH_STATUS);
    if (!(status & INY_FLUSH_STATUS_BUSY_MASK) && (status & INY_FLUSH_STATUS_DONE_MASK)) break;
    b.run(16);
    if (b.fatal() || b.cycle() - start > 300000) {
      FAIL(b, "%s: the whole-cache flush still busy after %llu cycles", what, ull(b.cycle() - start));
      return false;
    }
  }
  if (status & INY_FLUSH_STATUS_ERROR_MASK) FAIL(b, "%s: the flush ended with FLUSH_STATUS.ERROR", what);
  result->cycles = b.cycle() - start;
  if (!settle(b, 20000, "the host after the flush")) return false;

  const auto flushed = events_of(h, from, Link::D2hReq, 0, iny::d2h_req::CacheFlushed);
  if (flushed.size() != 1 || flushed[0]->id != iny::kCqidCacheFlushed) {
    FAIL(b, "%s: %zu CacheFlushed requests, expected one with CQID 324 and address 0", what, flushed.size());
    return false;
  }
  const uint64_t flushed_at = flushed[0]->cycle;
  const LinkEvent *go = rsp_event(h, from, iny::kCqidCacheFlushed, iny::h2d_rsp::GO);
  if (!go || go->cycle < flushed_at) FAIL(b, "%s: no GO-I answered the CacheFlushed", what);

  for (const auto &entry : dirty) {
    const uint64_t line = entry.first;
    const auto reqs = events_of(h, from, Link::D2hReq, line);
    if (reqs.size() != 1 || reqs[0]->opcode != iny::d2h_req::DirtyEvict) {
      FAIL(b, "%s: M line 0x%llx sent %zu requests in the flush, expected one DirtyEvict", what, ull(line),
           reqs.size());
      continue;
    }
    if (reqs[0]->cycle >= flushed_at)
      FAIL(b, "%s: the DirtyEvict of line 0x%llx went out after the CacheFlushed", what, ull(line));
    const LinkEvent *pull = nullptr;
    for (size_t i = from; i < h.events.size() && !pull; ++i) {
      const LinkEvent &e = h.events[i];
      if (e.channel == Link::H2dRsp && e.id == reqs[0]->id && e.cycle >= reqs[0]->cycle &&
          e.opcode == iny::h2d_rsp::GO_WritePull)
        pull = &e;
    }
    if (!pull || pull->cycle >= flushed_at)
      FAIL(b, "%s: the CacheFlushed went out before the GO_WritePull of the DirtyEvict of line 0x%llx", what,
           ull(line));
    expect_pull(b, from, line, entry.second, ~0ull, what);
    expect_host(b, line, entry.second, what);
    ++result->evicts;
  }
  for (uint64_t line : clean)
    if (!events_of(h, from, Link::D2hReq, line).empty())
      FAIL(b, "%s: clean line 0x%llx sent a message in the flush with CLEAN_VICTIM 0", what, ull(line));

  // the cache is empty: every line misses again
  const size_t read_from = h.events.size();
  int n = 0;
  std::vector<uint64_t> all = clean;
  for (const auto &entry : dirty) all.push_back(entry.first);
  for (uint64_t line : all) {
    b.engines[n % kPorts]->push(read_burst(line, static_cast<uint8_t>(n % 16)));
    ++n;
  }
  if (!settle(b, 60000, "the reads after the flush")) return false;
  for (uint64_t line : all)
    if (events_of(h, read_from, Link::D2hReq, line, iny::d2h_req::RdAny).size() != 1)
      FAIL(b, "%s: line 0x%llx hit after the whole-cache flush", what, ull(line));
  (void)f;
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

// WEAK STREAMS BESIDE READS
constexpr uint64_t kGroupStream = 0xF0;
constexpr int kStreamCap = 4;
constexpr uint64_t kStreamWarm = 2000;
constexpr uint64_t kStreamWindow = 6000;
constexpr double kStreamSpare = 0.02;  // lines per cycle left to the window edges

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

// SETUP
void setup_round_directed(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.go_m = 0.0;
  k.data_jitter = 4;
  k.clean_drop = 0.0;
  b.host.record = true;
}

// ILLEGAL DROPS, THEN THE LEGAL ANSWER
// GO_WritePull_Drop answers a DirtyEvict, a WrInv, an ItoMWr and a RdOwn, twice each in rotating banks and ports.
// The tracker must stay as it was until the held legal answer completes it, and the data must reach the host.
bool body_drop_then_answer(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "drop_then_answer");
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
  begin(b, f, "drop_free_cqid");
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

// FIRST-ERROR TIES
// Two illegal H2D messages of one class in one cycle, on both H2D Rsp lanes and on H2D Rsp and Data, and an
// illegal drop for a held RdAny beside an illegal message for a free CQID on the other lane, in both lane orders.
// ERR_FIRST must hold the message accepted first, lane 0 ahead of lane 1 ahead of H2D Data. Then read trackers
// of several banks and CLFlush trackers time out on one tick, and ERR_FIRST must hold the lowest CQID.
bool body_err_first_tie(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "err_first_tie");
  int round = 0, met = 0;
  for (int repeat = 0; repeat < 2; ++repeat)
    for (int kind = 0; kind < kTieKinds; ++kind) {
      bool one_cycle = false;
      if (!tie_round(b, f, rng, round++, kind, &one_cycle)) return false;
      met += one_cycle;
    }
  if (met == 0) FAIL(b, "no pair of messages met in one cycle, so no tie was checked");

  std::string ticks;
  for (int k = 0; k < 5; ++k) {
    const TickCase c = k < 3 ? read_case(rng) : clflush_case(rng);
    TickResult r;
    if (!tick_case(b, f, rng, c, &r)) return false;
    ticks += std::string(ticks.empty() ? "" : ", ") + (k < 3 ? "read " : "CLFlush ") + std::to_string(r.recorded) +
             "/" + std::to_string(r.expected);
  }
  printf("%s: %d message pairs, %d in one cycle; ticks recorded/expected CQID %s\n", g_test, round, met,
         ticks.c_str());
  return wrap_up(b, f);
}

// WRITE TRACKERS THAT TIME OUT ON ONE TICK
// Strong and weak writes whose requests the host holds time out on one tick, and ERR_FIRST must hold the lowest
// CQID. With more writes than write CQIDs, the bound trackers must be recorded ahead of the unbound ones of the
// same tick, and a tick of unbound trackers alone must record ID 4095.
bool body_wr_timeout_tie(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "wr_timeout_tie");
  std::string ticks;
  auto note = [&](const char *what, const TickResult &r) {
    ticks += std::string(ticks.empty() ? "" : ", ") + what + " " + std::to_string(r.recorded) + "/" +
             std::to_string(r.expected);
  };
  for (int k = 0; k < 2; ++k) {
    TickResult r;
    if (!tick_case(b, f, rng, write_case(rng), &r)) return false;
    note("bound", r);
  }
  TickResult mixed, aged, later;
  if (!mixed_tick(b, f, rng, &mixed)) return false;
  note("mixed", mixed);
  if (!unbound_tick(b, f, rng, &aged, &later)) return false;
  note("aged", aged);
  note("unbound", later);
  printf("%s: ticks recorded/expected ID %s\n", g_test, ticks.c_str());
  return wrap_up(b, f);
}

// WRITE TRACKERS TAKEN BY FOUR BANKS AT ONCE
// 24 rounds of a DirtyEvict victim, a WOWrInvF, an ItoMWr and the DirtyEvict of a flush-write hit, one in each
// bank, the kinds rotating over banks and ports.
bool body_four_bank_writes(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "four_bank_writes");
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

// WEAK WRITES AT SMALL CAPS
// Packets and an ordered descriptor at WEAK_WRITE_CAP 1, 2 and 3 from every port, then with the cap written
// below the weak writes in flight (3 to 1, 3 to 2, 2 to 1).
bool body_weak_cap_fence(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_cap_fence");
  FenceStats st;
  int round = 0;
  for (int cap = 1; cap <= 3; ++cap)
    for (int repeat = 0; repeat < 2; ++repeat)
      if (!fence_round(b, f, rng, round++, cap, 0, st)) return false;
  const int lowered[][2] = {{3, 1}, {3, 2}, {2, 1}};
  for (const auto &pair : lowered)
    if (!fence_round(b, f, rng, round++, pair[0], pair[1], st)) return false;
  printf("%s: %d rounds, descriptor request %lld to %lld cycles after the last packet answer, weak trackers busy "
         "at once at least %d, %d and %d at caps 1, 2 and 3\n",
         g_test, st.rounds, static_cast<long long>(st.gap.low), static_cast<long long>(st.gap.high),
         st.most_busy[1], st.most_busy[2], st.most_busy[3]);
  return wrap_up(b, f);
}

// WHOLE-CACHE FLUSH AFTER IDLE TRAFFIC AND WITH M LINES IN EVERY BANK
// First a mix of ownership writes (full and partial), read misses and weak writes in every bank, 5,000 idle
// cycles and a flush. Then 16 M lines in each of four sets of every bank and a flush right after them.
bool body_flush_idle_dirty(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "flush_idle_dirty");
  HostModel &h = b.host;

  std::map<uint64_t, Bytes> dirty;
  std::vector<uint64_t> clean;
  for (int n = 0; n < 96; ++n) {
    const uint64_t line = bank_line(kGroupFlush, n % 4, (n / 4) % 16, n / 64);
    AxiEngine &port = *b.engines[(n / 4) % kPorts];
    const uint8_t id = static_cast<uint8_t>(n % 16);
    switch (n % 3) {
      case 0: {
        const AxiBurst w = write_of(rng, line, id, iny::write_class::Ownership, n % 2);
        dirty[line] = write_value(host_line(h, line), w);
        port.push(w);
        break;
      }
      case 1:
        clean.push_back(line);
        port.push(read_burst(line, id));
        break;
      default:
        port.push(write_of(rng, line, id, iny::write_class::Weak));
        break;
    }
  }
  if (!settle(b, 40000, "the traffic before the idle")) return false;
  b.run(5000);
  FlushResult idle;
  if (!flush_and_check(b, f, dirty, clean, "flush after idle traffic", &idle)) return false;

  dirty.clear();
  clean.clear();
  for (int bank = 0; bank < 4; ++bank)
    for (int set = 32; set < 36; ++set)
      for (int tag = 0; tag < 16; ++tag) {
        const uint64_t line = bank_line(kGroupFlush + 1, bank, set, tag);
        const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(tag), iny::write_class::Ownership, tag % 4 == 3);
        dirty[line] = write_value(host_line(h, line), w);
        b.engines[(bank + tag) % kPorts]->push(w);
      }
  if (!settle(b, 60000, "the M lines")) return false;
  FlushResult full;
  if (!flush_and_check(b, f, dirty, clean, "flush with M lines in every bank", &full)) return false;
  printf("%s: flush after idle traffic took %llu cycles for %zu M lines, flush of %zu M lines in every bank took "
         "%llu cycles\n",
         g_test, ull(idle.cycles), idle.evicts, full.evicts, ull(full.cycles));
  return wrap_up(b, f);
}

// LONG IDLE WITH A SMALL TICK
// Sets of 16 M lines are made in every bank, TIMEOUT_TICK is set to 64 cycles, and the block then idles for
// 20,000, 1,361 and 50,000 cycles, and after each idle every bank takes weak and strong writes, full and partial, and a read
// miss whose victim is M. No TIMEOUT may be logged, irq stays low and every operation completes with OKAY.
bool body_idle_tick_writes(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "idle_tick_writes");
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

// WEAK WRITES STREAMED INTO ONE BANK BESIDE READS
// 64 lines of one bank are cached. Four ports first read them for 6,000 cycles, and then read them as fast again
// while each also streams full weak writes of fresh lines of the same bank at WEAK_WRITE_CAP 4. A bank looks up
// one operation per cycle, so four ports reading it alone reach close to one line per cycle, and each weak write
// takes one lookup. The reads beside the writes must reach the rate alone less the weak requests per cycle, with
// 0.02 of a line per cycle to spare, so a weak write may cost its bank no more than its own lookup. Every write completes with OKAY and the cap holds.
bool body_weak_stream_reads(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_stream_reads");
  HostModel &h = b.host;
  const int bank = static_cast<int>(rng.below(4));
  std::vector<uint64_t> hot;
  for (int k = 0; k < 64; ++k) {
    hot.push_back(bank_line(kGroupStream, bank, k % 16, k / 16));
    b.engines[k % kPorts]->push(read_burst(hot.back(), static_cast<uint8_t>(k % 16)));
  }
  if (!settle(b, 20000, "the hot lines")) return false;
  set_weak_cap(b, kStreamCap);

  bool writes_on = false;
  std::map<uint64_t, Bytes> written;
  for (int p = 0; p < kPorts; ++p) {
    auto next = std::make_shared<int>(0);
    b.engines[p]->refill = [&, p, next](AxiEngine &e, uint64_t) {
      if (e.reads_queued() < 4)
        e.push(read_burst(hot[e.rng().below(hot.size())], static_cast<uint8_t>(e.rng().below(kAxiIds))));
      if (writes_on && e.writes_queued() < 4) {
        const uint64_t line = bank_line(kGroupStream + 1 + static_cast<uint64_t>(p), bank, *next % 64, *next / 64);
        ++*next;
        const AxiBurst w = write_of(e.rng(), line, static_cast<uint8_t>(*next % kAxiIds), iny::write_class::Weak);
        written[line] = write_value(host_line(h, line), w);
        e.push(w);
      }
    };
    b.engines[p]->stop_traffic = false;
  }

  // reads alone
  const size_t ops_from = f.probe.ops.size();
  b.run(kStreamWarm);
  uint64_t beats = f.probe.read_beats;
  b.run(kStreamWindow);
  const double alone = static_cast<double>(f.probe.read_beats - beats) / kStreamWindow;

  // reads beside weak writes
  writes_on = true;
  const size_t from = h.events.size();
  b.run(kStreamWarm);
  const size_t window_from = h.events.size();
  beats = f.probe.read_beats;
  b.run(kStreamWindow);
  const double mixed = static_cast<double>(f.probe.read_beats - beats) / kStreamWindow;
  const double weak = static_cast<double>(requests_of(h, window_from, iny::d2h_req::WOWrInvF)) / kStreamWindow;

  for (auto &engine : b.engines) engine->refill = nullptr;
  if (!settle(b, 40000, "the streams")) return false;
  expect_okay(b, f, ops_from, "the streams");
  const int most = check_weak_cap(b, weak_requests(h, from), [](uint64_t) { return kStreamCap; }, "the streams");
  for (const auto &entry : written) expect_host(b, entry.first, entry.second, "the streams");

  const double expected = alone - weak - kStreamSpare;
  printf("%s: bank %d, reads %.3f lines per cycle alone, %.3f beside %.3f weak requests per cycle at "
         "WEAK_WRITE_CAP %d (at least %d busy at once, %zu writes), expected at least %.3f and 0.90 alone: %s\n",
         g_test, bank, alone, mixed, weak, kStreamCap, most, written.size(), expected,
         mixed >= expected && alone >= 0.90 ? "PASS" : "FAIL");
  if (alone < 0.90) FAIL(b, "reads of one bank reached %.3f lines per cycle alone, expected at least 0.90", alone);
  if (mixed < expected)
    FAIL(b, "reads of one bank reached %.3f lines per cycle beside weak writes, expected at least %.3f", mixed,
         expected);
  if (weak <= 0.0) FAIL(b, "no weak request went out in the measured window");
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
  begin(b, f, "held_entry_cases");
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
