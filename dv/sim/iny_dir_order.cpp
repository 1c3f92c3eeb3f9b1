#include "iny_dir_order.h"

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;
namespace err_class = iny::err_class;

// HIT UNDER A MISS ON ANOTHER ID
// A read miss on one ID of port 0 is held at the host while reads that hit go out on other IDs of the same
// port. Responses of different IDs may return in any order, so every hit must return while the miss is still
// held. The hit latency, AR handshake to R, is printed with and without the miss outstanding.
bool body_hit_under_miss_id(Bench &b, Rng &) {
  HostModel &h = b.host;
  AxiEngine &e = *b.engines[0];
  constexpr int kHot = 48;
  constexpr int kRounds = 8;
  constexpr int kHitsPerRound = 6;
  constexpr uint64_t kHoldCycles = 1500;

  std::vector<uint64_t> hot;
  for (int k = 0; k < kHot; ++k) hot.push_back(bank_line(13, k % 4, (k / 4) % 16, k / 64));
  for (int k = 0; k < kHot; ++k) e.push(read_burst(hot[k], static_cast<uint8_t>(4 + k % 12)));
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the warm-up reads")) return false;

  struct Accept {
    uint64_t cycle;
    bool under;  // taken while the miss was held
  };
  std::array<std::deque<Accept>, kAxiIds> accepted;
  std::vector<uint32_t> alone, under;
  bool miss_held = false;
  int hits_back = 0, hits_under = 0;
  e.on_ar = [&](const AxiBurst &burst, uint64_t c) { accepted[burst.id].push_back({c, miss_held}); };
  e.on_r = [&](const AxiR &r) {
    if (accepted[r.id].empty()) return;
    const Accept taken = accepted[r.id].front();
    accepted[r.id].pop_front();
    if (r.id < 4) return;
    const uint32_t latency = static_cast<uint32_t>(r.cycle - taken.cycle);
    ++hits_back;
    if (taken.under) {
      under.push_back(latency);
      if (miss_held) ++hits_under;
    } else {
      alone.push_back(latency);
    }
  };

  // hits with nothing else outstanding
  for (int k = 0; k < kHitsPerRound; ++k) e.push(read_burst(hot[k], static_cast<uint8_t>(4 + k)));
  if (!b.run_until([&] { return all_idle(b); }, 4000, "the hits alone")) return false;

  int late_rounds = 0;
  for (int round = 0; round < kRounds && !b.fatal(); ++round) {
    h.knobs.hold_answers = true;
    const uint64_t fresh = bank_line(14, round % 4, round, 0);
    e.push(read_burst(fresh, static_cast<uint8_t>(round % 4)));
    if (!b.run_until([&] { return h.held_answers() > 0; }, 4000, "the D2H Req of the miss")) return false;
    miss_held = true;
    const int before = hits_back;
    for (int k = 0; k < kHitsPerRound; ++k) {
      const int index = (round * kHitsPerRound + k) % kHot;
      e.push(read_burst(hot[index], static_cast<uint8_t>(4 + (round + k) % 12)));
    }
    const uint64_t start = b.cycle();
    while (hits_back - before < kHitsPerRound && b.cycle() < start + kHoldCycles && !b.fatal()) b.step();
    if (hits_back - before < kHitsPerRound) {
      ++late_rounds;
      if (late_rounds == 1)
        errors().fail(b.cycle(), "directed",
                      "port 0: %d of %d hits on IDs 4 to 15 returned in %llu cycles while a miss on ID %d was held",
                      hits_back - before, kHitsPerRound, static_cast<unsigned long long>(kHoldCycles), round % 4);
    }
    miss_held = false;
    h.knobs.hold_answers = false;
    h.release_answers(b.cycle());
    if (!b.run_until([&] { return all_idle(b); }, 20000, "the miss after release")) return false;
  }

  auto summary = [](const std::vector<uint32_t> &v, double *mean, uint32_t *most) {
    *mean = 0.0;
    *most = 0;
    for (uint32_t x : v) {
      *mean += x;
      *most = std::max(*most, x);
    }
    if (!v.empty()) *mean /= static_cast<double>(v.size());
  };
  double mean_alone = 0.0, mean_under = 0.0;
  uint32_t max_alone = 0, max_under = 0;
  summary(alone, &mean_alone, &max_alone);
  summary(under, &mean_under, &max_under);
  printf("hit latency alone: %zu hits, mean %.1f cycles, maximum %u cycles\n", alone.size(), mean_alone, max_alone);
  printf("hit latency under misses: %zu hits, mean %.1f cycles, maximum %u cycles; %d returned while the miss on "
         "another ID was held, %d of %d rounds waited for the miss\n",
         under.size(), mean_under, max_under, hits_under, late_rounds, kRounds);
  return !b.fatal();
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
  begin(b, f, "weak_cap_wake", kRecordEnd);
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

namespace {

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

// WEAK WRITES AT SMALL CAPS
constexpr uint64_t kGroupFence = 0xC0;
constexpr int kPackets = 8;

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

// WEAK STREAMS BESIDE READS
constexpr uint64_t kGroupStream = 0xF0;
constexpr int kStreamCap = 4;
constexpr uint64_t kStreamWarm = 2000;
constexpr uint64_t kStreamWindow = 6000;
constexpr double kStreamSpare = 0.02;  // lines per cycle left to the window edges

}  // namespace

// WEAK WRITES AT SMALL CAPS
// Packets and an ordered descriptor at WEAK_WRITE_CAP 1, 2 and 3 from every port, then with the cap written
// below the weak writes in flight (3 to 1, 3 to 2, 2 to 1).
bool body_weak_cap_fence(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_cap_fence", kSettingsEnd);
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

// WEAK WRITES STREAMED INTO ONE BANK BESIDE READS
// 64 lines of one bank are cached. Four ports first read them for 6,000 cycles, and then read them as fast again
// while each also streams full weak writes of fresh lines of the same bank at WEAK_WRITE_CAP 4. A bank looks up
// one operation per cycle, so four ports reading it alone reach close to one line per cycle, and each weak write
// takes one lookup. The reads beside the writes must reach the rate alone less the weak requests per cycle, with
// 0.02 of a line per cycle to spare, so a weak write may cost its bank no more than its own lookup. Every write completes with OKAY and the cap holds.
bool body_weak_stream_reads(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_stream_reads", kSettingsEnd);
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
