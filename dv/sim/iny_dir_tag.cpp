#include "iny_dir_tag.h"

#include <cstring>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

// REPLAY ADMISSION
// One bank with every read tracker busy and the replay buffer full must hold AXI reads back, lose none and
// return each read its fill data in ID order once the host answers.
bool body_replay_admission(Bench &b, Rng &) {
  HostModel &h = b.host;
  const int bank = 2;
  int bad_resp = 0;
  uint64_t pushed = 0, r_before = 0;
  for (auto &engine : b.engines) {
    engine->knobs.max_reads = 64;
    engine->on_r = [&bad_resp](const AxiR &r) { bad_resp += r.resp != 0; };
    r_before += engine->stats.r;
  }
  h.knobs.hold_answers = true;

  // 64 misses, eight sets of eight lines
  for (int i = 0; i < 64; ++i) {
    b.engines[i % 4]->push(read_burst(bank_line(1, bank, i % 8, i / 8), static_cast<uint8_t>((i / 4) % 16)));
    ++pushed;
  }
  if (!b.run_until([&] { return h.stats.reads >= 64; }, 5000, "64 RdAny to one bank")) return false;
  b.run(100);

  // reads of lines waiting for their fill
  for (int i = 0; i < 24; ++i) {
    b.engines[i % 4]->push(read_burst(bank_line(1, bank, i % 8, i / 8), static_cast<uint8_t>(i % 16)));
    ++pushed;
  }
  b.run(100);

  // misses to other sets of the bank, back to back on every port
  for (int p = 0; p < kPorts; ++p)
    for (int n = 0; n < 40; ++n) {
      b.engines[p]->push(read_burst(bank_line(1, bank, 8 + n, 8 + p), static_cast<uint8_t>(n % 16)));
      ++pushed;
    }
  b.run(1500);

  uint64_t accepted = 0, waits = 0;
  for (const auto &engine : b.engines) {
    accepted += engine->stats.ar;
    waits += engine->stats.ar_waits;
  }
  printf("replay admission: %llu of %llu reads accepted while the answers were held, AR waited %llu cycles\n",
         static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(pushed),
         static_cast<unsigned long long>(waits));
  if (h.stats.reads != 64)
    errors().fail(b.cycle(), "directed", "%llu read requests with 64 read trackers in the bank, expected 64",
                  static_cast<unsigned long long>(h.stats.reads));
  for (const LinkEvent &e : h.events)
    if (e.channel == Link::D2hReq && e.opcode <= 3 && (e.id >> 6) != static_cast<uint32_t>(bank))
      errors().fail(e.cycle, "directed", "read CQID %u outside bank %d", e.id, bank);

  if (!finish(b, "the held reads")) return false;
  uint64_t r_after = 0;
  for (auto &engine : b.engines) {
    r_after += engine->stats.r;
    engine->on_r = nullptr;
  }
  if (r_after - r_before != pushed)
    errors().fail(b.cycle(), "directed", "%llu R beats for %llu single-beat reads",
                  static_cast<unsigned long long>(r_after - r_before), static_cast<unsigned long long>(pushed));
  if (bad_resp) errors().fail(b.cycle(), "directed", "%d reads returned SLVERR", bad_resp);
  return !b.fatal();
}

// SNOOP BURST INTO ONE SET
// Each round reads six lines of one set of bank 0 into the cache, then sends ten fills of other lines of that
// set, one per cycle from the four ports. The host snoops every fill at its GO, and for six cycles from the
// first GO of the round it also snoops the six cached lines, one per cycle. The cached lines have no fill
// pending, so their latency is measured against the bound of the specification.
bool body_snoop_burst_set(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  const int rounds = 40;
  const int cached = 6;
  const int fills = 10;
  const size_t clear_before = h.stats.snoop_lat_clear.size();

  for (int round = 0; round < rounds && !b.fatal(); ++round) {
    const int set = round % 48;
    const int group = 10 + round / 48;
    std::vector<uint64_t> resident;
    for (int k = 0; k < cached; ++k) {
      resident.push_back(bank_line(group, 0, set, k));
      b.engines[k % kPorts]->push(read_burst(resident.back(), static_cast<uint8_t>(k)));
    }
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the resident lines")) return false;

    h.knobs.go_snoop = 1.0;
    const uint64_t go_before = h.stats.go_snoop[0] + h.stats.go_snoop[1] + h.stats.go_snoop[2] +
                               h.stats.go_snoop[3] + h.stats.go_snoop[4];
    for (int k = 0; k < fills; ++k)
      b.engines[k % kPorts]->push(read_burst(bank_line(group, 0, set, cached + k), static_cast<uint8_t>(k)));

    int sent = 0;
    for (uint64_t wait = 0; wait < 20000 && sent < cached && !b.fatal(); ++wait) {
      const uint64_t go_now = h.stats.go_snoop[0] + h.stats.go_snoop[1] + h.stats.go_snoop[2] +
                              h.stats.go_snoop[3] + h.stats.go_snoop[4];
      if (go_now != go_before) h.snoop(resident[sent++], pick_snoop_op(rng));
      b.step();
    }
    if (sent < cached) errors().fail(b.cycle(), "directed", "round %d: no GO of the fills seen", round);
    if (!b.run_until([&] { return all_idle(b); }, 40000, "the fills and snoops")) return false;
    h.knobs.go_snoop = 0.0;
  }

  const size_t measured = h.stats.snoop_lat_clear.size() - clear_before;
  printf("snoop burst: %zu snoops with no fill pending over %d rounds\n", measured, rounds);
  if (measured < static_cast<size_t>(rounds * cached / 2))
    errors().fail(b.cycle(), "directed", "only %zu snoops measured with no fill pending", measured);
  return !b.fatal();
}

// SAME-SET STREAMS
// Four ports keep their queues full with reads, ownership writes (some partial), weak, strong and flush writes over
// 24 lines of one set of bank 1, so most ops of the bank meet an older op of the set in S1 to S3. Snoops of
// the same lines arrive at 0.1 per cycle. The scoreboard checks every answer and every line.
bool body_set_stream(Bench &b, Rng &rng) {
  std::vector<uint64_t> lines;
  for (int k = 0; k < 24; ++k) lines.push_back(bank_line(12, 1, 21, k));
  for (int p = 0; p < kPorts; ++p) {
    b.engines[p]->refill = [lines](AxiEngine &e, uint64_t) {
      Rng &r = e.rng();
      const uint64_t line = lines[r.below(lines.size())];
      const uint8_t id = static_cast<uint8_t>(r.below(kAxiIds));
      const uint64_t kind = r.below(10);
      if (kind < 5) {
        if (e.reads_queued() < 4) e.push(read_burst(line, id));
      } else if (e.writes_queued() < 4) {
        // AWUSER write class: ownership 0, weak 1, strong 2, flush 3
        const uint8_t user = kind < 7 ? 0 : static_cast<uint8_t>(kind - 6);
        AxiBurst burst = (kind == 6) ? partial_write(r, line, id) : line_burst(r, true, line, 1, id, user);
        burst.user = user;
        e.push(burst);
      }
    };
  }
  const uint64_t window = 8000;
  for (uint64_t i = 0; i < window && !b.fatal(); ++i) {
    if (rng.chance(0.1)) b.host.snoop(lines[rng.below(lines.size())], pick_snoop_op(rng));
    b.step();
  }
  for (auto &engine : b.engines) engine->refill = nullptr;
  if (!b.run_until([&] { return all_idle(b); }, 60000, "the same-set streams")) return false;
  uint64_t ar = 0, aw = 0;
  for (const auto &engine : b.engines) {
    ar += engine->stats.ar;
    aw += engine->stats.aw;
  }
  printf("set stream: %llu reads and %llu writes to one set over %llu cycles\n",
         static_cast<unsigned long long>(ar), static_cast<unsigned long long>(aw),
         static_cast<unsigned long long>(window));
  if (ar + aw < window / 8)
    errors().fail(b.cycle(), "directed", "only %llu operations to the set in %llu cycles",
                  static_cast<unsigned long long>(ar + aw), static_cast<unsigned long long>(window));
  return !b.fatal();
}

namespace {

// SAME-LINE CHAINS
constexpr uint64_t kGroupChain = 0x60;

// An eviction class hitting an M line: the line leaves as a DirtyEvict and the write parks behind it.
AxiBurst evicting_write(Rng &rng, int kind, uint64_t line, uint8_t id) {
  switch (kind) {
    case 0:
      return line_burst(rng, true, line, 1, id, 2);
    case 1: {
      AxiBurst w = line_burst(rng, true, line, 1, id, 2);
      w.beats[0].strb = (rng.next() | 1) & ~(1ull << 63);
      return w;
    }
    case 2:
      return line_burst(rng, true, line, 1, id, 1);
    default:
      return line_burst(rng, true, line, 1, id, 3);
  }
}

const char *evicting_name(int kind) {
  static const char *names[] = {"full strong write", "partial strong write", "weak write", "flush write"};
  return names[kind & 3];
}

struct ChainStats {
  int rounds = 0;
  Span read_after_write;  // mode A, read accept minus write accept
  Span read_after_pull;   // mode B, read accept minus GO_WritePull transfer
};

// X ends in M, a write of an evicting class parks behind the DirtyEvict of X, and reads of X from other ports
// follow. In mode A the read is pushed 0 to 4 cycles after the write. In mode B a partial ownership write of X
// parks as well, and the read is pushed around the GO_WritePull that lets the chain replay.
bool chain_round(Bench &b, Frame &f, Rng &rng, int round, bool mode_b, int offset, ChainStats &st) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(kGroupChain + static_cast<uint64_t>(round / 64), round % 4, round % 64, 0);
  const int write_port = round % kPorts;
  const int read_port = (round + 1 + static_cast<int>(rng.below(3))) % kPorts;
  const int kind = static_cast<int>(rng.below(4));

  h.knobs.go_m = 0.0;
  b.engines[write_port]->push(line_burst(rng, true, x, 1, 1, 0));
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the ownership write that makes X M")) return false;

  const size_t from = h.events.size();
  const size_t ops_from = f.probe.ops.size();
  h.knobs.hold_writes = true;
  b.engines[write_port]->push(evicting_write(rng, kind, x, 2));
  if (!mode_b) {
    b.run(static_cast<uint64_t>(offset));
    b.engines[read_port]->push(read_burst(x, 3));
  }
  const LinkEvent *evict = nullptr;
  if (!b.run_until([&] { return (evict = first_event(h, from, Link::D2hReq, x)) != nullptr; }, 3000,
                   "the DirtyEvict of X"))
    return false;
  if (evict->opcode != iny::d2h_req::DirtyEvict)
    FAIL(b, "round %d: %s of M line 0x%llx sent opcode %u first, expected DirtyEvict", round, evicting_name(kind),
         static_cast<unsigned long long>(x), evict->opcode);
  const uint32_t cqid = evict->id;
  b.run(20);

  if (mode_b) {
    int own_port = 0;
    while (own_port == write_port || own_port == read_port) ++own_port;
    b.engines[own_port]->push(partial_write(rng, x, 4));
    b.run(20);
    const size_t rsp_from = h.events.size();
    h.knobs.hold_writes = false;
    const int lead = offset < 0 ? -offset : 0;
    if (lead) {
      b.engines[read_port]->push(read_burst(x, 3));
      b.run(static_cast<uint64_t>(lead));
    }
    h.release_answer(x, b.cycle());
    if (!lead) {
      b.run(static_cast<uint64_t>(offset));
      b.engines[read_port]->push(read_burst(x, 3));
    }
    if (!b.run_until([&] { return rsp_for(h, rsp_from, cqid) != nullptr; }, 2000, "the GO_WritePull of X"))
      return false;
    const LinkEvent *pull = rsp_for(h, rsp_from, cqid);
    if (!b.run_until([&] { return f.probe.find_last(false, x, ops_from) != nullptr; }, 2000, "the read of X")) return false;
    st.read_after_pull.add(static_cast<int64_t>(f.probe.find_last(false, x, ops_from)->accept) -
                           static_cast<int64_t>(pull->cycle));
  } else {
    const Op *write = f.probe.find_last(true, x, ops_from);
    const Op *read = f.probe.find_last(false, x, ops_from);
    if (write && read)
      st.read_after_write.add(static_cast<int64_t>(read->accept) - static_cast<int64_t>(write->accept));
  }

  release_all(b);
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the parked chain of X")) return false;
  for (size_t i = ops_from; i < f.probe.ops.size(); ++i)
    if (!f.probe.ops[i].answered || f.probe.ops[i].resp != iny::axi_resp::OKAY)
      FAIL(b, "round %d: %s on line 0x%llx %s", round, f.probe.ops[i].write ? "write" : "read",
           static_cast<unsigned long long>(f.probe.ops[i].line), f.probe.ops[i].answered ? "SLVERR" : "unanswered");
  if (events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size() != 1)
    FAIL(b, "round %d: %zu DirtyEvicts of line 0x%llx, expected one", round,
         events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict).size(), static_cast<unsigned long long>(x));
  ++st.rounds;
  return !b.failed();
}

}  // namespace

// READS BEHIND A PARKED CHAIN
// A write parks behind the DirtyEvict of its own M line, and a read of the line follows from another port, 0 to
// 4 cycles after the write, or from 2 cycles before to 14 cycles after the GO_WritePull that lets the chain
// replay with a partial ownership write parked between them. The scoreboard checks every answer and the
// evicted data against the reference model.
bool body_park_chain_read(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "park_chain_read", kQuietEnd);
  ChainStats st;
  int round = 0;
  for (int offset = 0; offset <= 4; ++offset)
    for (int repeat = 0; repeat < 2; ++repeat)
      if (!chain_round(b, f, rng, round++, false, offset, st)) return false;
  for (int offset = -2; offset <= 14; ++offset)
    if (!chain_round(b, f, rng, round++, true, offset, st)) return false;
  printf("%s: %d rounds, read accepted %lld to %lld cycles after the parked write, %lld to %lld cycles after the "
         "GO_WritePull\n",
         g_test, st.rounds, static_cast<long long>(st.read_after_write.low),
         static_cast<long long>(st.read_after_write.high), static_cast<long long>(st.read_after_pull.low),
         static_cast<long long>(st.read_after_pull.high));
  expect_log(b, g_test, f.log, "at the end");
  return wrap_up(b, f);
}

namespace {

constexpr int kWays = 16;

AxiBurst read_line(uint64_t line, int id) {
  AxiBurst burst;
  burst.id = static_cast<uint8_t>(id % kAxiIds);
  burst.addr = line << 6;
  return burst;
}

}  // namespace

// VICTIM BESIDE A PENDING WAY
// Way 0 of a set waits for a held fill while ways 1 to 15 hold valid lines. A miss in the set must take one
// of those as its victim and reach the host at once, not wait for the install into way 0.
bool body_victim_beside_pending(Bench &b, Rng &) {
  HostModel &h = b.host;
  AxiEngine &held_port = *b.engines[0];
  AxiEngine &port = *b.engines[1];
  const uint64_t first = bank_line(12, 1, 5);

  h.knobs.hold_answers = true;
  const uint64_t reads = h.stats.reads;
  held_port.push(read_line(first, 0));
  if (!b.run_until([&] { return h.stats.reads > reads; }, 5000, "the held read")) return false;
  h.knobs.hold_answers = false;

  for (int tag = 1; tag < kWays; ++tag) port.push(read_line(first + tag * kTagStride, tag));
  if (!b.run_until([&] { return port.idle(); }, 20000, "the reads of ways 1 to 15")) return false;
  b.run(200);

  // the miss, with the fill of way 0 still held
  port.push(read_line(first + kWays * kTagStride, 0));
  if (!b.run_until([&] { return port.idle(); }, 3000, "the miss beside the pending way")) return false;
  if (held_port.idle())
    errors().fail(b.cycle(), "directed", "the held read of way 0 completed before its answer was released");
  printf("victim beside pending: miss completed at cycle %llu with the fill of way 0 held\n",
         static_cast<unsigned long long>(b.cycle()));

  h.release_answers(b.cycle());
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the released read")) return false;
  return !b.fatal();
}
