#include "iny_dir_read.h"

#include <algorithm>
#include <cstring>

#include "iny_dir_common.h"

using namespace directed;
namespace err_class = iny::err_class;

// FREE READ TRACKER AFTER A HOLD
// A read of bank 1 waits for its answer while bank 0 is idle. An illegal H2D Rsp names the bank 1 tracker, and
// read misses to bank 0 reach port 0 in every cycle from 3 before to 6 after it. Every read completes, the message
// is logged against the waiting read, and that read completes once answered.
bool body_read_tracker_after_hold(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "read_tracker_after_hold", kRecordEnd);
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

namespace {

constexpr uint64_t kOrderGroup = 0x62;
constexpr uint64_t kOrderLimit = 4000;  // cycles for a round to complete and be snooped

// INSTALL ORDER FROM THE TRANSFERS
// A fill as the ports show it. Its rank is the lane of the message that completed it: H2D Rsp lane 0, lane 1,
// then H2D Data. A tracker whose GO and H2D Data transfer in one cycle ranks by its GO lane.
struct PortFill {
  uint64_t line = 0;
  uint32_t cqid = 0;
  uint64_t request = 0;
  uint64_t go = 0, data = 0;
  int go_lane = 0;
  uint64_t last = 0;
  int rank = 0;
  uint64_t latest = 0;  // the latest cycle its install may leave S3
  bool snooped = false;
};

int rsp_lane(const HostModel &h, size_t index) {
  if (index == 0) return 0;
  const LinkEvent &e = h.events[index];
  const LinkEvent &before = h.events[index - 1];
  return before.channel == Link::H2dRsp && before.cycle == e.cycle ? 1 : 0;
}

// Takes the GO and H2D Data transfers of each fill from the host record.
void read_transfers(const HostModel &h, size_t from, std::vector<PortFill> &fills) {
  for (PortFill &f : fills) {
    if (f.last) continue;
    for (size_t i = from; i < h.events.size(); ++i) {
      const LinkEvent &e = h.events[i];
      if (e.id != f.cqid || e.cycle < f.request) continue;
      if (e.channel == Link::H2dRsp && e.opcode == iny::h2d_rsp::GO && !f.go) {
        f.go = e.cycle;
        f.go_lane = rsp_lane(h, i);
      }
      if (e.channel == Link::H2dData && !f.data) f.data = e.cycle;
    }
    if (!f.go || !f.data) continue;
    f.last = std::max(f.go, f.data);
    f.rank = f.go >= f.data ? f.go_lane : 2;
  }
}

// Interface specification, snoop latency: the complete fills of a bank install in the order of their last
// transfers, and each leaves S3 within 10 + 5 r cycles of it. Fills of earlier rounds have all left.
void place_installs(std::vector<PortFill> &fills) {
  std::vector<PortFill *> order;
  for (PortFill &f : fills)
    if (f.last) order.push_back(&f);
  std::stable_sort(order.begin(), order.end(), [](const PortFill *a, const PortFill *b) {
    return a->last != b->last ? a->last < b->last : a->rank < b->rank;
  });
  for (size_t i = 0; i < order.size(); ++i) {
    uint64_t ahead = 0;
    for (size_t j = 0; j < i; ++j)
      ahead += bank_of(order[j]->line) == bank_of(order[i]->line) && order[j]->latest >= order[i]->last;
    order[i]->latest = order[i]->last + iny::install_window(ahead, false);
  }
}

struct OrderRound {
  size_t events_from = 0, ops_from = 0;
  std::vector<PortFill> fills;
};

// Reads of every line with the answers held, and the CQID of each request.
bool open_fills(Bench &b, Frame &f, OrderRound &r, const std::vector<uint64_t> &lines) {
  HostModel &h = b.host;
  h.knobs.hold_answers = true;
  r.events_from = h.events.size();
  r.ops_from = f.probe.ops.size();
  for (size_t k = 0; k < lines.size(); ++k)
    b.engines[k % kPorts]->push(read_burst(lines[k], static_cast<uint8_t>(k / kPorts % kAxiIds)));
  for (uint64_t line : lines) {
    const LinkEvent *request = nullptr;
    if (!wait_request(b, r.events_from, line, &request, 3000, "the held reads")) return false;
    PortFill fill;
    fill.line = line;
    fill.cqid = request->id;
    fill.request = request->cycle;
    r.fills.push_back(fill);
  }
  h.knobs.hold_answers = false;
  return true;
}

// Answers one held read, its GO `go` cycles and its H2D Data `data` cycles from now.
void answer_in(Bench &b, uint64_t line, int go, int data) {
  HostModel &h = b.host;
  h.knobs.go_delay = go;
  h.knobs.data_delay = data;
  if (!h.release_answer(line, b.cycle())) FAIL(b, "the read of line 0x%llx was not held", ull(line));
  b.step();
}

// Each fill is snooped in the first cycle after its latest install. That snoop must meet the fast-class bound, and
// every read must return OKAY after both of its messages have transferred.
bool close_fills(Bench &b, Frame &f, OrderRound &r, Rng &rng, int round) {
  HostModel &h = b.host;
  const uint64_t limit = b.cycle() + kOrderLimit;
  auto done = [&] {
    for (const PortFill &fill : r.fills)
      if (!fill.snooped) return false;
    return true;
  };
  while (!done() && !b.fatal()) {
    if (b.cycle() > limit) {
      FAIL(b, "round %d: fills not all complete and snooped by cycle %llu", round, ull(limit));
      return false;
    }
    read_transfers(h, r.events_from, r.fills);
    place_installs(r.fills);
    for (PortFill &fill : r.fills)
      if (fill.latest && !fill.snooped && b.cycle() > fill.latest) fill.snooped = h.snoop(fill.line, pick_snoop_op(rng));
    b.step();
  }
  h.knobs.go_delay = h.knobs.data_delay = -1;
  if (!b.run_until([&] { return f.probe.answered(r.ops_from) == r.fills.size(); }, kOrderLimit, "the fill reads"))
    return false;
  if (!settle(b, kOrderLimit, "the snoops of the fills")) return false;

  const std::vector<iny::SnoopRecord> &snoops = h.snoop_records();
  const std::vector<iny::SnoopVerdict> verdicts = h.judge_snoops();
  for (const PortFill &fill : r.fills) {
    const Op *op = f.probe.find(false, fill.line, r.ops_from);
    if (!op || op->resp != iny::axi_resp::OKAY)
      FAIL(b, "round %d: read of line 0x%llx (CQID %u) answered %s", round, ull(fill.line), fill.cqid,
           op ? "SLVERR" : "never");
    else if (op->answer <= fill.last)
      FAIL(b, "round %d: read of line 0x%llx (CQID %u) answered at %llu, its last message transferred at %llu",
           round, ull(fill.line), fill.cqid, ull(op->answer), ull(fill.last));
    size_t s = snoops.size();
    for (size_t i = 0; i < snoops.size() && s == snoops.size(); ++i)
      if (snoops[i].line == fill.line && snoops[i].accept > fill.latest) s = i;
    if (s == snoops.size() || !verdicts[s].judged) {
      FAIL(b, "round %d: the snoop of line 0x%llx was not answered", round, ull(fill.line));
      continue;
    }
    const iny::SnoopVerdict &v = verdicts[s];
    if (v.fast_seen > v.fast_bound)
      FAIL(b, "round %d: snoop of line 0x%llx (bank %d, CQID %u) accepted at %llu after the latest install %llu "
           "(last message %llu on lane %d): %llu counted cycles against the fast bound %llu", round, ull(fill.line),
           bank_of(fill.line), fill.cqid, ull(snoops[s].accept), ull(fill.latest), ull(fill.last), fill.rank,
           ull(v.fast_seen), ull(v.fast_bound));
  }
  return !b.fatal();
}

uint64_t order_line(int &serial, int bank) {
  const int n = serial++;
  return bank_line(kOrderGroup, bank, n % 64, 1 + n / 64);
}

}  // namespace

// GO ONE CYCLE AFTER ANOTHER FILL'S DATA
// Six fills of one bank complete together to keep its installs busy. Right behind them fill A gets its H2D Data
// last and fill B gets its GO last, alone on H2D Rsp lane 0, from two cycles before to three after A's data. The
// window of each fill is computed from the transfers alone, and every line is snooped just after it.
bool body_go_snoop_order(Bench &b, Rng &rng) {
  constexpr int kRounds = 24;
  constexpr int kBusy = 6;
  Frame f;
  begin(b, f, "go_snoop_order", kRecordEnd);
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  int serial = 0, pattern = 0;
  std::set<int64_t> spacing;
  for (int round = 0; round < kRounds && !b.fatal(); ++round) {
    const int bank = round % 4;
    std::vector<uint64_t> lines;
    for (int k = 0; k < kBusy + 2; ++k) lines.push_back(order_line(serial, bank));
    OrderRound r;
    if (!open_fills(b, f, r, lines)) return false;

    // busy fills, then A (data last) and B (GO last)
    const int shift = round % 6 - 2;
    const int data_at = kBusy + 4;
    answer_in(b, lines[kBusy], 0, data_at);
    answer_in(b, lines[kBusy + 1], data_at - 1 + shift, 0);
    for (int k = 0; k < kBusy; ++k) {
      h.knobs.go_delay = h.knobs.data_delay = 0;
      h.release_answer(lines[k], b.cycle());
    }
    b.step();
    if (!close_fills(b, f, r, rng, round)) return false;

    const PortFill &a = r.fills[kBusy], &second = r.fills[kBusy + 1];
    const int64_t gap = static_cast<int64_t>(second.go) - static_cast<int64_t>(a.data);
    spacing.insert(gap);
    pattern += a.rank == 2 && second.go > second.data && second.go_lane == 0 && gap == 1;
  }
  printf("%s: B's GO from A's H2D Data:%s, GO alone on lane 0 one cycle after the data in %d rounds\n", g_test,
         offsets(spacing).c_str(), pattern);
  if (!pattern) FAIL(b, "no round put B's GO on lane 0 one cycle after A's H2D Data");
  h.knobs.rsp_two_lanes = 0.8;
  return wrap_up(b, f);
}

// ONE CYCLE COMPLETES SEVERAL FILLS
// Round kinds, in turn: one tracker gets its GO and H2D Data in one cycle; two trackers get their GOs in one cycle,
// one of them with its data; three trackers of one bank complete in one cycle, two on GO lanes 0 and 1 and one on
// H2D Data. After each round 24 more reads of the bank reuse its trackers, and every read must return OKAY only
// after its own messages.
bool body_fill_same_cycle(Bench &b, Rng &rng) {
  constexpr int kRounds = 24;
  constexpr int kReuse = 24;
  Frame f;
  begin(b, f, "fill_same_cycle", kRecordEnd);
  HostModel &h = b.host;
  h.knobs.rsp_two_lanes = 1.0;
  int serial = 0;
  int both_lane[2] = {}, three = 0;
  for (int round = 0; round < kRounds && !b.fatal(); ++round) {
    const int bank = round % 4;
    const int kind = round % 3;
    std::vector<uint64_t> lines;
    for (int k = 0; k < 3; ++k) lines.push_back(order_line(serial, bank));
    OrderRound r;
    if (!open_fills(b, f, r, lines)) return false;

    // the three messages that complete in cycle t = now + 7
    if (kind == 0) {
      answer_in(b, lines[1], 0, 3);
      answer_in(b, lines[2], 3, 0);
      for (int k = 0; k < 5; ++k) b.step();
      answer_in(b, lines[0], 0, 0);
    } else if (kind == 1) {
      answer_in(b, lines[0], 7, 0);
      answer_in(b, lines[2], 0, 1);
      for (int k = 0; k < 5; ++k) b.step();
      answer_in(b, lines[1], 0, 0);
    } else {
      answer_in(b, lines[0], 7, 0);
      answer_in(b, lines[1], 6, 0);
      answer_in(b, lines[2], 0, 5);
    }
    if (!close_fills(b, f, r, rng, round)) return false;
    for (const PortFill &fill : r.fills)
      if (fill.go == fill.data) ++both_lane[fill.go_lane];
    int together = 0;
    for (const PortFill &fill : r.fills) together += fill.last == r.fills[0].last;
    three += together == 3;

    OrderRound reuse;
    std::vector<uint64_t> again;
    for (int k = 0; k < kReuse; ++k) again.push_back(order_line(serial, bank));
    if (!open_fills(b, f, reuse, again)) return false;
    for (const uint64_t line : again) answer_in(b, line, static_cast<int>(rng.below(40)), static_cast<int>(rng.below(40)));
    if (!close_fills(b, f, reuse, rng, round)) return false;
  }
  printf("%s: GO and H2D Data of one tracker in one cycle on lane 0 %d and lane 1 %d times, three fills of a bank "
         "complete in one cycle %d times\n", g_test, both_lane[0], both_lane[1], three);
  if (!both_lane[0] || !both_lane[1] || !three)
    FAIL(b, "a same-cycle completion was not reached (lane 0 %d, lane 1 %d, three at once %d)", both_lane[0],
         both_lane[1], three);
  h.knobs.rsp_two_lanes = 0.8;
  return wrap_up(b, f);
}
