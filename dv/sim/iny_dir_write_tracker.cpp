#include "iny_dir_write_tracker.h"

#include <algorithm>
#include <cstring>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

namespace {

constexpr uint64_t kGroupEvict = 0x1C0;
constexpr uint64_t kGroupWrite = 0x1D0;
constexpr uint64_t kGroupPerf = 0x1E0;
constexpr uint64_t kGroupBogus = 0x1F0;
constexpr uint64_t kGroupCap = 0x200;
constexpr uint64_t kGroupTraffic = 0x210;
constexpr uint64_t kHeldBeforeDown = 300;  // cycles from the last pull to link_up falling

bool is_write(uint32_t op) {
  return op == iny::d2h_req::WrInv || op == iny::d2h_req::ItoMWr || op == iny::d2h_req::WOWrInv ||
         op == iny::d2h_req::WOWrInvF;
}

int pull_messages(const HostModel &h, size_t from, bool bogus_only = false) {
  int n = 0;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    n += e.channel == Link::D2hData && e.opcode == 0 && (!bogus_only || e.bogus);
  }
  return n;
}

int requests_seen(const HostModel &h, size_t from, const std::vector<uint64_t> &lines, uint32_t opcode) {
  int n = 0;
  for (uint64_t line : lines) n += seen(h, from, Link::D2hReq, line, static_cast<int>(opcode));
  return n;
}

int pulls_seen(const HostModel &h, size_t from, const std::vector<uint64_t> &lines) {
  int n = 0;
  for (uint64_t line : lines) {
    bool pulled = false;
    for (const LinkEvent *e : events_of(h, from, Link::H2dRsp, line)) pulled = pulled || is_pull(e->opcode);
    n += pulled;
  }
  return n;
}

// LINES LOST AT A LINK-DOWN
// Counted from the ports up to the cycle link_up fell: a DirtyEvict whose pull data had not transferred, and a
// strong or weak write answered OKAY whose pull data had not transferred. A line counts once. Pull data is matched
// to the oldest pulled request of its line that has not sent its data.
int lost_lines(const Bench &b, const Frame &f, size_t events_from, size_t ops_from, uint64_t down) {
  struct Request {
    uint32_t opcode = 0;
    bool pulled = false;
    bool sent = false;
  };
  const HostModel &h = b.host;
  std::map<uint64_t, std::vector<Request>> requests;
  std::unordered_map<uint32_t, std::pair<uint64_t, size_t>> by_cqid;
  for (size_t i = events_from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.cycle > down) break;
    if (e.channel == Link::D2hReq) {
      by_cqid[e.id] = {e.line, requests[e.line].size()};
      Request r;
      r.opcode = e.opcode;
      requests[e.line].push_back(r);
    } else if (e.channel == Link::H2dRsp && is_pull(e.opcode)) {
      auto it = by_cqid.find(e.id);
      if (it != by_cqid.end()) requests[it->second.first][it->second.second].pulled = true;
    } else if (e.channel == Link::D2hData && e.opcode == 0) {
      for (Request &r : requests[e.line])
        if (r.pulled && !r.sent) {
          r.sent = true;
          break;
        }
    }
  }
  std::set<uint64_t> okay;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i) {
    const Op &op = f.probe.ops[i];
    if (op.write && op.answered && op.answer <= down && op.resp == iny::axi_resp::OKAY) okay.insert(op.line);
  }
  int lost = 0;
  for (const auto &entry : requests) {
    bool line_lost = false;
    for (const Request &r : entry.second) {
      if (r.sent) continue;
      if (r.opcode == iny::d2h_req::DirtyEvict) line_lost = true;
      if (is_write(r.opcode) && r.pulled && okay.count(entry.first)) line_lost = true;
    }
    lost += line_lost;
  }
  return lost;
}

uint32_t dirty_lost(Bench &b) { return csr_read(b, INY_REG_ERR_COUNT(INY_ERR_DIRTY_LOST)); }

// Drops and raises link_up with D2H Data still held, then lets it run again.
bool down_and_up(Bench &b, const char *what) {
  if (!b.recover_link(what)) return false;
  b.host.knobs.data_ready = 1.0;
  b.host.knobs.hold_answers = false;
  return settle(b, 20000, "the operations aborted by recovery");
}

// EVICTS THAT LOST THEIR DATA TO A SNOOP
// The lines are owned in M, strong writes evict them while the host holds its answers, and a SnpInv of each line
// takes the data with RspIFwdM. The DirtyEvicts are left issued and unanswered.
bool evicts_snooped(Bench &b, Rng &rng, const std::vector<uint64_t> &lines, std::map<uint64_t, Bytes> *want,
                    size_t *events_from) {
  HostModel &h = b.host;
  for (uint64_t line : lines) {
    uint8_t written[kLineBytes];
    if (!own_line(b, rng, line, true, written)) return false;
  }
  *events_from = h.events.size();
  h.knobs.hold_answers = true;
  for (size_t i = 0; i < lines.size(); ++i) {
    const AxiBurst w = write_of(rng, lines[i], static_cast<uint8_t>(i % kAxiIds), iny::write_class::Strong);
    if (want) (*want)[lines[i]] = write_value(host_line(h, lines[i]), w);
    b.engines[i % kPorts]->push(w);
  }
  const int n = static_cast<int>(lines.size());
  if (!b.run_until([&] { return requests_seen(h, *events_from, lines, iny::d2h_req::DirtyEvict) == n; }, 4000,
                   "the DirtyEvicts"))
    return false;
  for (uint64_t line : lines)
    if (!h.snoop(line, iny::h2d_req::SnpInv)) {
      FAIL(b, "the host refused a SnpInv of line 0x%llx", ull(line));
      return false;
    }
  auto snooped = [&] {
    int done = 0;
    for (uint64_t line : lines) done += seen(h, *events_from, Link::D2hData, line, 1);
    return done == n;
  };
  if (!b.run_until(snooped, 4000, "the snoop data of every evicted line")) return false;
  for (uint64_t line : lines) {
    const LinkEvent *rsp = first_event(h, *events_from, Link::D2hRsp, line);
    if (!rsp || rsp->opcode != iny::d2h_rsp::RspIFwdM)
      FAIL(b, "SnpInv of line 0x%llx with its DirtyEvict issued answered %s, expected RspIFwdM", ull(line),
           rsp ? snoop_rsp_name(rsp->opcode) : "nothing");
  }
  return !b.fatal();
}

// Each evicted line sends two pull data messages, the DirtyEvict's with Bogus 1 and the strong write's with
// Bogus 0 and the written value.
void expect_evict_pulls(Bench &b, size_t from, const std::map<uint64_t, Bytes> &want, const char *what) {
  for (const auto &entry : want) {
    const auto pulls = events_of(b.host, from, Link::D2hData, entry.first, 0);
    int bogus = 0;
    const LinkEvent *plain = nullptr;
    for (const LinkEvent *e : pulls) {
      if (e->bogus)
        ++bogus;
      else
        plain = e;
    }
    if (pulls.size() != 2 || bogus != 1)
      FAIL(b, "%s: line 0x%llx sent %zu pull data messages, %d with Bogus, expected the DirtyEvict's with Bogus and "
           "the ItoMWr's without",
           what, ull(entry.first), pulls.size(), bogus);
    else if (!same_bytes(plain->data, entry.second))
      FAIL(b, "%s: ItoMWr pull data of line 0x%llx differs from the value written", what, ull(entry.first));
  }
}

// WEAK REQUESTS AT THE PORTS
struct WeakSpan {
  uint64_t line = 0;
  uint32_t cqid = 0;
  uint64_t issued = 0;
  uint64_t last = ~0ull;  // last expected H2D Rsp
  bool fast_go = false, ext_cmp = false;
};

std::vector<WeakSpan> weak_spans(const HostModel &h, size_t from) {
  std::vector<WeakSpan> list;
  std::unordered_map<uint32_t, size_t> open;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && is_weak(e.opcode)) {
      WeakSpan s;
      s.line = e.line;
      s.cqid = e.id;
      s.issued = e.cycle;
      open[e.id] = list.size();
      list.push_back(s);
    } else if (e.channel == Link::H2dRsp && open.count(e.id)) {
      WeakSpan &s = list[open[e.id]];
      s.fast_go = s.fast_go || e.opcode == iny::h2d_rsp::Fast_GO_WritePull;
      s.ext_cmp = s.ext_cmp || e.opcode == iny::h2d_rsp::ExtCmp;
      if ((s.fast_go && s.ext_cmp) || e.opcode == iny::h2d_rsp::GO_ERR_WritePull) {
        s.last = e.cycle;
        open.erase(e.id);
      }
    }
  }
  return list;
}

int weak_open(const HostModel &h, size_t from) {
  int n = 0;
  for (const WeakSpan &s : weak_spans(h, from)) n += s.last == ~0ull;
  return n;
}

int cap_in_force(int value) { return std::min(std::max(value, 1), 64); }

}  // namespace

// DIRTY_LOST FOR DIRTYEVICT DATA HELD ON D2H DATA
// Rounds of n = 1 to 6 lines in M. With d2h_data_ready low, a strong write to each line evicts it, the host answers
// each DirtyEvict with GO_WritePull and holds every later request, and link_up falls 300 cycles later. No evict
// data has transferred, so DIRTY_LOST grows by n.
bool body_dirty_lost_evict_pull(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "dirty_lost_evict_pull", kQuietEnd);
  HostModel &h = b.host;
  for (int n = 1; n <= 6; ++n) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < n; ++i) {
      lines.push_back(bank_line(kGroupEvict + static_cast<uint64_t>(n), i % 4, 8 + i, 0));
      uint8_t written[kLineBytes];
      if (!own_line(b, rng, lines.back(), true, written)) return false;
    }
    clear_log(b);

    const size_t events_from = h.events.size();
    const size_t ops_from = f.probe.ops.size();
    h.knobs.data_ready = 0.0;
    h.knobs.hold_answers = true;
    for (int i = 0; i < n; ++i)
      b.engines[i % kPorts]->push(write_of(rng, lines[i], static_cast<uint8_t>(i), iny::write_class::Strong));
    if (!b.run_until([&] { return requests_seen(h, events_from, lines, iny::d2h_req::DirtyEvict) == n; }, 4000,
                     "the DirtyEvicts"))
      return false;
    h.release_answers(b.cycle());
    if (!b.run_until([&] { return pulls_seen(h, events_from, lines) == n; }, 4000, "GO_WritePull of every DirtyEvict"))
      return false;
    b.run(kHeldBeforeDown);

    const uint32_t before = dirty_lost(b);
    const uint64_t down = b.cycle();
    const int want = lost_lines(b, f, events_from, ops_from, down);
    const int sent = pull_messages(h, events_from);
    if (!down_and_up(b, "the activation")) return false;
    const uint32_t grown = dirty_lost(b) - before;
    printf("%s: %d lines evicted and pulled, %d pull data messages sent, link_up low at %llu, DIRTY_LOST grew by %u, "
           "expected %d\n",
           g_test, n, sent, ull(down), grown, want);
    if (sent != 0 || want != n) FAIL(b, "round %d: %d pull data messages sent with d2h_data_ready low", n, sent);
    if (before != 0) FAIL(b, "round %d: DIRTY_LOST reads %u before the link-down, expected 0", n, before);
    if (grown != static_cast<uint32_t>(want))
      FAIL(b, "round %d: DIRTY_LOST grew by %u at the link-down with %d DirtyEvicts pulled and no data sent, "
           "expected %d",
           n, grown, n, want);
  }
  return wrap_up(b, f);
}

// DIRTY_LOST FOR WRITE DATA HELD ON D2H DATA
// Full and partial strong writes, full and partial weak writes, then mixes, to uncached lines with d2h_data_ready
// low. Every B returns OKAY before any pull data leaves. In the mixes d2h_data_ready rises until some pull data
// has transferred and falls again. link_up then falls, and DIRTY_LOST grows by one for each write whose data had
// not transferred.
bool body_dirty_lost_write_pull(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "dirty_lost_write_pull", kQuietEnd);
  HostModel &h = b.host;
  static const char *const kKinds[] = {"ItoMWr", "WrInv", "WOWrInvF", "WOWrInv", "mixed", "mixed"};
  for (int round = 0; round < 6; ++round) {
    const int k = static_cast<int>(round < 4 ? rng.range(1, 6) : rng.range(3, 6));
    clear_log(b);
    const size_t events_from = h.events.size();
    const size_t ops_from = f.probe.ops.size();
    h.knobs.data_ready = 0.0;
    h.knobs.extcmp_first = 0.5;
    for (int i = 0; i < k; ++i) {
      uint32_t cls = round < 2 ? iny::write_class::Strong : iny::write_class::Weak;
      bool partial = round % 2 == 1;
      if (round >= 4) {
        cls = rng.chance(0.5) ? iny::write_class::Strong : iny::write_class::Weak;
        partial = rng.chance(0.5);
      }
      b.engines[i % kPorts]->push(
          write_of(rng, fresh(kGroupWrite + static_cast<uint64_t>(round), i), static_cast<uint8_t>(i), cls, partial));
    }
    std::vector<uint64_t> lines;
    for (int i = 0; i < k; ++i) lines.push_back(fresh(kGroupWrite + static_cast<uint64_t>(round), i));
    if (!b.run_until([&] { return pulls_seen(h, events_from, lines) == k; }, 6000, "the pull of every write"))
      return false;
    b.run(kHeldBeforeDown);
    size_t answered = f.probe.answered(ops_from);
    if (f.probe.failed(ops_from)) FAIL(b, "round %d: a write answered SLVERR before the link-down", round);
    if (round % 2 == 0 && round < 4 && answered != static_cast<size_t>(k))
      FAIL(b, "round %d: %zu of %d full-line writes answered after their pulls", round, answered, k);

    if (round >= 4) {
      const int let_out = static_cast<int>(rng.range(1, k - 2));
      h.knobs.data_ready = 1.0;
      if (!b.run_until([&] { return pull_messages(h, events_from) >= let_out; }, 2000, "some pull data to leave"))
        return false;
      h.knobs.data_ready = 0.0;
      b.run(kHeldBeforeDown);
    }
    answered = f.probe.answered(ops_from);

    const uint32_t before = dirty_lost(b);
    const uint64_t down = b.cycle();
    const int want = lost_lines(b, f, events_from, ops_from, down);
    const int sent = pull_messages(h, events_from);
    if (!down_and_up(b, "the activation")) return false;
    const uint32_t grown = dirty_lost(b) - before;
    printf("%s: round %d, %d %s writes pulled, %zu answered OKAY, %d pull data messages sent, link_up low at %llu, "
           "DIRTY_LOST grew by %u, expected %d\n",
           g_test, round, k, kKinds[round], answered, sent, ull(down), grown, want);
    if (before != 0) FAIL(b, "round %d: DIRTY_LOST reads %u before the link-down, expected 0", round, before);
    if (grown != static_cast<uint32_t>(want))
      FAIL(b, "round %d: DIRTY_LOST grew by %u at the link-down with %d %s writes pulled, %zu answered OKAY and "
           "%d pull data messages sent, expected %d",
           round, grown, k, kKinds[round], answered, sent, want);
  }
  h.knobs.extcmp_first = 0.0;
  return wrap_up(b, f);
}

// PERF_PULLS AGAINST PULL DATA TRANSFERRED
// Rounds of n = 1 to 4 ItoMWr pulled with d2h_data_ready low: PERF_PULLS reads 0 after 300 cycles, and still 0
// after a link-down has discarded the data. Then evicted lines whose data a snoop took, strong writes and weak
// writes run with d2h_data_ready at random, and PERF_PULLS must equal the pull data messages transferred, Bogus
// ones included.
bool body_perf_pulls_transfer(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "perf_pulls_transfer", kQuietEnd);
  HostModel &h = b.host;
  for (int n = 1; n <= 4; ++n) {
    csr_write(b, INY_REG_PERF_CTRL, INY_PERF_CTRL_CLEAR_MASK);
    b.run(2);
    const size_t from = h.events.size();
    h.knobs.data_ready = 0.0;
    std::vector<uint64_t> lines;
    for (int i = 0; i < n; ++i) {
      lines.push_back(fresh(kGroupPerf + static_cast<uint64_t>(n), i));
      b.engines[i % kPorts]->push(write_of(rng, lines.back(), static_cast<uint8_t>(i), iny::write_class::Strong));
    }
    if (!b.run_until([&] { return pulls_seen(h, from, lines) == n; }, 4000, "GO_WritePull of every ItoMWr"))
      return false;
    b.run(kHeldBeforeDown);
    const uint32_t held = csr_read(b, INY_REG_PERF_PULLS);
    const int held_sent = pull_messages(h, from);
    if (!down_and_up(b, "the activation")) return false;
    const uint32_t after = csr_read(b, INY_REG_PERF_PULLS);
    const int after_sent = pull_messages(h, from);
    printf("%s: %d ItoMWr pulled, PERF_PULLS %u with %d pull data messages transferred, %u after recovery with %d\n",
           g_test, n, held, held_sent, after, after_sent);
    if (held != static_cast<uint32_t>(held_sent))
      FAIL(b, "round %d: PERF_PULLS reads %u with d2h_data_ready low, %d pull data messages transferred", n, held,
           held_sent);
    if (after != static_cast<uint32_t>(after_sent))
      FAIL(b, "round %d: PERF_PULLS reads %u after recovery discarded the pull data, %d messages transferred", n,
           after, after_sent);
  }

  // transfers with Bogus data among them
  csr_write(b, INY_REG_PERF_CTRL, INY_PERF_CTRL_CLEAR_MASK);
  b.run(2);
  const size_t from = h.events.size();
  std::vector<uint64_t> evicted;
  for (int i = 0; i < 6; ++i) evicted.push_back(bank_line(kGroupPerf + 8, i % 4, 20 + i, 0));
  std::map<uint64_t, Bytes> want;
  size_t evict_from = 0;
  if (!evicts_snooped(b, rng, evicted, &want, &evict_from)) return false;
  h.knobs.data_ready = 0.5;
  release_all(b);
  for (int i = 0; i < 24; ++i) {
    const uint32_t cls = i % 3 ? iny::write_class::Weak : iny::write_class::Strong;
    b.engines[i % kPorts]->push(
        write_of(rng, fresh(kGroupPerf + 9, i), static_cast<uint8_t>(i % kAxiIds), cls, rng.chance(0.4)));
  }
  if (!settle(b, 20000, "the pulls")) return false;
  h.knobs.data_ready = 1.0;
  const uint32_t pulls = csr_read(b, INY_REG_PERF_PULLS);
  const int sent = pull_messages(h, from);
  const int bogus = pull_messages(h, from, true);
  printf("%s: PERF_PULLS %u with %d pull data messages transferred, %d of them Bogus\n", g_test, pulls, sent, bogus);
  expect_evict_pulls(b, evict_from, want, "evicted lines");
  if (bogus == 0) FAIL(b, "no Bogus pull data transferred, the check of PERF_PULLS on Bogus data did not run");
  if (pulls != static_cast<uint32_t>(sent))
    FAIL(b, "PERF_PULLS reads %u, %d pull data messages transferred (%d Bogus)", pulls, sent, bogus);
  return wrap_up(b, f);
}

// BOGUS DATA OF A RETIRED EVICT TRACKER
// Eight lines are evicted, and a SnpInv of each takes the data before the pull. With d2h_data_ready low the
// DirtyEvicts get GO_WritePull, and their Bogus data waits while up to 64 weak writes take write trackers, some of
// them the evicts' own. d2h_data_ready is then raised after 50 to 600 cycles. Each evicted line sends its
// DirtyEvict data with Bogus 1 and its ItoMWr data with Bogus 0, and every weak write sends its data once with
// Bogus 0.
bool body_bogus_tracker_reuse(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "bogus_tracker_reuse", kSettingsEnd);
  HostModel &h = b.host;
  set_weak_cap(b, 64);
  for (int round = 0; round < 3; ++round) {
    const uint64_t group = kGroupBogus + static_cast<uint64_t>(round) * 2;
    std::vector<uint64_t> evicted;
    for (int i = 0; i < 8; ++i) evicted.push_back(bank_line(group, i % 4, 30 + i, 0));
    std::map<uint64_t, Bytes> want;
    size_t from = 0;
    const size_t ops_from = f.probe.ops.size();
    if (!evicts_snooped(b, rng, evicted, &want, &from)) return false;

    h.knobs.data_ready = 0.0;
    release_all(b);
    if (!b.run_until([&] { return pulls_seen(h, from, evicted) == 8; }, 4000, "GO_WritePull of every DirtyEvict"))
      return false;
    b.run(8);

    std::map<uint64_t, Bytes> weak;
    const int writes = static_cast<int>(rng.range(40, 64));
    for (int i = 0; i < writes; ++i) {
      const uint64_t line = fresh(group + 1, i);
      const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(i / kPorts % kAxiIds), iny::write_class::Weak,
                                  rng.chance(0.3));
      weak[line] = write_value(host_line(h, line), w);
      b.engines[i % kPorts]->push(w);
    }
    const uint64_t hold = rng.range(50, 600);
    b.run(hold);
    int weak_pulled = 0;
    for (size_t i = from; i < h.events.size(); ++i)
      weak_pulled += h.events[i].channel == Link::H2dRsp && h.events[i].opcode == iny::h2d_rsp::Fast_GO_WritePull;
    h.knobs.data_ready = 1.0;
    if (!settle(b, 40000, "the held pull data")) return false;

    std::set<uint32_t> evict_cqids, reused;
    for (uint64_t line : evicted)
      if (const LinkEvent *e = first_event(h, from, Link::D2hReq, line, iny::d2h_req::DirtyEvict))
        evict_cqids.insert(e->id);
    for (const WeakSpan &s : weak_spans(h, from))
      if (evict_cqids.count(s.cqid)) reused.insert(s.cqid);
    printf("%s: round %d, 8 Bogus pulls held %llu cycles beside %d weak writes, %d weak requests pulled in the "
           "hold, %zu evict CQIDs reused by weak writes\n",
           g_test, round, ull(hold), writes, weak_pulled, reused.size());

    char what[48];
    snprintf(what, sizeof what, "round %d", round);
    expect_okay(b, f, ops_from, what);
    expect_evict_pulls(b, from, want, what);
    for (const auto &entry : weak) {
      const auto pulls = events_of(h, from, Link::D2hData, entry.first, 0);
      if (pulls.size() != 1 || pulls[0]->bogus)
        FAIL(b, "%s: weak write of line 0x%llx sent %zu pull data messages, %s, expected one without Bogus", what,
             ull(entry.first), pulls.size(), pulls.empty() || !pulls[0]->bogus ? "none Bogus" : "Bogus");
      expect_host(b, entry.first, entry.second, what);
    }
    for (const auto &entry : want) expect_host(b, entry.first, entry.second, what);
  }
  return wrap_up(b, f);
}

// WEAK_WRITE_CAP LOWERED UNDER OUTSTANDING WEAK WRITES
// Rounds at caps of 2 to 80, each with 4 to 40 weak writes from every port and host answers 20 to 200 cycles
// after the request. Once at least two weak requests are outstanding the cap is written with 0 or 1. Every write
// completes with OKAY and its data reaches the host. No weak request is issued above the old cap, and none issued
// 64 cycles or more after the write finds more weak requests outstanding than the new cap (0 acting as 1).
bool body_weak_cap_lowered(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "weak_cap_lowered", kSettingsEnd);
  HostModel &h = b.host;
  constexpr uint64_t kSettle = 64;
  const double latency = h.knobs.wr_lat_ns;
  for (int round = 0; round < 8; ++round) {
    const int cap = round == 0 ? 80 : static_cast<int>(rng.range(2, 80));
    const int lowered = static_cast<int>(rng.below(2));
    const int count = static_cast<int>(rng.range(4, 40));
    set_weak_cap(b, cap);
    h.knobs.wr_lat_ns = static_cast<double>(rng.range(20, 200)) * kCycleNs;
    h.knobs.extcmp_first = 0.3;

    const size_t from = h.events.size();
    const size_t ops_from = f.probe.ops.size();
    std::map<uint64_t, Bytes> want;
    for (int i = 0; i < count; ++i) {
      const uint64_t line = fresh(kGroupCap + static_cast<uint64_t>(round), i);
      const AxiBurst w = write_of(rng, line, static_cast<uint8_t>(i / kPorts % kAxiIds), iny::write_class::Weak,
                                  rng.chance(0.3));
      want[line] = write_value(host_line(h, line), w);
      b.engines[i % kPorts]->push(w);
    }
    if (!b.run_until([&] { return weak_open(h, from) >= 2; }, 4000, "two weak requests outstanding")) return false;
    b.run(rng.below(16));
    const int open_at_write = weak_open(h, from);
    set_weak_cap(b, lowered);
    const uint64_t lowered_at = b.cycle();
    if (!settle(b, 40000, "the weak writes")) return false;

    char what[64];
    snprintf(what, sizeof what, "round %d, WEAK_WRITE_CAP %d to %d", round, cap, lowered);
    expect_okay(b, f, ops_from, what);
    for (const auto &entry : want) expect_host(b, entry.first, entry.second, what);
    const auto spans = weak_spans(h, from);
    if (spans.size() != static_cast<size_t>(count))
      FAIL(b, "%s: %zu weak requests for %d weak writes", what, spans.size(), count);
    int most_before = 0, most_after = 0;
    for (const WeakSpan &r : spans) {
      int busy = 0;
      for (const WeakSpan &m : spans) busy += m.issued <= r.issued && m.last >= r.issued;
      const bool after = r.issued >= lowered_at + kSettle;
      const int limit = cap_in_force(after ? lowered : cap);
      int &most = after ? most_after : most_before;
      most = std::max(most, busy);
      if (busy > limit)
        FAIL(b, "%s: weak request of line 0x%llx issued at cycle %llu with %d weak requests outstanding, cap %d "
             "in force",
             what, ull(r.line), ull(r.issued), busy, limit);
    }
    printf("%s: %s written at %llu with %d weak requests outstanding, %d weak writes, at most %d outstanding "
           "before and %d after\n",
           g_test, what, ull(lowered_at), open_at_write, count, most_before, most_after);
    set_weak_cap(b, 32);
  }
  h.knobs.wr_lat_ns = latency;
  h.knobs.extcmp_first = 0.0;
  return wrap_up(b, f);
}

// BOGUS DATA UNDER HELD D2H DATA
// Random traffic on 80 lines of four sets, so that evicts are frequent, with weak and strong writes to fresh
// lines, snoops aimed at evicts waiting for their pull, and d2h_data_ready held low for 50 to 600 cycles at a
// time. The scoreboard checks every pull data message against the Bogus rule.
bool body_bogus_reuse_traffic(Bench &b, Rng &rng) {
  g_test = "bogus_reuse_traffic";
  HostModel &h = b.host;
  HostKnobs &k = h.knobs;
  k.aim_evict = 0.6;
  k.overtake = 0.2;
  set_weak_cap(b, static_cast<int>(rng.range(8, 64)));

  TrafficKnobs t;
  t.write = 0.6;
  t.cls[0] = 0.5;
  t.cls[1] = 0.35;
  t.cls[2] = 0.15;
  t.cls[3] = 0.0;
  t.max_beats = 4;
  std::vector<uint64_t> pool;
  for (int bank = 0; bank < 4; ++bank)
    for (int tag = 0; tag < 20; ++tag) pool.push_back(bank_line(kGroupTraffic, bank, 5 + bank, tag));
  for (int p = 0; p < kPorts; ++p) {
    auto next = std::make_shared<int>(0);
    const uint64_t group = kGroupTraffic + 1 + static_cast<uint64_t>(p);
    auto traffic = std::make_shared<RandomTraffic>(t, [pool, next, group](Rng &r, bool write) {
      if (write && r.chance(0.3)) return fresh(group, (*next)++);
      return pool[r.below(pool.size())];
    });
    b.engines[p]->refill = [traffic](AxiEngine &engine, uint64_t cycle) { (*traffic)(engine, cycle); };
  }

  const uint64_t end = b.cycle() + (b.options.cycles ? b.options.cycles : 30000);
  int holds = 0;
  uint64_t held = 0;
  while (b.cycle() < end && !b.fatal()) {
    const uint64_t hold = rng.range(50, 600);
    k.data_ready = 0.0;
    b.run(hold);
    ++holds;
    held += hold;
    k.data_ready = 1.0;
    b.run(rng.range(50, 400));
  }
  k.data_ready = 1.0;
  for (auto &engine : b.engines) engine->refill = nullptr;
  printf("%s: d2h_data_ready held low %d times for %llu cycles in all, %llu pull data messages, %llu Bogus\n",
         g_test, holds, ull(held), ull(h.stats.pull_data), ull(h.stats.bogus));
  if (!b.fatal() && h.stats.bogus == 0) FAIL(b, "no Bogus pull data in the run, the Bogus rule was not exercised");
  return !b.fatal();
}
