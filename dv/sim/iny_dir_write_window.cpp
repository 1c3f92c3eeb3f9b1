#include "iny_dir_write_window.h"

#include <algorithm>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

namespace {

// Offsets from the event that every window must reach. A snoop decides about six cycles after its H2D Req and an
// AXI operation a few cycles after its address, so offsets down to -12 put the decision itself ahead of the event.
constexpr int kLow = -12;
constexpr int kHigh = 8;
constexpr int kBothLow = -4;       // offsets where a snoop and an AXI operation come together
constexpr int kRetries = 3;        // twice this many extra rounds for each offset not reached
constexpr uint64_t kSettle = 40;   // cycles for an accepted write to offer its request
constexpr uint64_t kLead = 20;     // cycles from planning a timeline to its event
constexpr uint64_t kLate = 40;     // cycles after the planned event that it may still show
constexpr uint64_t kRoundLimit = 20000;

// OFFSETS REACHED
// Rounds per offset, at the ports, of the snoop and of the AXI operation from the event of one window.
struct Reach {
  std::string name;
  int low = kLow, high = kHigh;
  int snoop_high = kHigh;        // a link-down takes no snoop after it
  std::map<int64_t, int> snoop, axi;
  std::map<int64_t, int> moved;  // snoops whose decision moved the event a cycle or two later, by aimed offset
  int rounds = 0, unseen = 0;    // rounds, and those whose event never showed

  bool has(bool is_snoop, int offset) const {
    const auto &m = is_snoop ? snoop : axi;
    return m.count(offset) > 0 || (is_snoop && moved.count(offset) > 0);
  }
  int top(bool is_snoop) const { return is_snoop ? snoop_high : high; }
  int reached(bool is_snoop) const {
    int n = 0;
    for (int t = low; t <= top(is_snoop); ++t) n += has(is_snoop, t);
    return n;
  }
  std::string counts(const std::map<int64_t, int> &m) const {
    std::string text;
    int outside = 0;
    for (const auto &entry : m)
      if (entry.first < low || entry.first > high) outside += entry.second;
    for (int t = low; t <= high; ++t) {
      auto it = m.find(t);
      text += " " + std::to_string(it == m.end() ? 0 : it->second);
    }
    return text + " (outside " + std::to_string(outside) + ")";
  }
};

// ONE SWEEP
struct Sweep {
  OpProbe probe;
  std::deque<Reach> windows;  // references stay valid as windows are added
  std::map<std::string, int64_t> latency;  // last measured delay from a planned cycle to its event
  int rounds = 0;
  uint64_t group = 0;
  uint64_t next_line[4] = {};

  // Fresh lines spread over the 64 sets of each bank, so no set fills up and evicts an older line.
  uint64_t line(int bank) {
    const uint64_t n = next_line[bank]++;
    return bank_line(group, bank, static_cast<int>(n % 64), static_cast<int>(1 + n / 64));
  }
  Reach &window(const std::string &name, int low = kLow, int high = kHigh, int snoop_high = kHigh) {
    for (Reach &r : windows)
      if (r.name == name) return r;
    Reach r;
    r.name = name;
    r.low = low;
    r.high = high;
    r.snoop_high = std::min(snoop_high, high);
    windows.push_back(r);
    return windows.back();
  }
  int64_t lat(const std::string &key, int64_t guess) const {
    auto it = latency.find(key);
    return it == latency.end() ? guess : it->second;
  }
};

// Prints every window and fails the test for an offset that no round reached.
void report(Bench &b, const Sweep &w) {
  for (const Reach &r : w.windows) {
    printf("%s: %s: %d rounds%s\n", g_test, r.name.c_str(), r.rounds,
           r.unseen ? (", event not at the ports in " + std::to_string(r.unseen)).c_str() : "");
    printf("%s:   snoop %+d..%+d:%s\n", g_test, r.low, r.high, r.counts(r.snoop).c_str());
    if (!r.moved.empty()) printf("%s:   moved %+d..%+d:%s\n", g_test, r.low, r.high, r.counts(r.moved).c_str());
    printf("%s:   AXI   %+d..%+d:%s\n", g_test, r.low, r.high, r.counts(r.axi).c_str());
    printf("%s:   reached by snoops %d of %d and by AXI operations %d of %d offsets\n", g_test, r.reached(true),
           r.snoop_high - r.low + 1, r.reached(false), r.high - r.low + 1);
    if (r.reached(true) != r.snoop_high - r.low + 1 || r.reached(false) != r.high - r.low + 1)
      FAIL(b, "%s: snoops reached %d of the offsets from %+d to %+d and AXI operations %d of those to %+d",
           r.name.c_str(), r.reached(true), r.low, r.snoop_high, r.reached(false), r.high);
  }
}

// TIMELINE
// Actions fire between steps, at the start of the cycle they name, in the order given for one cycle.
class Plan {
 public:
  void at(uint64_t cycle, std::function<void()> action) { actions_.push_back({cycle, std::move(action)}); }

  bool run(Bench &b) {
    std::stable_sort(actions_.begin(), actions_.end(),
                     [](const Action &x, const Action &y) { return x.first < y.first; });
    for (Action &a : actions_) {
      if (a.first < b.cycle()) FAIL(b, "an action planned for cycle %llu came late", ull(a.first));
      while (b.cycle() < a.first && !b.fatal()) b.step();
      a.second();
    }
    actions_.clear();
    return !b.fatal();
  }

 private:
  using Action = std::pair<uint64_t, std::function<void()>>;
  std::vector<Action> actions_;
};

// LINK EVENTS
// Events are copied, because the recorded vector grows under a pointer.
bool find_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode, LinkEvent *out,
                size_t *index = nullptr) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel != channel || e.line != line) continue;
    if (opcode >= 0 && e.opcode != static_cast<uint32_t>(opcode)) continue;
    *out = e;
    if (index) *index = i;
    return true;
  }
  return false;
}

bool find_cqid(const HostModel &h, size_t from, Link channel, uint32_t cqid, int opcode, LinkEvent *out,
               size_t *index = nullptr) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel != channel || e.id != cqid) continue;
    if (opcode >= 0 && e.opcode != static_cast<uint32_t>(opcode)) continue;
    *out = e;
    if (index) *index = i;
    return true;
  }
  return false;
}

// Both lanes of D2H Req and of H2D Rsp are recorded in lane order in one cycle.
int lane_of(const HostModel &h, size_t index) {
  if (index == 0) return 0;
  const LinkEvent &e = h.events[index];
  const LinkEvent &before = h.events[index - 1];
  return before.channel == e.channel && before.cycle == e.cycle ? 1 : 0;
}

// STIMULI
enum AxiKind : int { kRead, kOwnPartial, kOwnFull, kStrongFull, kWeakPartial, kFlushWrite, kAxiKinds };

const char *axi_kind_name(int kind) {
  static const char *names[] = {"read", "partial ownership write", "full ownership write", "full strong write",
                                "partial weak write", "flush write"};
  return names[kind];
}

AxiBurst probe_burst(Rng &rng, int kind, uint64_t line, uint8_t id) {
  namespace wc = iny::write_class;
  switch (kind) {
    case kRead:
      return read_burst(line, id);
    case kOwnPartial:
      return write_of(rng, line, id, wc::Ownership, true);
    case kOwnFull:
      return write_of(rng, line, id, wc::Ownership, false);
    case kStrongFull:
      return write_of(rng, line, id, wc::Strong, false);
    case kWeakPartial:
      return write_of(rng, line, id, wc::Weak, true);
    default:
      return write_of(rng, line, id, wc::Flush, false);
  }
}

// A snoop and an AXI operation of X, each at an offset from the event, or only one of them.
struct Stim {
  bool snoop = false, axi = false;
  int snoop_at = 0, axi_at = 0;
  uint32_t snoop_op = iny::h2d_req::SnpInv;
  int axi_kind = kRead;
};

struct Round {
  int index = 0;
  uint64_t x = 0;
  int port = 0;        // the port of the operation that makes the request
  int axi_port = 0;
  size_t events_from = 0, ops_from = 0;
  uint64_t axi_push = 0;
  bool axi_write = false;
};

Stim stim_for(const Sweep &w, bool snoop, bool axi, int snoop_at, int axi_at) {
  static const uint32_t ops[] = {iny::h2d_req::SnpInv, iny::h2d_req::SnpData, iny::h2d_req::SnpCur};
  Stim s;
  s.snoop = snoop;
  s.axi = axi;
  s.snoop_at = snoop_at;
  s.axi_at = axi_at;
  s.snoop_op = ops[w.rounds % 3];
  s.axi_kind = (w.rounds / 3) % kAxiKinds;
  return s;
}

// The snoop is queued at once, so that it is older than every H2D Rsp of the round and may be shown in any
// cycle, and waits at the host until its cycle. The AXI operation is pushed one accept latency ahead.
bool place(Bench &b, Sweep &w, Plan &plan, Round &r, const Stim &s, uint64_t event, Rng &rng) {
  if (s.snoop && !b.host.snoop(r.x, s.snoop_op, true, event + s.snoop_at)) {
    FAIL(b, "round %d: the host refused a snoop of line 0x%llx", r.index, ull(r.x));
    return false;
  }
  if (!s.axi) return true;
  const AxiBurst burst = probe_burst(rng, s.axi_kind, r.x, static_cast<uint8_t>(8 + r.index % 8));
  r.axi_write = burst.write;
  const int64_t lead = w.lat(burst.write ? "AXI write accept" : "AXI read accept", 1);
  const uint64_t at = static_cast<uint64_t>(static_cast<int64_t>(event) + s.axi_at - lead);
  plan.at(at, [&b, &r, burst] {
    b.engines[r.axi_port]->push(burst);
    r.axi_push = b.cycle();
  });
  return true;
}

// Every H2D Rsp waits at the host until the planned cycle, and the answer of X (or the answer that follows
// it) is released two cycles ahead.
void release_at(Bench &b, Plan &plan, const Round &r, bool follow, uint64_t planned) {
  b.host.hold_h2d_rsp(planned);
  plan.at(planned - 2, [&b, &r, follow] {
    if (follow)
      b.host.release_follow(r.x, b.cycle());
    else
      b.host.release_answer(r.x, b.cycle());
  });
}

const Op *axi_op(const Sweep &w, const Round &r) {
  for (size_t i = r.ops_from; i < w.probe.ops.size(); ++i) {
    const Op &op = w.probe.ops[i];
    if (op.port == r.axi_port && op.line == r.x && op.write == r.axi_write) return &op;
  }
  return nullptr;
}

// Offsets of the snoop and the AXI operation from the event, into the window. The block keeps a snoop decision
// and the issue, pull commit or timeout of the same write tracker out of one cycle, so a snoop decided on the
// planned cycle moves the event one or two cycles later. Such a round counts as moved, at the offset it was aimed
// at.
void tally(Bench &b, Sweep &w, const Round &r, const Stim &s, uint64_t event, Reach &reach, uint64_t planned = 0,
           int shift = 0) {
  ++reach.rounds;
  int64_t snoop_at = 0, axi_at = 0;
  const int aimed = s.snoop_at - shift;  // from the planned event of this window
  const bool moved = planned && s.snoop && aimed < 0 && event > planned && event <= planned + 2;
  if (moved) {
    snoop_at = aimed;
    ++reach.moved[snoop_at];
  } else if (s.snoop) {
    LinkEvent snoop;
    if (find_event(b.host, r.events_from, Link::H2dReq, r.x, -1, &snoop)) {
      snoop_at = static_cast<int64_t>(snoop.cycle) - static_cast<int64_t>(event);
      ++reach.snoop[snoop_at];
    } else {
      FAIL(b, "round %d: the snoop of line 0x%llx never transferred", r.index, ull(r.x));
    }
  }
  if (s.axi) {
    const Op *op = axi_op(w, r);
    if (op) {
      axi_at = static_cast<int64_t>(op->accept) - static_cast<int64_t>(event);
      ++reach.axi[axi_at];
    } else {
      FAIL(b, "round %d: the %s of line 0x%llx was never accepted", r.index, axi_kind_name(s.axi_kind), ull(r.x));
    }
  }
  if (b.options.verbose)
    printf("%s: round %d, %s, line 0x%llx, event %llu, snoop %d aimed %+d reached %+lld%s, %s %d aimed %+d reached "
           "%+lld\n",
           g_test, r.index, reach.name.c_str(), ull(r.x), ull(event), s.snoop, s.snoop_at,
           static_cast<long long>(snoop_at), moved ? " (moved)" : "", axi_kind_name(s.axi_kind), s.axi, s.axi_at,
           static_cast<long long>(axi_at));
}

void calibrate_axi(Sweep &w, const Round &r) {
  const Op *op = axi_op(w, r);
  if (op && r.axi_push && op->accept >= r.axi_push)
    w.latency[r.axi_write ? "AXI write accept" : "AXI read accept"] = static_cast<int64_t>(op->accept - r.axi_push);
}

// Every operation of the round answered, with SLVERR only where `may_fail` allows it and always where
// `must_fail` says so.
void expect_answers(Bench &b, const Sweep &w, const Round &r, const std::function<bool(const Op &)> &may_fail,
                    const std::function<bool(const Op &)> &must_fail) {
  for (size_t i = r.ops_from; i < w.probe.ops.size(); ++i) {
    const Op &op = w.probe.ops[i];
    const bool okay = op.resp == iny::axi_resp::OKAY;
    if (!op.answered)
      FAIL(b, "round %d: %s of line 0x%llx on port %d never answered", r.index, op.write ? "write" : "read",
           ull(op.line), op.port);
    else if (!okay && !may_fail(op))
      FAIL(b, "round %d: %s of line 0x%llx on port %d answered SLVERR", r.index, op.write ? "write" : "read",
           ull(op.line), op.port);
    else if (okay && must_fail(op))
      FAIL(b, "round %d: %s of line 0x%llx on port %d answered OKAY, expected SLVERR", r.index,
           op.write ? "write" : "read", ull(op.line), op.port);
  }
}

bool never(const Op &) { return false; }

// STEPS
void release_all(Bench &b) {
  HostKnobs &k = b.host.knobs;
  k.hold_answers = k.hold_req_credits = k.hold_writes = k.hold_follow = false;
  b.host.release_follows(b.cycle());
  b.host.release_answers(b.cycle());
}

bool settle(Bench &b, const char *what) {
  release_all(b);
  return b.run_until([&] { return all_idle(b); }, kRoundLimit, what);
}

void set_ctrl(Bench &b, int policy, bool rd_shared) {
  if (b.csr.clean_policy == policy && b.csr.rd_shared == rd_shared) return;
  b.csr.clean_policy = policy;
  b.csr.rd_shared = rd_shared;
  const uint32_t ctrl = (b.csr.alloc_en ? INY_CTRL_ALLOC_EN_MASK : 0) | (rd_shared ? INY_CTRL_RD_SHARED_MASK : 0) |
                        ((static_cast<uint32_t>(policy) << INY_CTRL_CLEAN_VICTIM_SHIFT) & INY_CTRL_CLEAN_VICTIM_MASK);
  csr_write(b, INY_REG_CTRL, ctrl);
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
}

void set_policy(Bench &b, int policy) { set_ctrl(b, policy, b.csr.rd_shared); }

bool wait_accept(Bench &b, const Sweep &w, size_t ops_from, uint64_t line, bool write, const char *what) {
  auto taken = [&] {
    for (size_t i = ops_from; i < w.probe.ops.size(); ++i)
      if (w.probe.ops[i].line == line && w.probe.ops[i].write == write) return true;
    return false;
  };
  return b.run_until(taken, 2000, what);
}

// Requests of other lines use up the D2H Req credits the block holds while the host keeps the returns. Every one
// of them must have gone out, so that no request but those of the round waits for the next credit. The last one
// is a write with `last_write`, because the scheduler takes turns between the read and the write trackers for
// lane 0.
bool starve_credits(Bench &b, Sweep &w, Rng &rng, bool last_write) {
  HostModel &h = b.host;
  h.knobs.hold_req_credits = true;
  b.run(4);
  const size_t from = h.events.size();
  std::vector<uint64_t> lines;
  const int credits = h.d2h_req_credits();
  for (int i = 0; i < credits; ++i) {
    lines.push_back(w.line(i % 4));
    const uint8_t id = static_cast<uint8_t>(i % 8);
    if (last_write && i == credits - 1)
      b.engines[3]->push(write_of(rng, lines.back(), id, iny::write_class::Strong, false));
    else
      b.engines[3]->push(read_burst(lines.back(), id));
  }
  auto sent = [&] {
    LinkEvent e;
    for (uint64_t line : lines)
      if (!find_event(h, from, Link::D2hReq, line, -1, &e)) return false;
    return true;
  };
  for (int pass = 0; pass < 8 && !sent(); ++pass) {
    b.run_until([&] { return sent() || h.d2h_req_credits() == 0; }, 2000, "the reads that use up the credits");
    b.run(8);
    if (!sent() && h.d2h_req_credits() == 0) h.grant_req_credits(1);
  }
  b.run_until([&] { return h.d2h_req_credits() == 0; }, 200, "the D2H Req credits to run out");
  if (!sent() || h.d2h_req_credits() != 0) {
    FAIL(b, "the block still holds %d D2H Req credits", h.d2h_req_credits());
    return false;
  }
  return !b.fatal();
}

// WRITE-TRACKER REQUESTS
enum Kind : int { kDirtyEvict, kCleanEvict, kCleanEvictNoData, kWrInv, kItoMWr, kWOWrInv, kWOWrInvF, kClflush };

const char *kind_name(int kind) {
  static const char *names[] = {"DirtyEvict", "CleanEvict", "CleanEvictNoData", "WrInv",
                                "ItoMWr",     "WOWrInv",    "WOWrInvF",         "CLFlush"};
  return names[kind];
}

uint32_t kind_opcode(int kind) {
  namespace q = iny::d2h_req;
  static const uint32_t ops[] = {q::DirtyEvict, q::CleanEvict, q::CleanEvictNoData, q::WrInv,
                                 q::ItoMWr,     q::WOWrInv,    q::WOWrInvF,         q::CLFlush};
  return ops[kind];
}

bool is_evict_kind(int kind) { return kind <= kCleanEvictNoData; }

// Leaves X in M for a DirtyEvict and in E for the clean evicts, under the clean-victim policy they need.
bool prepare(Bench &b, Rng &rng, int kind, uint64_t x) {
  namespace cp = iny::clean_policy;
  if (kind == kCleanEvict) set_policy(b, cp::Evict);
  if (kind == kCleanEvictNoData) set_policy(b, cp::EvictNoData);
  AxiEngine &port = *b.engines[0];
  if (kind == kDirtyEvict)
    port.push(write_of(rng, x, 0, iny::write_class::Ownership, false));
  else if (kind == kCleanEvict || kind == kCleanEvictNoData)
    port.push(read_burst(x, 0));
  else
    return true;
  return b.run_until([&] { return all_idle(b); }, kRoundLimit, "the state of X");
}

// The write whose line operation sends the request. An evict goes out ahead of a write of any evicting class, a
// random one unless `cls` names it.
AxiBurst trigger_burst(Rng &rng, int kind, uint64_t x, uint8_t id, int cls = -1) {
  namespace wc = iny::write_class;
  switch (kind) {
    case kWrInv:
      return write_of(rng, x, id, wc::Strong, true);
    case kItoMWr:
      return write_of(rng, x, id, wc::Strong, false);
    case kWOWrInv:
      return write_of(rng, x, id, wc::Weak, true);
    case kWOWrInvF:
      return write_of(rng, x, id, wc::Weak, false);
    case kClflush:
      return write_of(rng, x, id, wc::Flush, false);
    default: {
      static const uint32_t classes[] = {wc::Strong, wc::Weak, wc::Flush};
      return write_of(rng, x, id, cls >= 0 ? static_cast<uint32_t>(cls) : classes[rng.below(3)], false);
    }
  }
}

Round new_round(Bench &b, Sweep &w, int bank) {
  Round r;
  r.index = w.rounds++;
  r.x = w.line(bank);
  r.port = r.index % kPorts;
  r.axi_port = (r.index + 2) % kPorts;
  r.events_from = b.host.events.size();
  r.ops_from = w.probe.ops.size();
  return r;
}

// Aims again at each offset still missing, and a cycle or two to either side, since the event of a round can move
// by a cycle or two with what came before it. `shift` is the planned distance of this window's event from the one
// the round plans against.
bool retry_window(Bench &b, Sweep &w, Reach &reach, int shift, const std::function<bool(const Stim &)> &round) {
  static const int nudge[] = {0, 2, -1, 1, -2, 0};
  for (int retry = 0; retry < 2 * kRetries; ++retry)
    for (int t = reach.low; t <= reach.high; ++t) {
      const bool snoop = t <= reach.snoop_high && !reach.has(true, t), axi = !reach.has(false, t);
      const int aim = t + shift + nudge[retry % 6];
      if ((snoop || axi) && !round(stim_for(w, snoop, axi, aim, aim))) return false;
    }
  return !b.fatal();
}

// Runs a window over every offset with a snoop alone, then an AXI operation alone, then (with `both`) the two
// together at mirrored offsets from -4 on, and again for each offset still missing.
bool sweep_window(Bench &b, Sweep &w, Reach &reach, bool both, const std::function<bool(const Stim &)> &round) {
  for (int t = reach.low; t <= reach.snoop_high; ++t)
    if (!round(stim_for(w, true, false, t, 0))) return false;
  for (int t = reach.low; t <= reach.high; ++t)
    if (!round(stim_for(w, false, true, 0, t))) return false;
  for (int t = kBothLow; both && t <= reach.snoop_high; ++t)
    if (!round(stim_for(w, true, true, t, kBothLow + reach.snoop_high - t))) return false;
  return retry_window(b, w, reach, 0, round);
}

// ISSUE
// X's request waits with no D2H Req credit. One credit, or two with another request waiting beside it, come
// back in a planned cycle, and the request then transfers on lane 0 or lane 1.
enum LanePlan : int { kAlone, kBehind, kAhead, kLanePlans };

const char *lane_plan_name(int plan) {
  static const char *names[] = {"alone", "behind an older request", "ahead of a younger request"};
  return names[plan];
}

bool issue_round(Bench &b, Sweep &w, Rng &rng, int kind, int lanes, const Stim &s, Reach *by_lane[2]) {
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  if (!prepare(b, rng, kind, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();

  h.knobs.hold_answers = true;
  if (!starve_credits(b, w, rng, lanes == kBehind)) return false;
  // The companion is a read or a CLFlush, because the write trackers offer one request a cycle.
  const uint64_t z = w.line((bank_of(r.x) + 1 + r.index / 4) % 4);
  const bool companion_write = r.index % 2;
  AxiEngine &other = *b.engines[(r.port + 1) % kPorts];
  auto companion = [&] {
    other.push(companion_write ? write_of(rng, z, 9, iny::write_class::Flush, false) : read_burst(z, 9));
    return wait_accept(b, w, r.ops_from, z, companion_write, "the companion request") && (b.run(kSettle), true);
  };
  if (lanes == kBehind && !companion()) return false;
  b.engines[r.port]->push(trigger_burst(rng, kind, r.x, 1));
  if (!wait_accept(b, w, r.ops_from, r.x, true, "the write of X")) return false;
  b.run(kSettle);
  if (lanes == kAhead && !companion()) return false;

  Plan plan;
  const std::string key = std::string("issue ") + kind_name(kind) + " " + lane_plan_name(lanes);
  const uint64_t grant = b.cycle() + kLead;
  const uint64_t planned = grant + static_cast<uint64_t>(w.lat(key, 2));
  plan.at(grant, [&h, lanes] { h.grant_req_credits(lanes == kAlone ? 1 : 2); });
  if (!place(b, w, plan, r, s, planned, rng) || !plan.run(b)) return false;

  const uint32_t opcode = kind_opcode(kind);
  LinkEvent req;
  size_t index = 0;
  auto issued = [&] {
    return find_event(h, r.events_from, Link::D2hReq, r.x, static_cast<int>(opcode), &req, &index);
  };
  b.run_until([&] { return issued() || b.cycle() > planned + kLate; }, kLate + 100, "the request of X");
  const bool seen = issued();
  const bool calibrating = !s.snoop && !s.axi;
  uint64_t event = planned;
  int lane = -1;
  if (seen) {
    event = req.cycle;
    lane = lane_of(h, index);
    if (calibrating) w.latency[key] = static_cast<int64_t>(req.cycle) - static_cast<int64_t>(grant);
  } else if (!is_evict_kind(kind) || !s.snoop) {
    FAIL(b, "round %d: %s of line 0x%llx not issued within %llu cycles of its credit", r.index, kind_name(kind),
         ull(r.x), ull(kLate));
  }
  if (!settle(b, "the end of the round")) return false;
  calibrate_axi(w, r);

  if (calibrating) return !b.fatal();
  // A request that a snoop cancelled or moved counts in the lane it was planned for.
  const bool moved = seen && s.snoop && s.snoop_at < 0 && event > planned && event <= planned + 2;
  Reach &reach = *by_lane[lane >= 0 && !moved ? lane : lanes == kBehind];
  reach.unseen += !seen;
  tally(b, w, r, s, event, reach, planned);
  expect_answers(b, w, r, never, never);
  return !b.fatal();
}

// ANSWERS
struct AnswerCase {
  int kind;
  const char *name;
  uint32_t message;   // H2D Rsp opcode of the message under test
  bool second;        // the second message of a two-message answer
  bool err, drop, split, extcmp_first;
  bool last;          // the last H2D message the tracker expects
};

const AnswerCase kAnswerCases[] = {
    {kDirtyEvict, "GO_WritePull", iny::h2d_rsp::GO_WritePull, false, false, false, false, false, true},
    {kDirtyEvict, "GO_ERR_WritePull", iny::h2d_rsp::GO_ERR_WritePull, false, true, false, false, false, true},
    {kCleanEvict, "GO_WritePull", iny::h2d_rsp::GO_WritePull, false, false, false, false, false, true},
    {kCleanEvict, "GO_WritePull_Drop", iny::h2d_rsp::GO_WritePull_Drop, false, false, true, false, false, true},
    {kCleanEvictNoData, "GO-I", iny::h2d_rsp::GO, false, false, false, false, false, true},
    {kClflush, "GO-I", iny::h2d_rsp::GO, false, false, false, false, false, true},
    {kItoMWr, "GO_WritePull", iny::h2d_rsp::GO_WritePull, false, false, false, false, false, true},
    {kItoMWr, "GO_ERR_WritePull", iny::h2d_rsp::GO_ERR_WritePull, false, true, false, false, false, true},
    {kWrInv, "WritePull", iny::h2d_rsp::WritePull, false, false, false, true, false, false},
    {kWrInv, "GO-I after WritePull", iny::h2d_rsp::GO, true, false, false, true, false, true},
    {kWrInv, "GO-Err after WritePull", iny::h2d_rsp::GO, true, true, false, true, false, true},
    {kWrInv, "GO_WritePull", iny::h2d_rsp::GO_WritePull, false, false, false, false, false, true},
    {kWrInv, "GO_ERR_WritePull", iny::h2d_rsp::GO_ERR_WritePull, false, true, false, false, false, true},
    {kWOWrInvF, "Fast_GO_WritePull", iny::h2d_rsp::Fast_GO_WritePull, false, false, false, false, false, false},
    {kWOWrInv, "ExtCmp after Fast_GO_WritePull", iny::h2d_rsp::ExtCmp, true, false, false, false, false, true},
    {kWOWrInv, "ExtCmp", iny::h2d_rsp::ExtCmp, false, false, false, false, true, false},
    {kWOWrInvF, "Fast_GO_WritePull after ExtCmp", iny::h2d_rsp::Fast_GO_WritePull, true, false, false, false, true,
     true},
    {kWOWrInvF, "GO_ERR_WritePull", iny::h2d_rsp::GO_ERR_WritePull, false, true, false, false, false, true},
    {kWOWrInv, "GO_ERR_WritePull after ExtCmp", iny::h2d_rsp::GO_ERR_WritePull, true, true, false, false, true,
     true},
};

void answer_knobs(HostKnobs &k, const AnswerCase *c) {
  k.wr_err = c && c->err ? 1.0 : 0.0;
  k.clean_drop = c ? (c->drop ? 1.0 : 0.0) : 0.5;
  k.wrinv_split = c ? (c->split ? 1.0 : 0.0) : 0.5;
  k.extcmp_first = c ? (c->extcmp_first ? 1.0 : 0.0) : 0.3;
}

struct AnswerReach {
  Reach *lane[2];
  Reach *last;        // from the later of the message and the pull data, for a message that ends the tracker
};

// X's request is answered in a planned cycle, alone on H2D Rsp or beside the GO of another read on the other
// lane. A second message waits at the host until the first is done, and its pull data too.
bool answer_round(Bench &b, Sweep &w, Rng &rng, const AnswerCase &c, int lanes, const Stim &s, AnswerReach &at) {
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  if (!prepare(b, rng, c.kind, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();

  h.knobs.hold_answers = true;
  h.knobs.hold_follow = true;
  uint64_t z = 0;
  LinkEvent req;
  if (lanes != kAlone) {
    z = w.line((bank_of(r.x) + 1 + r.index / 4) % 4);
    b.engines[(r.port + 1) % kPorts]->push(read_burst(z, 9));
    if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, z, -1, &req); }, 2000,
                     "the companion read"))
      return false;
  }
  b.engines[r.port]->push(trigger_burst(rng, c.kind, r.x, 1));
  const int opcode = static_cast<int>(kind_opcode(c.kind));
  if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, r.x, opcode, &req); }, 2000,
                   "the request of X"))
    return false;
  const uint32_t cqid = req.id;
  b.run(4);

  answer_knobs(h.knobs, &c);
  if (c.second) {
    h.release_answer(r.x, b.cycle());
    if (!b.run_until([&] { return h.held_follows() > 0; }, 2000, "the first answer of X")) return false;
    answer_knobs(h.knobs, nullptr);
    b.run(2);
  }

  // Every H2D Rsp waits at the host until the planned cycle, and the releases order the two lanes.
  Plan plan;
  const size_t timeline_from = h.events.size();
  const uint64_t planned = b.cycle() + kLead;
  release_at(b, plan, r, c.second, planned);
  if (lanes == kBehind) plan.at(planned - 3, [&b, z] { b.host.release_answer(z, b.cycle()); });
  if (lanes == kAhead) plan.at(planned - 1, [&b, z] { b.host.release_answer(z, b.cycle()); });
  plan.at(planned - 1, [&h] { answer_knobs(h.knobs, nullptr); });
  if (!place(b, w, plan, r, s, planned, rng) || !plan.run(b)) return false;

  LinkEvent msg;
  size_t index = 0;
  auto arrived = [&] {
    return find_cqid(h, timeline_from, Link::H2dRsp, cqid, static_cast<int>(c.message), &msg, &index);
  };
  b.run_until([&] { return arrived() || b.cycle() > planned + kLate; }, kLate + 100, "the answer of X");
  const bool seen = arrived();
  if (!seen)
    FAIL(b, "round %d: %s %s of line 0x%llx never transferred", r.index, kind_name(c.kind), c.name, ull(r.x));
  const uint64_t event = seen ? msg.cycle : planned;
  const int lane = seen ? lane_of(h, index) : lanes == kBehind;

  // the tracker's last message at the ports, its pull data included
  uint64_t last = event;
  if (c.last) {
    LinkEvent pull;
    auto pulled = [&] { return find_event(h, timeline_from, Link::D2hData, r.x, 0, &pull); };
    b.run_until([&] { return pulled() || b.cycle() > event + kLate; }, kLate + 100, "the pull data of X");
    if (pulled()) last = std::max(last, pull.cycle);
  }
  if (!settle(b, "the end of the round")) return false;
  calibrate_axi(w, r);

  const std::string key = std::string(kind_name(c.kind)) + " " + c.name + " to its last message, " +
                          lane_plan_name(lanes);
  if (!s.snoop && !s.axi) {
    w.latency[key] = static_cast<int64_t>(last) - static_cast<int64_t>(planned);
  } else {
    Reach &reach = *at.lane[lane];
    reach.unseen += !seen;
    tally(b, w, r, s, event, reach);
    const int delay = static_cast<int>(w.lat(key, 0));
    if (at.last && seen) tally(b, w, r, s, last, *at.last, planned + static_cast<uint64_t>(delay), delay);
  }

  // The write of X fails on an error answer to its own request, never on an error answer to an evict.
  const bool fails = c.err && !is_evict_kind(c.kind);
  auto own = [&](const Op &op) { return fails && op.write && op.port == r.port && op.line == r.x; };
  expect_answers(b, w, r, own, own);
  return !b.fatal();
}

bool answer_case(Bench &b, Sweep &w, Rng &rng, const AnswerCase &c) {
  const std::string name = std::string(kind_name(c.kind)) + " " + c.name;
  AnswerReach at;
  at.lane[0] = &w.window(name + " on lane 0");
  at.lane[1] = &w.window(name + " on lane 1");
  at.last = c.last ? &w.window(name + ", from the later of it and the pull data") : nullptr;
  for (int lanes = 0; lanes < kLanePlans; ++lanes)
    if (!answer_round(b, w, rng, c, lanes, Stim(), at)) return false;
  int n = 0;
  auto lane0 = [&](const Stim &s) { return answer_round(b, w, rng, c, n++ % 2 ? kAhead : kAlone, s, at); };
  auto lane1 = [&](const Stim &s) { return answer_round(b, w, rng, c, kBehind, s, at); };
  if (!sweep_window(b, w, *at.lane[0], true, lane0) || !sweep_window(b, w, *at.lane[1], false, lane1)) return false;
  if (!at.last) return true;
  const int delay = static_cast<int>(w.lat(std::string(kind_name(c.kind)) + " " + c.name + " to its last message, " +
                                           lane_plan_name(kAlone), 0));
  auto alone = [&](const Stim &s) { return answer_round(b, w, rng, c, kAlone, s, at); };
  return retry_window(b, w, *at.last, delay, alone);
}

// READ TRACKERS
enum ReadKind : int { kRdAny, kRdShared, kRdOwn, kRdOwnNoData };
enum ReadEvent : int { kGoEvent, kDataEvent, kInstallEvent };

const char *read_kind_name(int kind) {
  static const char *names[] = {"RdAny", "RdShared", "RdOwn", "RdOwnNoData"};
  return names[kind];
}

uint32_t read_kind_opcode(int kind) {
  namespace q = iny::d2h_req;
  static const uint32_t ops[] = {q::RdAny, q::RdShared, q::RdOwn, q::RdOwnNoData};
  return ops[kind];
}

// The GO states each request allows, taken in turn.
uint32_t go_state_for(int kind, int n) {
  namespace g = iny::go_state;
  static const uint32_t any[] = {g::E, g::M, g::S, g::I, g::Err};
  static const uint32_t shared[] = {g::S, g::I, g::Err};
  static const uint32_t own[] = {g::E, g::M, g::Err};
  if (kind == kRdAny) return any[n % 5];
  if (kind == kRdShared) return shared[n % 3];
  return own[n % 3];
}

const char *go_name(uint32_t state) {
  static const char *names[] = {"GO-I", "GO-S", "GO-E", "GO-M", "GO-Err"};
  return names[state];
}

// The host answers with exactly `state`, or with E (the default) when state is negative.
void go_knobs(HostKnobs &k, int state) {
  namespace g = iny::go_state;
  k.go_err = state == static_cast<int>(g::Err) ? 1.0 : 0.0;
  k.go_i = state == static_cast<int>(g::I) ? 1.0 : 0.0;
  k.go_s = state == static_cast<int>(g::S) ? 1.0 : 0.0;
  k.go_m = state == static_cast<int>(g::M) ? 1.0 : 0.0;
}

AxiBurst read_trigger(Rng &rng, int kind, uint64_t x, uint8_t id) {
  if (kind == kRdOwn) return write_of(rng, x, id, iny::write_class::Ownership, true);
  if (kind == kRdOwnNoData) return write_of(rng, x, id, iny::write_class::Ownership, false);
  return read_burst(x, id);
}

struct ReadReach {
  Reach *go[2];
  Reach *data;
  Reach *install;
};

// X's read request is answered with its GO on H2D Rsp in a planned cycle, alone or beside the GO of another read,
// and its H2D Data `skew` cycles from the GO. The install shows as the R or B of the operation that missed.
bool read_round(Bench &b, Sweep &w, Rng &rng, int kind, int event, int lanes, int skew, const Stim &s,
                ReadReach &at) {
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  set_ctrl(b, b.csr.clean_policy, kind == kRdShared);
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();
  const bool has_data = kind != kRdOwnNoData;
  if (!has_data) skew = 0;

  h.knobs.hold_answers = true;
  uint64_t z = 0;
  LinkEvent req;
  if (lanes != kAlone) {
    z = w.line((bank_of(r.x) + 1 + r.index / 4) % 4);
    b.engines[(r.port + 1) % kPorts]->push(read_burst(z, 9));
    if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, z, -1, &req); }, 2000,
                     "the companion read"))
      return false;
  }
  b.engines[r.port]->push(read_trigger(rng, kind, r.x, 1));
  const int opcode = static_cast<int>(read_kind_opcode(kind));
  if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, r.x, opcode, &req); }, 2000,
                   "the read request of X"))
    return false;
  const uint32_t cqid = req.id;
  b.run(4);

  // The answer runs in the drive after its release, the GO waits for the planned cycle, and the data goes out
  // data_delay cycles after the answer.
  const uint32_t state = go_state_for(kind, r.index);
  Plan plan;
  const size_t timeline_from = h.events.size();
  const uint64_t go_at = b.cycle() + kLead;
  const uint64_t release = go_at - 2 - static_cast<uint64_t>(std::max(0, -skew));
  const uint64_t data_at = static_cast<uint64_t>(static_cast<int64_t>(go_at) + skew);
  const std::string key = std::string(read_kind_name(kind)) + " install";
  const uint64_t planned = event == kGoEvent ? go_at
                           : event == kDataEvent
                               ? data_at
                               : std::max(go_at, has_data ? data_at : go_at) + static_cast<uint64_t>(w.lat(key, 8));
  h.hold_h2d_rsp(go_at);
  plan.at(release, [&b, &r, &h, state, data_at, release] {
    go_knobs(h.knobs, static_cast<int>(state));
    h.knobs.data_delay = static_cast<int>(data_at - release - 1);
    b.host.release_answer(r.x, b.cycle());
  });
  plan.at(release + 1, [&h] {
    go_knobs(h.knobs, -1);
    h.knobs.data_delay = 2;
  });
  if (lanes == kBehind) plan.at(release - 1, [&b, z] { b.host.release_answer(z, b.cycle()); });
  if (lanes == kAhead) plan.at(go_at - 1, [&b, z] { b.host.release_answer(z, b.cycle()); });
  if (!place(b, w, plan, r, s, planned, rng) || !plan.run(b)) return false;

  LinkEvent go, data;
  size_t index = 0;
  auto answered = [&] {
    const Op *op = nullptr;
    for (size_t i = r.ops_from; i < w.probe.ops.size(); ++i)
      if (w.probe.ops[i].port == r.port && w.probe.ops[i].line == r.x) op = &w.probe.ops[i];
    return op && op->answered ? op : nullptr;
  };
  b.run_until([&] { return answered() || b.cycle() > planned + kLate; }, kLate + 200, "the install of X");
  const bool go_seen = find_cqid(h, timeline_from, Link::H2dRsp, cqid, iny::h2d_rsp::GO, &go, &index);
  const bool data_seen = has_data && find_event(h, timeline_from, Link::H2dData, r.x, -1, &data);
  const Op *op = answered();
  if (!go_seen || (has_data && !data_seen) || !op)
    FAIL(b, "round %d: %s of line 0x%llx: GO %d, data %d, answer %d", r.index, read_kind_name(kind), ull(r.x),
         go_seen, data_seen, op != nullptr);
  const uint64_t installed = op ? op->answer : planned;
  const bool trigger_failed = op && op->resp != iny::axi_resp::OKAY;
  if (!settle(b, "the end of the round")) return false;
  calibrate_axi(w, r);

  if (!s.snoop && !s.axi) {
    if (go_seen && op) {
      const uint64_t last = has_data && data_seen ? std::max(go.cycle, data.cycle) : go.cycle;
      w.latency[key] = static_cast<int64_t>(installed) - static_cast<int64_t>(last);
    }
  } else if (event == kGoEvent) {
    Reach &reach = *at.go[go_seen ? lane_of(h, index) : lanes == kBehind];
    reach.unseen += !go_seen;
    tally(b, w, r, s, go_seen ? go.cycle : planned, reach);
  } else if (event == kDataEvent) {
    at.data->unseen += !data_seen;
    tally(b, w, r, s, data_seen ? data.cycle : planned, *at.data);
  } else {
    at.install->unseen += !op;
    tally(b, w, r, s, installed, *at.install, planned);
  }

  // The operation that missed fails exactly on GO-Err. Every other operation completes with OKAY.
  const bool err = state == iny::go_state::Err;
  if (op && trigger_failed != err)
    FAIL(b, "round %d: %s of line 0x%llx answered %s after %s", r.index, read_kind_name(kind), ull(r.x),
         trigger_failed ? "SLVERR" : "OKAY", go_name(state));
  auto own = [&](const Op &o) { return err && o.port == r.port && o.line == r.x; };
  expect_answers(b, w, r, own, never);
  return !b.fatal();
}

bool read_kind_sweep(Bench &b, Sweep &w, Rng &rng, int kind) {
  const std::string name = read_kind_name(kind);
  ReadReach at;
  at.go[0] = &w.window(name + " GO on lane 0");
  at.go[1] = &w.window(name + " GO on lane 1");
  at.data = kind != kRdOwnNoData ? &w.window(name + " H2D Data") : nullptr;
  at.install = &w.window(name + " install, at the R or B");
  static const int skews[] = {-6, -2, 0, 1, 3, 8};
  int n = 0;
  auto skew = [&] { return skews[n++ % 6]; };
  if (!read_round(b, w, rng, kind, kInstallEvent, kAlone, 0, Stim(), at)) return false;
  auto go0 = [&](const Stim &s) {
    return read_round(b, w, rng, kind, kGoEvent, n % 2 ? kAhead : kAlone, skew(), s, at);
  };
  auto go1 = [&](const Stim &s) { return read_round(b, w, rng, kind, kGoEvent, kBehind, skew(), s, at); };
  auto data = [&](const Stim &s) { return read_round(b, w, rng, kind, kDataEvent, kAlone, skew(), s, at); };
  auto install = [&](const Stim &s) { return read_round(b, w, rng, kind, kInstallEvent, kAlone, skew(), s, at); };
  if (!sweep_window(b, w, *at.go[0], true, go0) || !sweep_window(b, w, *at.go[1], false, go1)) return false;
  if (at.data && !sweep_window(b, w, *at.data, false, data)) return false;
  return sweep_window(b, w, *at.install, true, install);
}

// TIMEOUTS AND LINK-DOWN
constexpr uint32_t kTick = 16;  // TIMEOUT_TICK, so a tracker times out 112 to 128 cycles after allocation
constexpr int kTimeoutLow = -20;  // the SLVERR shows a timeout about ten cycles after it happens

struct HeldCase {
  const char *name;
  int kind;           // a write kind, or a read kind with `read`
  bool read;
  bool issued;        // the request goes out, otherwise D2H Req credits hold it back
  bool pulled;        // link-down only: the first answer arrives 0 to 4 cycles ahead of it
  uint32_t cls;       // the class of the write that parks on an evict
  bool second = false;  // a second write of X parks on the tracker of the first
};

const HeldCase kTimeoutCases[] = {
    {"DirtyEvict", kDirtyEvict, false, true, false, iny::write_class::Strong},
    {"DirtyEvict not issued, strong write parked", kDirtyEvict, false, false, false, iny::write_class::Strong},
    {"DirtyEvict not issued, weak write parked", kDirtyEvict, false, false, false, iny::write_class::Weak},
    {"DirtyEvict not issued, flush write parked", kDirtyEvict, false, false, false, iny::write_class::Flush},
    {"CleanEvictNoData", kCleanEvictNoData, false, true, false, iny::write_class::Strong},
    {"ItoMWr", kItoMWr, false, true, false, iny::write_class::Strong},
    {"WOWrInvF", kWOWrInvF, false, true, false, iny::write_class::Strong},
    {"CLFlush", kClflush, false, true, false, iny::write_class::Strong},
    {"RdAny", kRdAny, true, true, false, iny::write_class::Strong},
    {"RdOwn", kRdOwn, true, true, false, iny::write_class::Strong},
};

const HeldCase kLinkCases[] = {
    {"DirtyEvict", kDirtyEvict, false, true, false, iny::write_class::Strong},
    {"ItoMWr", kItoMWr, false, true, false, iny::write_class::Strong},
    {"DirtyEvict with GO_WritePull", kDirtyEvict, false, true, true, iny::write_class::Strong},
    {"WOWrInvF with Fast_GO_WritePull", kWOWrInvF, false, true, true, iny::write_class::Strong},
    {"RdAny", kRdAny, true, true, false, iny::write_class::Strong},
};

// The class of a write parked on an evict is fixed per case, because each takes its own time to wake and answer,
// and with it the tick the timeout falls on moves.
AxiBurst held_trigger(Rng &rng, const HeldCase &c, uint64_t x) {
  return c.read ? read_trigger(rng, c.kind, x, 1) : trigger_burst(rng, c.kind, x, 1, static_cast<int>(c.cls));
}

const Op *trigger_op(const Sweep &w, const Round &r) {
  for (size_t i = r.ops_from; i < w.probe.ops.size(); ++i)
    if (w.probe.ops[i].port == r.port && w.probe.ops[i].line == r.x) return &w.probe.ops[i];
  return nullptr;
}

uint32_t timeout_count(Bench &b) { return csr_read(b, INY_REG_ERR_COUNT(INY_ERR_TIMEOUT)); }

// THE TIMEOUT AT THE LOG
// The first error is re-armed and irq raised by TIMEOUT alone, so that the rise of irq dates the event. The bit
// sets on the edge after the event reaches the log, and irq follows it a cycle later.
constexpr uint64_t kIrqLag = 2;

uint64_t arm_timeout_record(Bench &b) {
  csr_write(b, INY_REG_IRQ_ENABLE, 1u << INY_ERR_TIMEOUT);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  csr_write(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_TIMEOUT);
  b.run(kIrqLag + 1);
  return b.cycle();
}

// Hands the recorded TIMEOUT to the scoreboard, which judges the operations parked on that tracker and the snoop
// that met it. A TIMEOUT counted but not recorded, or recorded for another line, fails the round.
void pass_timeout_record(Bench &b, int round, uint64_t x, uint64_t armed, uint32_t logged) {
  const uint32_t first = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  const uint64_t addr = csr_read(b, INY_REG_ERR_FIRST_ADDR_LO) |
                        static_cast<uint64_t>(csr_read(b, INY_REG_ERR_FIRST_ADDR_HI)) << 32;
  const bool recorded = (first & INY_ERR_FIRST_VALID_MASK) &&
                        (first & INY_ERR_FIRST_CLASS_MASK) >> INY_ERR_FIRST_CLASS_SHIFT == INY_ERR_TIMEOUT;
  const uint32_t id = (first & INY_ERR_FIRST_ID_MASK) >> INY_ERR_FIRST_ID_SHIFT;
  if (!logged) {
    if (recorded) FAIL(b, "round %d: TIMEOUT recorded with no TIMEOUT counted", round);
    return;
  }
  if (!recorded || b.irq_rose_at <= armed || (addr >> 6) != x) {
    FAIL(b, "round %d: TIMEOUT counted for line 0x%llx, recorded %d for line 0x%llx, irq rose at %llu", round, ull(x),
         recorded, ull(addr >> 6), ull(b.irq_rose_at));
    return;
  }
  b.scoreboard.timeout_logged(id, x, b.irq_rose_at - kIrqLag);
}

// X's request is never answered until its tracker has timed out. The timeout shows as the SLVERR of the
// operation that made the request, or of the write parked on an evict.
bool timeout_round(Bench &b, Sweep &w, Rng &rng, const HeldCase &c, int phase, const Stim &s, Reach *reach) {
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  if (!c.read && !prepare(b, rng, c.kind, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();
  const uint32_t before = timeout_count(b);

  // The reads that use up the credits are answered, so only write-tracker requests are held there.
  if (c.issued)
    h.knobs.hold_answers = true;
  else
    h.knobs.hold_writes = true;
  if (!c.issued && !starve_credits(b, w, rng, false)) return false;
  const uint64_t armed = arm_timeout_record(b);

  // The operation goes in on one phase of the tick, so its timeout comes the same number of cycles later. A second
  // write of X follows once the first has its tracker.
  while (b.cycle() % kTick != static_cast<uint64_t>(phase) && !b.fatal()) b.step();
  Plan plan;
  const uint64_t push = b.cycle() + kTick;
  const std::string key = std::string("timeout ") + c.name + " on phase " + std::to_string(phase);
  const uint64_t planned = push + static_cast<uint64_t>(w.lat(key, 8 * kTick));
  const AxiBurst trigger = held_trigger(rng, c, r.x);
  plan.at(push, [&b, &r, trigger] { b.engines[r.port]->push(trigger); });
  const int second_port = (r.port + 1) % kPorts == r.axi_port ? (r.port + 3) % kPorts : (r.port + 1) % kPorts;
  if (c.second) {
    const AxiBurst again = trigger_burst(rng, c.kind, r.x, 2);
    plan.at(push + kSettle, [&b, second_port, again] { b.engines[second_port]->push(again); });
  }
  if (!place(b, w, plan, r, s, planned, rng) || !plan.run(b)) return false;
  b.run_until([&] { return (trigger_op(w, r) && trigger_op(w, r)->answered) || b.cycle() > planned + kLate; },
              planned + kLate + 100 - b.cycle(), "the timeout of X");
  const Op *op = trigger_op(w, r);
  const bool seen = op && op->answered;
  const uint64_t event = seen ? op->answer : planned;
  if (!reach && seen) w.latency[key] = static_cast<int64_t>(event - push);

  // The late answer waits until the snoop and the AXI operation have had time to meet the orphaned tracker.
  LinkEvent snoop;
  b.run_until([&] { return (!s.snoop || find_event(h, r.events_from, Link::H2dReq, r.x, -1, &snoop)) &&
                           (!s.axi || axi_op(w, r)); }, 2000, "the snoop and the AXI operation of X");
  b.run(kSettle);
  if (!settle(b, "the late answer of X")) return false;
  calibrate_axi(w, r);
  const uint32_t logged = timeout_count(b) - before;
  pass_timeout_record(b, r.index, r.x, armed, logged);

  // An issued request always times out, and so does every operation of X in the round. An evict held by
  // credits may be cancelled by the snoop first, and then nothing times out. Once TIMEOUT is logged, the writes
  // parked on the tracker fail whatever the snoop did after it.
  op = trigger_op(w, r);
  const bool failed = op && op->answered && op->resp != iny::axi_resp::OKAY;
  const bool cancellable = !c.issued && is_evict_kind(c.kind);
  if (!cancellable && (!failed || logged != 1))
    FAIL(b, "round %d: %s of line 0x%llx: operation %s, %u TIMEOUT logged, expected SLVERR and 1", r.index, c.name,
         ull(r.x), failed ? "SLVERR" : "OKAY", logged);
  if (cancellable && logged != (failed ? 1u : 0u))
    FAIL(b, "round %d: %s of line 0x%llx: operation %s with %u TIMEOUT logged", r.index, c.name, ull(r.x),
         failed ? "SLVERR" : "OKAY", logged);
  const Op *second = nullptr;
  for (size_t i = r.ops_from; c.second && i < w.probe.ops.size(); ++i)
    if (w.probe.ops[i].port == second_port && w.probe.ops[i].line == r.x) second = &w.probe.ops[i];
  if (c.second && !second) FAIL(b, "round %d: the second write of line 0x%llx was never accepted", r.index, ull(r.x));
  auto on_x = [&](const Op &o) { return o.line == r.x; };
  auto parked_x = [&](const Op &o) {
    return c.issued ? o.line == r.x : logged && (&o == op || &o == second);
  };
  expect_answers(b, w, r, on_x, parked_x);
  if (!reach) return !b.fatal();
  reach->unseen += !seen;
  tally(b, w, r, s, event, *reach, planned);
  return !b.fatal();
}

// A tracker times out on the eighth tick after its allocation, which comes a few cycles after the AXI operation,
// give or take a cycle or two. Pushed on every other phase of the tick, the timeout jumps a tick once, and the
// phases a quarter, a half and three quarters of a tick after that jump keep it clear of the boundary.
bool timeout_phases(Bench &b, Sweep &w, Rng &rng, const HeldCase &c, std::vector<int> *phases) {
  const int tick = static_cast<int>(kTick);
  std::map<int, int64_t> at;  // timeout from the start of the tick period of the push
  for (int p = 0; p < tick; p += 2) {
    if (!timeout_round(b, w, rng, c, p, Stim(), nullptr)) return false;
    at[p] = w.lat(std::string("timeout ") + c.name + " on phase " + std::to_string(p), 0) + p;
  }
  int jump = 0;
  for (int p = 2; p < tick; p += 2)
    if (at[p] != at[p - 2]) jump = p;
  phases->clear();
  for (int quarter = 1; quarter <= 3; ++quarter) phases->push_back((jump + quarter * tick / 4) % tick);
  printf("%s: %s times out", g_test, c.name);
  for (int p : *phases) printf(" %lld", static_cast<long long>(at[p] - p));
  printf(" cycles after an AXI operation pushed on phases %d, %d and %d of the tick\n", (*phases)[0], (*phases)[1],
         (*phases)[2]);
  return !b.fatal();
}

// The link goes down in a planned cycle while X's request is out, or just after its first answer.
bool link_round(Bench &b, Sweep &w, Rng &rng, const HeldCase &c, const Stim &s, Reach &reach) {
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  if (!c.read && !prepare(b, rng, c.kind, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();

  h.knobs.hold_answers = true;
  h.knobs.hold_follow = true;
  b.engines[r.port]->push(held_trigger(rng, c, r.x));
  LinkEvent req;
  const int opcode = static_cast<int>(c.read ? read_kind_opcode(c.kind) : kind_opcode(c.kind));
  if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, r.x, opcode, &req); }, 2000,
                   "the request of X"))
    return false;
  b.run(4);

  Plan plan;
  const uint64_t down = b.cycle() + kLead;
  if (c.pulled) {
    const uint64_t answer = down - static_cast<uint64_t>(r.index % 5);
    h.hold_h2d_rsp(answer);
    plan.at(answer - 2, [&b, &r] { b.host.release_answer(r.x, b.cycle()); });
  }
  plan.at(down, [&b] { b.set_link(false); });
  if (!place(b, w, plan, r, s, down, rng) || !plan.run(b)) return false;
  b.poll_status(rng.range(8, 40));
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the link to come back")) return false;
  if (!settle(b, "the end of the round")) return false;
  calibrate_axi(w, r);

  // Operations of X wait on its tracker until the link goes down unless the host had answered it, and then they
  // fail with the recovery.
  auto on_x = [&](const Op &o) { return o.line == r.x; };
  auto held_x = [&](const Op &o) { return !c.pulled && o.line == r.x; };
  expect_answers(b, w, r, on_x, held_x);
  tally(b, w, r, s, down, reach);
  return !b.fatal();
}

// RETIREMENT AND REUSE
// With the four victim entries held, at most 76 write trackers serve writes (interface specification, CQID map).
// X's tracker and 75 others are busy when X's last answer comes, and a write of another line waits for a tracker,
// so X's tracker is taken again for that line a few cycles after it retires.
constexpr int kServing = 76;

struct ReuseCase {
  const char *name;
  int kind;
  uint32_t message;   // the last H2D Rsp of X's request
  bool second;        // it follows a first message
  bool extcmp_first;
};

const ReuseCase kReuseCases[] = {
    {"DirtyEvict GO_WritePull", kDirtyEvict, iny::h2d_rsp::GO_WritePull, false, false},
    {"CleanEvictNoData GO-I", kCleanEvictNoData, iny::h2d_rsp::GO, false, false},
    {"ItoMWr GO_WritePull", kItoMWr, iny::h2d_rsp::GO_WritePull, false, false},
    {"WOWrInvF Fast_GO_WritePull after ExtCmp", kWOWrInvF, iny::h2d_rsp::Fast_GO_WritePull, true, true},
};

struct ReuseReach {
  Reach *message;
  Reach *last;
  int same_bank = 0, other_bank = 0;
};

bool reuse_round(Bench &b, Sweep &w, Rng &rng, const ReuseCase &c, const Stim &s, ReuseReach &at) {
  namespace wc = iny::write_class;
  HostModel &h = b.host;
  Round r = new_round(b, w, w.rounds % 4);
  if (!prepare(b, rng, c.kind, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();

  // An evict goes out ahead of a flush write, which then needs a CLFlush tracker and no write tracker.
  h.knobs.hold_answers = true;
  h.knobs.hold_follow = true;
  h.knobs.extcmp_first = c.extcmp_first ? 1.0 : 0.0;
  const AxiBurst trigger =
      is_evict_kind(c.kind) ? write_of(rng, r.x, 1, wc::Flush, false) : trigger_burst(rng, c.kind, r.x, 1);
  b.engines[r.port]->push(trigger);
  LinkEvent req;
  const int opcode = static_cast<int>(kind_opcode(c.kind));
  if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hReq, r.x, opcode, &req); }, 2000,
                   "the request of X"))
    return false;
  const uint32_t cqid = req.id;

  // the other trackers, then the write that waits
  const size_t fill_from = h.events.size();
  for (int i = 0; i < kServing - 1; ++i)
    b.engines[i % kPorts]->push(write_of(rng, w.line(i / kPorts % 4), static_cast<uint8_t>(i % 8), wc::Strong,
                                            false));
  auto issued = [&] {
    int n = 0;
    for (size_t i = fill_from; i < h.events.size(); ++i) n += h.events[i].channel == Link::D2hReq;
    return n;
  };
  const int cqids = static_cast<int>(iny::kCqidClflushBase - iny::kCqidWriteBase);
  if (!b.run_until([&] { return issued() >= cqids - 1; }, 4000, "the write CQIDs to run out")) return false;
  b.run(kSettle);
  const bool same_bank = r.index % 2;
  const uint64_t y = w.line(same_bank ? bank_of(r.x) : (bank_of(r.x) + 1 + r.index / 2 % 3) % 4);
  b.engines[r.axi_port == r.port ? (r.port + 1) % kPorts : r.port]->push(write_of(rng, y, 7, wc::Strong, false));
  b.run(kSettle);
  if (c.second) {
    h.release_answer(r.x, b.cycle());
    if (!b.run_until([&] { return h.held_follows() > 0; }, 2000, "the first answer of X")) return false;
    b.run(2);
  }

  Plan plan;
  const size_t timeline_from = h.events.size();
  const uint64_t planned = b.cycle() + kLead;
  release_at(b, plan, r, c.second, planned);
  if (!place(b, w, plan, r, s, planned, rng) || !plan.run(b)) return false;

  LinkEvent msg, pull;
  auto arrived = [&] { return find_cqid(h, timeline_from, Link::H2dRsp, cqid, static_cast<int>(c.message), &msg); };
  auto pulled = [&] { return find_event(h, timeline_from, Link::D2hData, r.x, 0, &pull); };
  const bool with_data = c.message != iny::h2d_rsp::GO;
  b.run_until([&] { return (arrived() && (!with_data || pulled())) || b.cycle() > planned + kLate; }, kLate + 100,
              "the last answer of X");
  const bool seen = arrived();
  if (!seen) FAIL(b, "round %d: %s of line 0x%llx never transferred", r.index, c.name, ull(r.x));
  const uint64_t event = seen ? msg.cycle : planned;
  const uint64_t last = with_data && pulled() ? std::max(event, pull.cycle) : event;
  h.knobs.extcmp_first = 0.3;
  if (!settle(b, "the writes that held the trackers")) return false;
  calibrate_axi(w, r);

  const std::string key = std::string("reuse ") + c.name + " to its last message";
  if (!s.snoop && !s.axi) {
    w.latency[key] = static_cast<int64_t>(last) - static_cast<int64_t>(planned);
  } else {
    (same_bank ? at.same_bank : at.other_bank) += 1;
    at.message->unseen += !seen;
    tally(b, w, r, s, event, *at.message);
    const int delay = static_cast<int>(w.lat(key, 0));
    if (seen) tally(b, w, r, s, last, *at.last, planned + static_cast<uint64_t>(delay), delay);
  }
  expect_answers(b, w, r, never, never);
  return !b.fatal();
}

bool reuse_case(Bench &b, Sweep &w, Rng &rng, const ReuseCase &c) {
  ReuseReach at;
  at.message = &w.window(std::string(c.name) + " with every tracker busy");
  at.last = &w.window(std::string(c.name) + " with every tracker busy, from the later of it and the pull data");
  if (!reuse_round(b, w, rng, c, Stim(), at)) return false;
  auto round = [&](const Stim &s) { return reuse_round(b, w, rng, c, s, at); };
  if (!sweep_window(b, w, *at.message, false, round)) return false;
  const int delay = static_cast<int>(w.lat(std::string("reuse ") + c.name + " to its last message", 0));
  if (!retry_window(b, w, *at.last, delay, round)) return false;
  printf("%s: %s, the waiting write in the bank of X in %d rounds and in another bank in %d\n", g_test, c.name,
         at.same_bank, at.other_bank);
  return !b.fatal();
}

bool begin(Bench &b, Sweep &w, const char *name, uint64_t group) {
  g_test = name;
  w.group = group;
  w.probe.attach(b);
  return !b.fatal();
}

bool finish(Bench &b, Sweep &w) {
  if (!settle(b, "the end of the test")) return false;
  answer_knobs(b.host.knobs, nullptr);
  report(b, w);
  OpProbe::detach(b);
  return !b.fatal();
}

bool issue_sweep(Bench &b, Rng &rng, const char *name, uint64_t group, int first, int last) {
  Sweep w;
  if (!begin(b, w, name, group)) return false;
  for (int kind = first; kind <= last; ++kind) {
    const std::string window = std::string(kind_name(kind)) + " issue";
    Reach *lanes[2] = {&w.window(window + " on lane 0"), &w.window(window + " on lane 1")};
    for (int plan = 0; plan < kLanePlans; ++plan)
      if (!issue_round(b, w, rng, kind, plan, Stim(), lanes)) return false;
    int n = 0;
    auto lane0 = [&](const Stim &s) { return issue_round(b, w, rng, kind, n++ % 2 ? kAhead : kAlone, s, lanes); };
    auto lane1 = [&](const Stim &s) { return issue_round(b, w, rng, kind, kBehind, s, lanes); };
    if (!sweep_window(b, w, *lanes[0], true, lane0) || !sweep_window(b, w, *lanes[1], false, lane1)) return false;
  }
  return finish(b, w);
}

bool answer_sweep(Bench &b, Rng &rng, const char *name, uint64_t group, const std::vector<int> &kinds) {
  Sweep w;
  if (!begin(b, w, name, group)) return false;
  for (const AnswerCase &c : kAnswerCases)
    if (std::find(kinds.begin(), kinds.end(), c.kind) != kinds.end() && !answer_case(b, w, rng, c)) return false;
  return finish(b, w);
}

bool timeout_sweep(Bench &b, Rng &rng, const char *name, uint64_t group, const std::vector<HeldCase> &cases) {
  Sweep w;
  if (!begin(b, w, name, group)) return false;
  set_tick(b, kTick);
  for (const HeldCase &c : cases) {
    Reach &reach = w.window(std::string(c.name) + " timeout, at the SLVERR", kTimeoutLow);
    std::vector<int> phases;
    if (!timeout_phases(b, w, rng, c, &phases)) return false;
    int n = 0;
    auto round = [&](const Stim &s) { return timeout_round(b, w, rng, c, phases[n++ % 3], s, &reach); };
    if (!sweep_window(b, w, reach, false, round)) return false;
  }
  set_tick(b, 0);
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_TIMEOUT), 0);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  csr_write(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_TIMEOUT);
  csr_write(b, INY_REG_IRQ_ENABLE, 0);
  return finish(b, w);
}

std::vector<HeldCase> timeout_cases(size_t first, size_t last) {
  return std::vector<HeldCase>(kTimeoutCases + first, kTimeoutCases + last + 1);
}

}  // namespace

// ISSUE OF A WRITE-TRACKER REQUEST
// X's request waits for a D2H Req credit, alone or beside an older or a younger request of another line, and
// goes out on lane 0 or lane 1 when the credits come back. A snoop of X, an AXI operation of X, or both, land in
// every cycle from 12 before to 8 after the request transfers (a request that a snoop cancels counts from its
// planned cycle). The scoreboard checks every message and answer against the reference model, and every
// operation must complete with OKAY.
bool body_tracker_window_issue_evict(Bench &b, Rng &rng) {
  return issue_sweep(b, rng, "tracker_window_issue_evict", 0x1C0, kDirtyEvict, kCleanEvictNoData);
}

bool body_tracker_window_issue_write(Bench &b, Rng &rng) {
  return issue_sweep(b, rng, "tracker_window_issue_write", 0x1C1, kWrInv, kWOWrInvF);
}

// ANSWERS TO A WRITE-TRACKER REQUEST
// Each answer message of each write-tracker request, and the GO-I of a CLFlush, transfers in a planned cycle on
// H2D Rsp lane 0 alone, on lane 0 beside the GO of another read, or on lane 1 behind it. A snoop of X, an AXI
// operation of X, or both, land in every cycle from 12 before to 8 after it, and for a message that ends the
// tracker also around the later of it and the pull data. The scoreboard checks everything against the reference
// model, and the write of X must fail exactly when its own request is answered with an error.
bool body_tracker_window_answer_evict(Bench &b, Rng &rng) {
  return answer_sweep(b, rng, "tracker_window_answer_evict", 0x1C2,
                      {kDirtyEvict, kCleanEvict, kCleanEvictNoData, kClflush});
}

bool body_tracker_window_answer_strong(Bench &b, Rng &rng) {
  return answer_sweep(b, rng, "tracker_window_answer_strong", 0x1C3, {kWrInv, kItoMWr});
}

bool body_tracker_window_answer_weak(Bench &b, Rng &rng) {
  return answer_sweep(b, rng, "tracker_window_answer_weak", 0x1C4, {kWOWrInv, kWOWrInvF});
}

// READ TRACKERS
// X's RdAny, RdShared, RdOwn or RdOwnNoData is answered with every GO state it allows, the GO in a planned cycle
// on H2D Rsp lane 0 alone, on lane 0 beside the GO of another read, or on lane 1 behind it, and the H2D Data from
// 6 cycles before to 8 after the GO. A snoop of X, an AXI operation of X, or both, land in every cycle from 12
// before to 8 after the GO, the H2D Data and the install (the R or B of the operation that missed). The
// scoreboard checks every answer against the reference model, the operation that missed must fail exactly on
// GO-Err, and every other operation must complete with OKAY.
bool body_tracker_window_read(Bench &b, Rng &rng) {
  Sweep w;
  if (!begin(b, w, "tracker_window_read", 0x1C5)) return false;
  if (!read_kind_sweep(b, w, rng, kRdAny) || !read_kind_sweep(b, w, rng, kRdShared)) return false;
  set_ctrl(b, b.csr.clean_policy, false);
  return finish(b, w);
}

bool body_tracker_window_own(Bench &b, Rng &rng) {
  Sweep w;
  if (!begin(b, w, "tracker_window_own", 0x1C6)) return false;
  if (!read_kind_sweep(b, w, rng, kRdOwn) || !read_kind_sweep(b, w, rng, kRdOwnNoData)) return false;
  return finish(b, w);
}

// TIMEOUTS
// With TIMEOUT_TICK at 16, X's request is never answered until its tracker times out: a DirtyEvict (also one held
// back by D2H Req credits, with a strong, weak or flush write parked on it) and a CleanEvictNoData, or an ItoMWr, a
// WOWrInvF, a CLFlush, a RdAny and a RdOwn. A snoop of X or an AXI operation of X lands in every cycle from 20
// before to 8 after the SLVERR that shows the timeout, then the late answer comes. Every operation of X in the
// round must fail and exactly one TIMEOUT is logged, unless the snoop cancelled an evict that had not gone out, and
// then either the write parked on it fails and one TIMEOUT is logged, or neither.
bool body_tracker_window_timeout_evict(Bench &b, Rng &rng) {
  return timeout_sweep(b, rng, "tracker_window_timeout_evict", 0x1C7, timeout_cases(0, 4));
}

bool body_tracker_window_timeout(Bench &b, Rng &rng) {
  return timeout_sweep(b, rng, "tracker_window_timeout", 0x1CA, timeout_cases(5, 9));
}

bool held_write_timeouts(Bench &b, Rng &rng, const char *name, uint64_t group, const std::vector<HeldWrite> &writes) {
  std::vector<HeldCase> cases;
  for (const HeldWrite &held : writes) {
    int kind = kDirtyEvict;
    while (kind < kClflush && kind_opcode(kind) != held.opcode) ++kind;
    cases.push_back({held.name, kind, false, false, false, held.cls, held.second});
  }
  return timeout_sweep(b, rng, name, group, cases);
}

// LINK-DOWN
// link_up falls in a planned cycle while X's request is out, or 0 to 4 cycles after its first answer. A snoop of X
// lands in every cycle from 12 before to 1 before, and an AXI operation of X from 12 before to the cycle itself.
// Operations of X that waited on its unanswered tracker must fail, and the scoreboard checks the rest.
bool body_tracker_window_link(Bench &b, Rng &rng) {
  Sweep w;
  if (!begin(b, w, "tracker_window_link", 0x1C8)) return false;
  for (const HeldCase &c : kLinkCases) {
    Reach &reach = w.window(std::string(c.name) + ", link_up falling", kLow, 0, -1);
    auto round = [&](const Stim &s) { return link_round(b, w, rng, c, s, reach); };
    if (!sweep_window(b, w, reach, false, round)) return false;
  }
  return finish(b, w);
}

// RETIREMENT AND REUSE
// X's DirtyEvict, CleanEvictNoData, ItoMWr or WOWrInvF holds one of 76 busy write trackers, and a strong write of
// another line, in the bank of X or in another, waits for a tracker. X's last answer comes in a planned cycle,
// and a snoop of X, an AXI operation of X, or both, land in every cycle from 12 before to 8 after it and after the
// later of it and the pull data, while X's tracker retires and is taken again. The scoreboard checks everything
// against the reference model, and every operation must complete with OKAY.
bool body_tracker_window_reuse(Bench &b, Rng &rng) {
  Sweep w;
  if (!begin(b, w, "tracker_window_reuse", 0x1C9)) return false;
  for (const ReuseCase &c : kReuseCases)
    if (!reuse_case(b, w, rng, c)) return false;
  return finish(b, w);
}

namespace {

// FRESH OPERATIONS AFTER THE CANCEL OF AN ORPHAN
// Offsets of the fresh operation from the snoop's D2H Rsp, per kind, and the rounds that put it after that
// response while the last parked write had not been answered yet.
struct MarkReach {
  std::map<int, std::map<int64_t, int>> offsets;
  std::map<int, int> behind_parked;
  int cancelled = 0, rounds = 0;
};

constexpr int kChain = 10;  // writes of X parked at the orphaning, the first one included

// X is M and the strong write S1 evicts it. The DirtyEvict W cannot go out for lack of D2H Req credits, S1 parks
// on W and nine more strong, flush and weak writes of X park behind S1. W times out, and a SnpInv of X arrives
// `snoop_at` cycles after the planned SLVERR of S1, so it cancels the orphaned W. A fresh operation of X is accepted
// `probe_at` cycles from the snoop's H2D Req. Every parked write was waiting at the orphaning and must fail. The
// fresh operation must complete with OKAY once the snoop has answered, because from then on no tracker of X exists,
// and ORPHAN_COUNT must drop to 0 with the cancel.
bool mark_round(Bench &b, Sweep &w, Rng &rng, int phase, int snoop_at, int probe_at, int kind, MarkReach &at) {
  HostModel &h = b.host;
  const HeldCase &c = kTimeoutCases[1];
  Round r = new_round(b, w, w.rounds % 4);
  if (!prepare(b, rng, kDirtyEvict, r.x)) return false;
  r.events_from = h.events.size();
  r.ops_from = w.probe.ops.size();
  const uint32_t before = timeout_count(b);
  r.axi_port = (r.port + 1) % kPorts;

  h.knobs.hold_writes = true;
  if (!starve_credits(b, w, rng, false)) return false;
  while (b.cycle() % kTick != static_cast<uint64_t>(phase) && !b.fatal()) b.step();
  const uint64_t push = b.cycle() + kTick;
  const std::string key = std::string("timeout ") + c.name + " on phase " + std::to_string(phase);
  const uint64_t planned = push + static_cast<uint64_t>(w.lat(key, 8 * kTick));
  const uint64_t snoop_cycle = planned + static_cast<uint64_t>(snoop_at);
  if (!h.snoop(r.x, iny::h2d_req::SnpInv, true, snoop_cycle)) {
    FAIL(b, "round %d: the host refused a snoop of line 0x%llx", r.index, ull(r.x));
    return false;
  }
  static const uint32_t classes[] = {iny::write_class::Strong, iny::write_class::Flush, iny::write_class::Weak};
  Plan plan;
  const AxiBurst first = trigger_burst(rng, kDirtyEvict, r.x, 1, iny::write_class::Strong);
  plan.at(push, [&b, &r, first] { b.engines[r.port]->push(first); });
  for (int j = 1; j < kChain; ++j) {
    const uint32_t cls = classes[j % 3];
    const AxiBurst parked = write_of(rng, r.x, static_cast<uint8_t>(1 + j), cls, cls == iny::write_class::Weak);
    const int port = (r.port + 2 + j % 3) % kPorts;  // never the fresh operation's port
    plan.at(push + 4 + static_cast<uint64_t>(j), [&b, port, parked] { b.engines[port]->push(parked); });
  }
  const AxiBurst fresh = probe_burst(rng, kind, r.x, static_cast<uint8_t>(12 + r.index % 4));
  r.axi_write = fresh.write;
  const int64_t lead = w.lat(fresh.write ? "AXI write accept" : "AXI read accept", 1);
  plan.at(static_cast<uint64_t>(static_cast<int64_t>(snoop_cycle) + probe_at - lead), [&b, &r, fresh] {
    b.engines[r.axi_port]->push(fresh);
    r.axi_push = b.cycle();
  });
  if (!plan.run(b)) return false;

  LinkEvent snoop, answer;
  if (!b.run_until([&] { return find_event(h, r.events_from, Link::D2hRsp, r.x, -1, &answer) && axi_op(w, r); },
                   2000, "the snoop answer and the fresh operation of X"))
    return false;
  b.run(20);
  const uint32_t orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  if (!settle(b, "the end of the round")) return false;
  calibrate_axi(w, r);
  find_event(h, r.events_from, Link::H2dReq, r.x, -1, &snoop);

  const uint32_t logged = timeout_count(b) - before;
  const Op *probe = axi_op(w, r);
  std::vector<const Op *> parked;
  for (size_t i = r.ops_from; i < w.probe.ops.size(); ++i) {
    const Op &op = w.probe.ops[i];
    if (op.line == r.x && &op != probe) parked.push_back(&op);
  }
  if (!probe || !probe->answered || static_cast<int>(parked.size()) != kChain) {
    FAIL(b, "round %d: the fresh operation or one of the %d parked writes of line 0x%llx is missing", r.index,
         kChain, ull(r.x));
    return false;
  }
  const bool orphaned = logged == 1;
  int parked_failed = 0;
  uint64_t tail = 0;
  for (const Op *op : parked) {
    if (!op->answered) FAIL(b, "round %d: a parked write of X on port %d was never answered", r.index, op->port);
    parked_failed += op->resp != iny::axi_resp::OKAY;
    tail = std::max(tail, op->answer);
  }
  LinkEvent data;
  const bool snoop_data = find_event(h, r.events_from, Link::D2hData, r.x, 1, &data);
  const bool evict_sent = find_event(h, r.events_from, Link::D2hReq, r.x, iny::d2h_req::DirtyEvict, &data);
  const bool slverr_probe = probe->resp != iny::axi_resp::OKAY;
  const int64_t offset = static_cast<int64_t>(probe->accept) - static_cast<int64_t>(answer.cycle);

  if (logged > 1) FAIL(b, "round %d: %u TIMEOUT events for one DirtyEvict", r.index, logged);
  if (snoop_data == evict_sent)
    FAIL(b, "round %d: the dirty line of X left %s", r.index, snoop_data ? "twice" : "never");
  if (orphaned && parked_failed != kChain)
    FAIL(b, "round %d: W timed out, yet %d of the %d writes parked on it answered OKAY", r.index,
         kChain - parked_failed, kChain);
  if (!orphaned && (parked_failed || slverr_probe))
    FAIL(b, "round %d: W was cancelled before its timeout, yet an operation of X answered SLVERR", r.index);
  if (orphaned && snoop_data) {
    ++at.cancelled;
    if (orphans != 0) FAIL(b, "round %d: ORPHAN_COUNT is %u after the snoop cancelled the orphaned W", r.index, orphans);
    if (offset >= 0 && slverr_probe)
      FAIL(b, "round %d: %s of X accepted at %llu, %lld cycles after the snoop answered %s at %llu, answered SLVERR "
           "(last parked write answered at %llu)", r.index, axi_kind_name(kind), ull(probe->accept),
           static_cast<long long>(offset), snoop_rsp_name(answer.opcode), ull(answer.cycle), ull(tail));
    ++at.offsets[kind][offset];
    at.behind_parked[kind] += offset >= 0 && probe->accept < tail;
  }
  if (orphaned && !snoop_data && orphans != 1)
    FAIL(b, "round %d: ORPHAN_COUNT is %u with W orphaned and not cancelled", r.index, orphans);
  ++at.rounds;
  if (b.options.verbose)
    printf("%s: round %d, %s, TIMEOUT %u, snoop at %llu answered %s at %llu, %d parked writes failed, the last "
           "answered at %llu, fresh %s at %+lld\n", g_test, r.index, axi_kind_name(kind), logged, ull(snoop.cycle),
           snoop_rsp_name(answer.opcode), ull(answer.cycle), parked_failed, ull(tail),
           slverr_probe ? "SLVERR" : "OKAY", static_cast<long long>(offset));
  return !b.fatal();
}

}  // namespace

// The fresh operation is a read, a partial ownership write or a partial weak write, accepted from 4 cycles before
// to 20 after the snoop's H2D Req, which lands 1 to 4 cycles after the planned SLVERR of S1.
bool body_tracker_window_timeout_mark(Bench &b, Rng &rng) {
  Sweep w;
  if (!begin(b, w, "tracker_window_timeout_mark", 0x1CC)) return false;
  set_tick(b, kTick);
  std::vector<int> phases;
  if (!timeout_phases(b, w, rng, kTimeoutCases[1], &phases)) return false;
  const int kinds[] = {kRead, kOwnPartial, kWeakPartial};
  MarkReach at;
  int n = 0;
  for (int kind : kinds)
    for (int probe_at = -4; probe_at <= 20; probe_at += 2, ++n)
      if (!mark_round(b, w, rng, phases[n % 3], 1 + n % 4, probe_at, kind, at)) return false;
  set_tick(b, 0);
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_TIMEOUT), 0);
  csr_write(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_TIMEOUT);

  printf("%s: %d rounds, %d with W orphaned and then cancelled by the snoop\n", g_test, at.rounds, at.cancelled);
  for (int kind : kinds) {
    std::set<int64_t> seen;
    for (const auto &entry : at.offsets[kind]) seen.insert(entry.first);
    printf("%s: %s accepted at%s from the snoop answer, %d of them after it while a parked write was unanswered\n", g_test,
           axi_kind_name(kind), offsets(seen).c_str(), at.behind_parked[kind]);
    if (!at.behind_parked[kind])
      FAIL(b, "no %s of X was accepted after the snoop answer while a parked write still waited", axi_kind_name(kind));
  }
  return finish(b, w);
}
