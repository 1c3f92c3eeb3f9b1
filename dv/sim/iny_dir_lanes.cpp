#include "iny_dir_lanes.h"

#include <cstring>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "iny_dir_common.h"
#include "iny_line_model.h"

using namespace directed;

namespace {

namespace rsp = iny::h2d_rsp;
namespace req = iny::d2h_req;
namespace err_class = iny::err_class;

constexpr uint64_t kGroupLanes = 0x250;
constexpr uint64_t kMeetLimit = 200;     // cycles for both messages to transfer
constexpr uint64_t kQuiet = 300;         // cycles an unfinished write must stay unanswered
constexpr uint64_t kAnswerLimit = 4000;  // from the last message to the B and the pull data
constexpr uint32_t kStrayUqid = 4000;    // pulls the tracker must drop carry UQIDs from here

// ANSWERS
struct Answer {
  uint32_t opcode;
  uint32_t go_state;
};

constexpr Answer kGoI{rsp::GO, iny::go_state::I};
constexpr Answer kGoErr{rsp::GO, iny::go_state::Err};
constexpr Answer kWritePull{rsp::WritePull, 0};
constexpr Answer kGoWritePull{rsp::GO_WritePull, 0};
constexpr Answer kDrop{rsp::GO_WritePull_Drop, 0};
constexpr Answer kErrPull{rsp::GO_ERR_WritePull, 0};
constexpr Answer kFastGo{rsp::Fast_GO_WritePull, 0};
constexpr Answer kExtCmp{rsp::ExtCmp, 0};

struct PairCase {
  uint32_t request;
  Answer lane0, lane1;
  std::optional<Answer> earlier;  // alone, in a cycle before the pair
};

const PairCase kCases[] = {
    {req::WrInv, kWritePull, kGoI},
    {req::WrInv, kWritePull, kGoErr},
    {req::WrInv, kGoI, kWritePull},
    {req::WrInv, kWritePull, kWritePull},
    {req::WrInv, kWritePull, kGoWritePull},
    {req::WrInv, kWritePull, kErrPull},
    {req::ItoMWr, kGoWritePull, kGoWritePull},
    {req::ItoMWr, kGoWritePull, kErrPull},
    {req::DirtyEvict, kGoWritePull, kGoWritePull},
    {req::DirtyEvict, kErrPull, kGoWritePull},
    {req::CleanEvict, kDrop, kGoWritePull},
    {req::CleanEvict, kGoWritePull, kDrop},
    {req::CleanEvictNoData, kGoI, kGoI},
    {req::WOWrInv, kFastGo, kExtCmp},
    {req::WOWrInv, kExtCmp, kFastGo},
    {req::WOWrInv, kExtCmp, kExtCmp},
    {req::WOWrInv, kFastGo, kFastGo},
    {req::WOWrInv, kExtCmp, kErrPull},
    {req::WOWrInv, kErrPull, kExtCmp},
    {req::WOWrInvF, kFastGo, kExtCmp},
    {req::WOWrInvF, kExtCmp, kFastGo},
    {req::WOWrInvF, kExtCmp, kExtCmp},
    {req::WOWrInvF, kFastGo, kFastGo},
    {req::WOWrInvF, kExtCmp, kErrPull},
    {req::WOWrInvF, kErrPull, kExtCmp},
};

// Lane 0 carries the last answer and lane 1 a pull that the rules drop. The kinds take turns.
const PairCase kLatePulls[] = {
    {req::ItoMWr, kGoWritePull, kGoWritePull},
    {req::DirtyEvict, kGoWritePull, kErrPull},
    {req::CleanEvict, kGoWritePull, kGoWritePull},
    {req::WrInv, kGoWritePull, kWritePull},
    {req::WOWrInv, kErrPull, kFastGo},
    {req::WOWrInvF, kFastGo, kGoWritePull, kExtCmp},
    {req::ItoMWr, kGoWritePull, kErrPull},
    {req::DirtyEvict, kErrPull, kGoWritePull},
    {req::CleanEvict, kDrop, kGoWritePull},
    {req::WrInv, kGoI, kWritePull, kWritePull},
    {req::WOWrInv, kFastGo, kErrPull, kExtCmp},
    {req::WOWrInvF, kErrPull, kWritePull},
    {req::ItoMWr, kErrPull, kGoWritePull},
    {req::DirtyEvict, kGoWritePull, kGoWritePull},
    {req::CleanEvict, kGoWritePull, kGoWritePull},
    {req::WrInv, kErrPull, kGoWritePull},
    {req::WOWrInv, kErrPull, kWritePull, kExtCmp},
    {req::WOWrInvF, kFastGo, kFastGo, kExtCmp},
    {req::ItoMWr, kErrPull, kErrPull},
    {req::DirtyEvict, kErrPull, kErrPull},
    {req::CleanEvict, kDrop, kGoWritePull},
    {req::WrInv, kGoErr, kGoWritePull, kWritePull},
    {req::WOWrInv, kFastGo, kWritePull, kExtCmp},
    {req::WOWrInvF, kErrPull, kErrPull},
    {req::ItoMWr, kGoWritePull, kFastGo},
    {req::DirtyEvict, kGoWritePull, kWritePull},
    {req::CleanEvict, kGoWritePull, kErrPull},
    {req::WrInv, kGoWritePull, kErrPull},
    {req::ItoMWr, kErrPull, kWritePull},
    {req::DirtyEvict, kErrPull, kFastGo},
    {req::CleanEvict, kDrop, kWritePull},
    {req::CleanEvict, kGoWritePull, kFastGo},
    {req::WrInv, kGoWritePull, kFastGo},
};
constexpr int kLatePullsNeeded = 9;

const char *request_name(uint32_t op) { return iny::d2h_req_name(op); }

std::string answer_name(const Answer &a) {
  if (a.opcode == rsp::GO) return a.go_state == iny::go_state::Err ? "GO-Err" : "GO-I";
  return iny::h2d_rsp_name(a.opcode);
}

// WRITE TRACKER RULES
// The legal answers of each request and the illegal-message rules, applied one message at a time in lane order.
struct Phase {
  uint32_t request = 0;
  bool pull = false;
  bool go = false;
  bool ext_cmp = false;
  bool error = false;
  bool done = false;     // the line operation has passed its completion point
  bool paid = false;     // the pull data has left
  bool unbound = false;  // retired with no data owed, so the CQID names no tracker
  int illegal = 0;
};

struct Verdict {
  bool legal = false;
  bool pull = false;        // the tracker takes the message as its pull
  int log = -1;             // class logged, -1 for none
  bool line_known = true;   // the event carries the line of a busy tracker
  bool either_line = false;  // the line or address 0, see judge
};

Verdict judge(Phase &p, const Answer &m) {
  Verdict v;
  // A tracker that owes no data retires after its last answer, but how soon its CQID counts as unbound is not
  // given, so a message right behind that answer may log the line or address 0.
  if (p.unbound) {
    v.log = err_class::IllegalMessage;
    v.line_known = false;
    v.either_line = true;
    ++p.illegal;
    return v;
  }

  bool legal = false;
  switch (p.request) {
    case req::DirtyEvict:
    case req::ItoMWr:
      legal = !p.go && (m.opcode == rsp::GO_WritePull || m.opcode == rsp::GO_ERR_WritePull);
      break;
    case req::CleanEvict:
      legal = !p.go && (m.opcode == rsp::GO_WritePull || m.opcode == rsp::GO_WritePull_Drop);
      break;
    case req::CleanEvictNoData:
      legal = !p.go && m.opcode == rsp::GO && m.go_state == iny::go_state::I;
      break;
    case req::WrInv:
      if (!p.pull)
        legal = m.opcode == rsp::WritePull || m.opcode == rsp::GO_WritePull || m.opcode == rsp::GO_ERR_WritePull;
      else
        legal = !p.go && m.opcode == rsp::GO && (m.go_state == iny::go_state::I || m.go_state == iny::go_state::Err);
      break;
    default:
      if (m.opcode == rsp::ExtCmp)
        legal = !p.ext_cmp && !p.error;
      else
        legal = !p.go && (m.opcode == rsp::Fast_GO_WritePull || m.opcode == rsp::GO_ERR_WritePull);
      break;
  }
  if (!legal) {
    const bool drop = m.opcode == rsp::GO_WritePull_Drop && p.request != req::CleanEvict;
    v.log = drop ? err_class::IllegalDrop : err_class::IllegalMessage;
    ++p.illegal;
    return v;
  }

  v.legal = true;
  v.pull = is_pull(m.opcode);
  p.pull = p.pull || v.pull;
  switch (m.opcode) {
    case rsp::WritePull:
      break;
    case rsp::ExtCmp:
      p.ext_cmp = true;
      break;
    case rsp::GO_ERR_WritePull:
      p.go = p.error = true;
      v.log = err_class::GoErrWritePull;
      break;
    case rsp::GO:
      p.go = true;
      if (m.go_state == iny::go_state::Err) {
        p.error = true;
        v.log = err_class::GoErr;
      }
      break;
    default:
      p.go = true;
      break;
  }
  p.done = is_weak(p.request) ? p.go && (p.ext_cmp || p.error) : p.go;
  p.unbound = p.done && (!p.pull || p.paid);
  return v;
}

// The legal message that moves an unfinished tracker on.
Answer next_answer(const Phase &p) {
  switch (p.request) {
    case req::WrInv:
      return p.pull ? kGoI : kWritePull;
    case req::WOWrInv:
    case req::WOWrInvF:
      return p.go ? kExtCmp : kFastGo;
    case req::CleanEvictNoData:
      return kGoI;
    default:
      return kGoWritePull;
  }
}

// TARGET LINES
struct Target {
  uint64_t line = 0;
  AxiBurst burst;
  Bytes want{};
  uint64_t byte_en = ~0ull;
};

bool set_policy(Bench &b, int policy) {
  if (b.csr.clean_policy == policy) return true;
  CsrSettings s = b.csr;
  s.clean_policy = policy;
  return b.program(s);
}

// Evicts come from a flush write of a line read in E, or written to M, beforehand.
bool prepare(Bench &b, Rng &rng, uint32_t request, int round, Target *t) {
  HostModel &h = b.host;
  t->line = fresh(kGroupLanes, round);
  const uint8_t id = static_cast<uint8_t>(round % kAxiIds);
  if (!set_policy(b, request == req::CleanEvict         ? iny::clean_policy::Evict
                     : request == req::CleanEvictNoData ? iny::clean_policy::EvictNoData
                                                        : iny::clean_policy::Silent))
    return false;
  if (iny::is_evict(request)) {
    uint8_t written[kLineBytes];
    const bool dirty = request == req::DirtyEvict;
    if (!own_line(b, rng, t->line, dirty, written)) return false;
    t->want = host_line(h, t->line);
    if (dirty) memcpy(t->want.data(), written, kLineBytes);
    t->burst = write_of(rng, t->line, id, iny::write_class::Flush);
    return true;
  }
  const bool partial = request == req::WrInv || request == req::WOWrInv;
  const uint32_t cls = is_weak(request) ? iny::write_class::Weak : iny::write_class::Strong;
  t->burst = write_of(rng, t->line, id, cls, partial);
  t->want = write_value(host_line(h, t->line), t->burst);
  if (partial) t->byte_en = t->burst.beats[0].strb;
  return true;
}

// ROUNDS
struct Tally {
  int planned = 0, met = 0;
  int either = 0, either_line = 0;  // messages behind a retiring answer, and those logged with the line
};

std::vector<const LinkEvent *> rsps_of(const HostModel &h, size_t from, uint32_t cqid) {
  std::vector<const LinkEvent *> list;
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dRsp && h.events[i].id == cqid) list.push_back(&h.events[i]);
  return list;
}

uint64_t arrival(uint64_t cycle, int lane) { return cycle * 4 + static_cast<uint64_t>(lane); }

uint32_t stray_uqid(int serial) { return kStrayUqid + static_cast<uint32_t>(serial); }

bool is_stray(const Answer &m, const Verdict &v) { return is_pull(m.opcode) && !(v.legal && v.pull); }

// A pull the tracker takes is registered at the host, which then expects its data. Any other pull carries a stray
// UQID, whose data the host would reject.
uint32_t send(HostModel &h, uint32_t cqid, const Answer &m, const Verdict &v, int serial) {
  if (v.legal && v.pull) return h.send_pull(m.opcode, cqid);
  h.send_raw_rsp(m.opcode, cqid, m.go_state, is_stray(m, v) ? stray_uqid(serial) : 0);
  return 0;
}

bool pair_round(Bench &b, Frame &f, Rng &rng, int round, const PairCase &c, Tally *tally) {
  HostModel &h = b.host;
  const std::string name = std::string(request_name(c.request)) + " " +
                           (c.earlier ? answer_name(*c.earlier) + ", then " : std::string()) +
                           answer_name(c.lane0) + " + " + answer_name(c.lane1) + ", round " + std::to_string(round);
  Target t;
  if (!prepare(b, rng, c.request, round, &t)) return false;
  clear_log(b, f.log);

  // the request, held at the host
  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_writes = true;
  b.engines[round % kPorts]->push(t.burst);
  const LinkEvent *request = wait_event(b, from, Link::D2hReq, t.line, -1, 3000, "the request of the line");
  if (!request) return false;
  if (request->opcode != c.request) {
    FAIL(b, "%s: line 0x%llx sent %s, expected %s", name.c_str(), ull(t.line), request_name(request->opcode),
         request_name(c.request));
    return false;
  }
  const uint32_t cqid = request->id;
  if (!h.take_held(cqid)) {
    FAIL(b, "%s: the host holds no answer for CQID %u", name.c_str(), cqid);
    return false;
  }
  h.knobs.hold_writes = false;
  b.run(40);
  const uint64_t anomalies = b.scoreboard.counters().host_anomalies;

  Phase phase;
  phase.request = c.request;
  uint32_t pull_uqid = 0;
  std::vector<uint32_t> strays;

  // an earlier answer, and the data of its pull
  if (c.earlier) {
    const Verdict v = judge(phase, *c.earlier);
    if (!v.legal) {
      FAIL(b, "%s: the earlier answer is not legal", name.c_str());
      return false;
    }
    const size_t earlier_from = h.events.size();
    pull_uqid = send(h, cqid, *c.earlier, v, round * 2);
    if (!b.run_until([&] { return !rsps_of(h, earlier_from, cqid).empty(); }, kMeetLimit, "the earlier answer"))
      return false;
    if (v.log >= 0) f.log.event(v.log, arrival(rsps_of(h, earlier_from, cqid)[0]->cycle, 0), cqid, false, t.line,
                                iny::err_source::WriteTrackers);
    if (v.pull) {
      if (!b.run_until([&] { return count_events(h, from, Link::D2hData, t.line, 0) >= 1; }, kAnswerLimit,
                       "the data of the earlier pull"))
        return false;
      phase.paid = true;
    }
    b.run(40);
    const Op *op = f.probe.find(true, t.line, ops_from);
    if (op && op->answered) {
      FAIL(b, "%s: the write of line 0x%llx was answered before its last answer", name.c_str(), ull(t.line));
      return false;
    }
  }

  // the pair, queued together so that it leaves on both lanes in one cycle
  const Answer pair[2] = {c.lane0, c.lane1};
  Verdict verdicts[2];
  const size_t pair_from = h.events.size();
  for (int lane = 0; lane < 2; ++lane) {
    verdicts[lane] = judge(phase, pair[lane]);
    const uint32_t uqid = send(h, cqid, pair[lane], verdicts[lane], round * 2 + lane);
    if (uqid && !pull_uqid) pull_uqid = uqid;
    if (is_stray(pair[lane], verdicts[lane])) strays.push_back(stray_uqid(round * 2 + lane));
  }
  ++tally->planned;
  if (!b.run_until([&] { return rsps_of(h, pair_from, cqid).size() >= 2; }, kMeetLimit, "the two H2D Rsp messages"))
    return false;
  const auto sent = rsps_of(h, pair_from, cqid);
  if (sent[0]->cycle != sent[1]->cycle || sent[0]->opcode != c.lane0.opcode) {
    FAIL(b, "%s: the pair transferred in cycles %llu and %llu, not together on lanes 0 and 1", name.c_str(),
         ull(sent[0]->cycle), ull(sent[1]->cycle));
    return false;
  }
  ++tally->met;
  const uint64_t met_at = sent[0]->cycle;
  if (phase.done) h.close_request(cqid);
  b.run(40);
  for (int lane = 0; lane < 2; ++lane) {
    const Verdict &v = verdicts[lane];
    if (v.log < 0) continue;
    bool known = v.line_known;
    if (v.either_line) {
      const iny::LogRegisters seen = read_log(b);
      known = (seen.first_class & INY_ERR_FIRST_VALID_MASK) && (seen.addr_lo || seen.addr_hi);
      ++tally->either;
      tally->either_line += known;
    }
    f.log.event(v.log, arrival(met_at, lane), cqid, false, known ? t.line : 0,
                known ? iny::err_source::WriteTrackers : iny::err_source::H2dInput);
  }

  // a write that has not passed its completion point stays unanswered until its last answer
  int serial = round * 2 + 2;
  while (!phase.done) {
    b.run(kQuiet);
    const Op *op = f.probe.find(true, t.line, ops_from);
    if (op && op->answered) {
      FAIL(b, "%s: the write of line 0x%llx was answered %lld cycles after the pair, before its last answer",
           name.c_str(), ull(t.line), sll(static_cast<int64_t>(op->answer) - static_cast<int64_t>(met_at)));
      return false;
    }
    const Answer next = next_answer(phase);
    const Verdict v = judge(phase, next);
    if (!v.legal) {
      FAIL(b, "%s: no legal answer left for the tracker", name.c_str());
      return false;
    }
    const size_t next_from = h.events.size();
    const uint32_t uqid = send(h, cqid, next, v, serial++);
    if (uqid && !pull_uqid) pull_uqid = uqid;
    if (!b.run_until([&] { return !rsps_of(h, next_from, cqid).empty(); }, kMeetLimit, "the last answer"))
      return false;
    if (v.log >= 0) f.log.event(v.log, arrival(rsps_of(h, next_from, cqid)[0]->cycle, 0), cqid, false, t.line,
                                iny::err_source::WriteTrackers);
    if (phase.done) h.close_request(cqid);
  }

  // the B and the pull data
  const int pulls_due = phase.pull ? 1 : 0;
  auto finished = [&] {
    const Op *op = f.probe.find(true, t.line, ops_from);
    return op && op->answered && count_events(h, from, Link::D2hData, t.line, 0) >= pulls_due;
  };
  if (!b.run_until(finished, kAnswerLimit, "the B and the pull data of the tracker")) {
    FAIL(b, "%s: the tracker of line 0x%llx did not finish", name.c_str(), ull(t.line));
    return false;
  }
  b.run(60);

  const Op *op = f.probe.find(true, t.line, ops_from);
  const uint32_t want_resp = phase.error && !iny::is_evict(c.request) ? iny::axi_resp::SLVERR : iny::axi_resp::OKAY;
  if (op->resp != want_resp)
    FAIL(b, "%s: the write of line 0x%llx answered %s, expected %s", name.c_str(), ull(t.line),
         op->resp == iny::axi_resp::OKAY ? "OKAY" : "SLVERR", want_resp == iny::axi_resp::OKAY ? "OKAY" : "SLVERR");
  const auto data = events_of(h, from, Link::D2hData, t.line, 0);
  if (static_cast<int>(data.size()) != pulls_due) {
    FAIL(b, "%s: %zu pull data messages for line 0x%llx, expected %d", name.c_str(), data.size(), ull(t.line),
         pulls_due);
  } else if (pulls_due) {
    const LinkEvent &d = *data[0];
    if (d.id != pull_uqid)
      FAIL(b, "%s: pull data carries UQID %u, the pull taken had %u", name.c_str(), d.id, pull_uqid);
    if (d.byte_en != t.byte_en)
      FAIL(b, "%s: pull data byte enables 0x%016llx, expected 0x%016llx", name.c_str(), ull(d.byte_en),
           ull(t.byte_en));
    if (d.bogus) FAIL(b, "%s: pull data carries Bogus", name.c_str());
    if (!same_bytes(d.data, t.want, t.byte_en))
      FAIL(b, "%s: pull data of line 0x%llx differs from the line written", name.c_str(), ull(t.line));
  }
  const uint64_t dropped = b.scoreboard.counters().host_anomalies - anomalies;
  if (dropped != static_cast<uint64_t>(phase.illegal))
    FAIL(b, "%s: the reference model dropped %llu messages, the rules %d", name.c_str(), ull(dropped),
         phase.illegal);
  expect_log(b, g_test, f.log, name.c_str());
  if (!settle(b, 20000, "the end of the round")) return false;

  // nothing answers a dropped pull
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel != Link::D2hData) continue;
    for (uint32_t stray : strays)
      if (e.id == stray) FAIL(b, "%s: D2H Data in cycle %llu carries UQID %u of a dropped pull", name.c_str(),
                              ull(e.cycle), stray);
  }
  return true;
}

void report(const char *test, const Tally &tally, const std::map<uint32_t, int> &met_per_request) {
  std::string per_request;
  for (const auto &entry : met_per_request)
    per_request += std::string(per_request.empty() ? "" : ", ") + request_name(entry.first) + " " +
                   std::to_string(entry.second);
  printf("%s: %d pairs planned, %d met in one cycle on lanes 0 and 1 (%s); %d of %d messages behind a retiring "
         "answer logged with the line\n",
         test, tally.planned, tally.met, per_request.c_str(), tally.either_line, tally.either);
}

// A late pull case has a lane 0 message that completes the tracker's answers and a lane 1 pull that the rules
// drop after it.
bool late_pull_case(const PairCase &c) {
  Phase p;
  p.request = c.request;
  if (c.earlier && !judge(p, *c.earlier).legal) return false;
  if (!judge(p, c.lane0).legal || !p.done) return false;
  return is_pull(c.lane1.opcode) && !judge(p, c.lane1).legal;
}

}  // namespace

// TWO H2D RSP MESSAGES OF ONE WRITE TRACKER IN ONE CYCLE
// Each round holds the answer of one write request and sends two messages for its CQID on H2D Rsp lanes 0 and 1 in
// one cycle. The block must take them in lane order: the outcome, the pull data and the log follow the rules applied
// to lane 0 and then lane 1, and every tracker must finish on its legal answers.
bool body_rsp_lane_pairs(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "rsp_lane_pairs", kQuietEnd);
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  h.knobs.h2d_rsp_stall = 0.0;
  Tally tally;
  std::map<uint32_t, int> met_per_request;
  int round = 0;
  for (const PairCase &c : kCases) {
    const int before = tally.met;
    if (!pair_round(b, f, rng, round++, c, &tally)) break;
    met_per_request[c.request] += tally.met - before;
  }
  report(g_test, tally, met_per_request);
  const int planned = static_cast<int>(sizeof kCases / sizeof kCases[0]);
  if (tally.met != planned)
    FAIL(b, "%d of %d planned pairs met in one cycle on lanes 0 and 1", tally.met, planned);
  h.knobs.rsp_two_lanes = 0.8;
  if (!set_policy(b, iny::clean_policy::Silent)) return false;
  return wrap_up(b, f);
}

// A LAST ANSWER ON LANE 0 AND A LATE PULL ON LANE 1
// Each round sends the last answer of one write request on H2D Rsp lane 0 and, in the same cycle, a pull for its
// CQID on lane 1 with a UQID that names no pull. The pull must be dropped and logged, and the tracker must finish
// on lane 0 alone, sending only the data of the pull it took.
bool body_rsp_lane_late_pull(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "rsp_lane_late_pull", kQuietEnd);
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  h.knobs.h2d_rsp_stall = 0.0;
  Tally tally;
  std::map<uint32_t, int> met_per_request;
  int round = 0;
  for (const PairCase &c : kLatePulls) {
    if (!late_pull_case(c)) {
      FAIL(b, "round %d: %s %s + %s is not a last answer followed by a dropped pull", round,
           request_name(c.request), answer_name(c.lane0).c_str(), answer_name(c.lane1).c_str());
      return false;
    }
    const int before = tally.met;
    if (!pair_round(b, f, rng, round++, c, &tally)) break;
    met_per_request[c.request] += tally.met - before;
  }
  report(g_test, tally, met_per_request);
  const int planned = static_cast<int>(sizeof kLatePulls / sizeof kLatePulls[0]);
  if (tally.met != planned)
    FAIL(b, "%d of %d planned pairs met in one cycle on lanes 0 and 1", tally.met, planned);
  if (tally.met < kLatePullsNeeded)
    FAIL(b, "%d last answers met a late pull in one cycle, at least %d needed", tally.met, kLatePullsNeeded);
  h.knobs.rsp_two_lanes = 0.8;
  if (!set_policy(b, iny::clean_policy::Silent)) return false;
  return wrap_up(b, f);
}
