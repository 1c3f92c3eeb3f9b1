#include "iny_directed.h"

#include <algorithm>
#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "iny_dcoh_regs.h"
#include "iny_traffic.h"

namespace {


// WAITS AND LOOK-UPS
void release_all(Bench &b) {
  b.host.knobs.hold_answers = false;
  b.host.knobs.hold_req_credits = false;
  b.host.release_answers(b.cycle());
}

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

bool seen(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1) {
  return !events_of(h, from, channel, line, opcode).empty();
}

const char *rsp_name(uint32_t op) {
  static const char *names[] = {"RspIHitI", "RspVHitV", "RspIHitSE", "RspSHitSE", "RspSFwdM", "RspIFwdM"};
  return op < 6 ? names[op] : "illegal";
}

void merge(uint8_t *line, const WriteBeat &beat) {
  for (int i = 0; i < kLineBytes; ++i)
    if (beat.strb >> i & 1) line[i] = beat.data[i];
}

// Reads X on port 0, and with dirty set writes the whole line so X ends in M with data the host lacks.
bool own_line(Bench &b, Rng &rng, uint64_t x, bool dirty, uint8_t *written) {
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

// With answers held, 15 reads of other lines of the set leave every way but the one of X waiting for a
// fill, so the next miss in the set must take X as its victim.
bool fill_ways(Bench &b, uint64_t x) {
  AxiEngine &engine = *b.engines[1];
  const uint64_t reads = b.host.stats.reads;
  for (int tag = 1; tag <= 15; ++tag) engine.push(read_burst(set_mate(x, tag), static_cast<uint8_t>(tag)));
  return b.run_until([&] { return b.host.stats.reads >= reads + 15; }, 10000, "the reads that fill the set");
}

bool finish(Bench &b, const char *what) {
  release_all(b);
  return b.run_until([&] { return all_idle(b); }, 40000, what);
}

}  // namespace

// SETUP
void setup_directed(Bench &b) {
  HostKnobs &k = b.host.knobs;
  if (k.lat_ns < 0) k.lat_ns = 100.0;
  k.go_i = 0.0;
  k.go_s = 0.0;
  k.data_jitter = 4;
  k.clean_drop = 0.5;
  b.host.record = true;
}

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

// TRACKER RETIRE WINDOW
// A DirtyEvict of X retires while a read of X, or a SnpInv of X, is in the bank pipeline. The dirty data
// must reach the host once, the read must see it and nothing may hang.
namespace {

bool retire_window_run(Bench &b, Rng &rng, int index, bool snoop_variant, int offset) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(2, index % 4, 8 + index, 0);
  uint8_t written[kLineBytes];
  if (!own_line(b, rng, x, true, written)) return false;
  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  if (!fill_ways(b, x)) return false;
  b.engines[1]->push(read_burst(set_mate(x, 16), 0));
  if (!b.run_until([&] { return seen(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict); }, 5000,
                   "the DirtyEvict of X"))
    return false;
  b.run(20);

  AxiEngine &engine = *b.engines[2];
  uint8_t returned[kLineBytes];
  bool read_back = false;
  uint64_t start = 0;
  if (!snoop_variant) {
    engine.on_r = [&](const AxiR &r) {
      memcpy(returned, r.data, kLineBytes);
      read_back = r.resp == 0;
    };
    const uint64_t ar = engine.stats.ar;
    engine.push(read_burst(x, 3));
    if (!b.run_until([&] { return engine.stats.ar > ar; }, 1000, "the AR of X")) return false;
    start = b.cycle() - 1;
    b.run(offset);
    h.release_answer(x, b.cycle());
  } else if (offset >= 0) {
    // The host sends the pull without waiting for the snoop answer, a race the block must not rely on
    // the host to avoid.
    h.knobs.pull_behind_snoop = true;
    if (!h.snoop(x, iny::h2d_req::SnpInv)) errors().fail(b.cycle(), "directed", "host refused the snoop");
    start = b.cycle();
    b.run(offset);
    h.release_answer(x, b.cycle());
  } else {
    h.release_answer(x, b.cycle());
    start = b.cycle();
    b.run(-offset);
    if (!h.snoop(x, iny::h2d_req::SnpInv, true)) errors().fail(b.cycle(), "directed", "host refused the snoop");
  }
  if (!b.run_until([&] { return !events_of(h, from, Link::D2hData, x, 0).empty(); }, 5000, "the pull data of X"))
    return false;
  if (!finish(b, "the end of the retire window run")) return false;
  engine.on_r = nullptr;
  h.knobs.pull_behind_snoop = false;

  const auto pull_rsp = events_of(h, from, Link::H2dRsp, x, iny::h2d_rsp::GO_WritePull);
  const auto pulls = events_of(h, from, Link::D2hData, x, 0);
  const auto snoop_data = events_of(h, from, Link::D2hData, x, 1);
  const auto answers = events_of(h, from, Link::D2hRsp, x);
  int real_copies = 0;
  for (const auto *e : pulls) real_copies += !e->bogus;
  for (const auto *e : snoop_data) real_copies += !e->bogus;
  const long long pull_at = pull_rsp.empty() ? -1 : static_cast<long long>(pull_rsp.front()->cycle - start);
  const auto snoops = events_of(h, from, Link::H2dReq, x);
  const long long pull_after_snoop = pull_rsp.empty() || snoops.empty()
                                         ? 0
                                         : static_cast<long long>(pull_rsp.front()->cycle) -
                                               static_cast<long long>(snoops.front()->cycle);

  if (pulls.size() != 1)
    errors().fail(b.cycle(), "directed", "run %d: %zu pull data messages for X, expected 1", index, pulls.size());
  if (real_copies != 1)
    errors().fail(b.cycle(), "directed", "run %d: %d copies of the dirty data of X with Bogus 0, expected 1",
                  index, real_copies);
  for (const auto *e : pulls)
    if (!e->bogus && memcmp(e->data, written, kLineBytes))
      errors().fail(e->cycle, "directed", "run %d: pull data of X is not the written line", index);
  for (const auto *e : snoop_data)
    if (memcmp(e->data, written, kLineBytes))
      errors().fail(e->cycle, "directed", "run %d: snoop data of X is not the written line", index);

  if (!snoop_variant) {
    const auto evicts = events_of(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
    bool refetch = false;
    for (const auto *e : events_of(h, from, Link::D2hReq, x, iny::d2h_req::RdAny))
      refetch = refetch || e->cycle > evicts.front()->cycle;
    if (!refetch) errors().fail(b.cycle(), "directed", "run %d: no RdAny of X after its DirtyEvict", index);
    if (!read_back)
      errors().fail(b.cycle(), "directed", "run %d: the read of X did not return OKAY", index);
    else if (memcmp(returned, written, kLineBytes))
      errors().fail(b.cycle(), "directed", "run %d: the read of X did not return the written line", index);
    printf("retire window: read run %d, GO_WritePull %lld cycles after the AR, pulls %zu, RdAny of X %s\n",
           index, pull_at, pulls.size(), refetch ? "after the evict" : "missing");
    return true;
  }

  if (answers.size() != 1) {
    errors().fail(b.cycle(), "directed", "run %d: %zu snoop answers for X", index, answers.size());
    return true;
  }
  const uint32_t answer = answers.front()->opcode;
  const bool pull_bogus = !pulls.empty() && pulls.front()->bogus;
  if (answer == iny::d2h_rsp::RspIFwdM) {
    if (snoop_data.size() != 1 || !pull_bogus)
      errors().fail(b.cycle(), "directed", "run %d: RspIFwdM with %zu snoop data messages and pull Bogus %d",
                    index, snoop_data.size(), pull_bogus);
  } else if (answer == iny::d2h_rsp::RspIHitI) {
    if (!snoop_data.empty() || pull_bogus)
      errors().fail(b.cycle(), "directed", "run %d: RspIHitI with snoop data or a Bogus pull", index);
  } else {
    errors().fail(b.cycle(), "directed", "run %d: SnpInv of an evict answered %s", index, rsp_name(answer));
  }
  printf("retire window: snoop run %d, GO_WritePull %lld cycles after the SnpInv, answer %s, pull Bogus %d\n",
         index, pull_after_snoop, rsp_name(answer), pull_bogus);
  return true;
}

}  // namespace

bool body_tracker_retire_window(Bench &b, Rng &rng) {
  int index = 0;
  for (int offset = 0; offset <= 6; ++offset)
    if (!retire_window_run(b, rng, index++, false, offset)) return false;
  for (int offset = -3; offset <= 4; ++offset)
    if (!retire_window_run(b, rng, index++, true, offset)) return false;
  return !b.fatal();
}

// UNISSUED EVICT AND SNOOP
// X is evicted while the host holds D2H Req credits at zero, and SnpInv X arrives near the credit return.
// The snoop must get the dirty data (or RspIHitSE for a clean X), and an evict that still goes out must
// not carry the data a second time.
namespace {

uint64_t g_filler = 0;

// Reads to other sets use up the credits the block holds. Their answers stay held too.
bool drain_req_credits(Bench &b) {
  HostModel &h = b.host;
  h.knobs.hold_req_credits = true;
  b.run(4);
  for (int round = 0; round < 8 && h.d2h_req_credits() > 0; ++round) {
    const int credits = h.d2h_req_credits();
    for (int i = 0; i < credits; ++i) {
      const uint64_t n = g_filler++;
      b.engines[3]->push(read_burst(bank_line(4, static_cast<int>(n % 4), 40 + static_cast<int>(n / 4 % 16),
                                              static_cast<int>(n / 64)),
                                    static_cast<uint8_t>(n % 16)));
    }
    b.run_until([&] { return h.d2h_req_credits() == 0; }, 2000, "the block's D2H Req credits to run out");
  }
  if (h.d2h_req_credits() != 0) {
    errors().fail(b.cycle(), "directed", "block still holds %d D2H Req credits", h.d2h_req_credits());
    return false;
  }
  return !b.fatal();
}

// credit_offset is the credit return in cycles from queueing the snoop, or kAfterAnswer to return the
// credits only once the snoop has been answered.
constexpr int kAfterAnswer = 1000;

bool cancel_run(Bench &b, Rng &rng, int index, bool dirty, int credit_offset, int snoop_after_ar = 40) {
  HostModel &h = b.host;
  const uint64_t x = bank_line(3, index % 4, 8 + index, 0);
  uint8_t written[kLineBytes] = {};
  if (!own_line(b, rng, x, dirty, written)) return false;
  h.knobs.go_m = 1.0;
  const size_t from = h.events.size();
  h.knobs.hold_answers = true;
  if (!fill_ways(b, x) || !drain_req_credits(b)) return false;

  AxiEngine &engine = *b.engines[1];
  const uint64_t ar = engine.stats.ar;
  engine.push(read_burst(set_mate(x, 16), 0));
  if (!b.run_until([&] { return engine.stats.ar > ar; }, 1000, "the AR of the 16th line")) return false;
  b.run(snoop_after_ar);

  auto snoop = [&] {
    if (!h.snoop(x, iny::h2d_req::SnpInv)) errors().fail(b.cycle(), "directed", "host refused the snoop");
  };
  if (credit_offset == kAfterAnswer) {
    snoop();
    if (!b.run_until([&] { return seen(h, from, Link::D2hRsp, x); }, 2000, "the snoop answer")) return false;
    b.run(10);
    h.knobs.hold_req_credits = false;
  } else if (credit_offset < 0) {
    h.knobs.hold_req_credits = false;
    b.run(-credit_offset);
    snoop();
  } else {
    snoop();
    b.run(credit_offset);
    h.knobs.hold_req_credits = false;
  }
  if (!b.run_until([&] { return seen(h, from, Link::D2hRsp, x); }, 2000, "the snoop answer")) return false;
  if (!finish(b, "the end of the evict and snoop run")) return false;

  const auto answers = events_of(h, from, Link::D2hRsp, x);
  const auto snoop_data = events_of(h, from, Link::D2hData, x, 1);
  const auto pulls = events_of(h, from, Link::D2hData, x, 0);
  const auto evicts = events_of(h, from, Link::D2hReq, x, dirty ? iny::d2h_req::DirtyEvict : iny::d2h_req::CleanEvict);
  const uint32_t expect = dirty ? iny::d2h_rsp::RspIFwdM : iny::d2h_rsp::RspIHitSE;
  const uint32_t answer = answers.empty() ? 99 : answers.front()->opcode;
  if (answers.size() != 1 || answer != expect)
    errors().fail(b.cycle(), "directed", "run %d: SnpInv of X answered %s (%zu answers), expected %s", index,
                  rsp_name(answer), answers.size(), rsp_name(expect));
  if (evicts.size() > 1)
    errors().fail(b.cycle(), "directed", "run %d: %zu evicts of X", index, evicts.size());
  int real_copies = 0;
  for (const auto *e : snoop_data) {
    real_copies += !e->bogus;
    if (e->bogus || memcmp(e->data, written, kLineBytes))
      errors().fail(e->cycle, "directed", "run %d: snoop data of X is Bogus or not the written line", index);
  }
  for (const auto *e : pulls) {
    real_copies += !e->bogus;
    if (dirty && !e->bogus)
      errors().fail(e->cycle, "directed", "run %d: DirtyEvict pull data of X after RspIFwdM carries Bogus 0", index);
    if (!dirty && e->bogus)
      errors().fail(e->cycle, "directed", "run %d: CleanEvict pull data of X carries Bogus 1 with no data sent",
                    index);
  }
  if (dirty && real_copies != 1)
    errors().fail(b.cycle(), "directed", "run %d: %d copies of the dirty data of X with Bogus 0, expected 1", index,
                  real_copies);
  if (!dirty && !snoop_data.empty())
    errors().fail(b.cycle(), "directed", "run %d: snoop data for a clean X", index);
  printf("evict and snoop: run %d %s X, SnpInv %d cycles after the AR of the victim's miss, credits %s, "
         "answer %s, evict %s, pull data %zu%s\n",
         index, dirty ? "dirty" : "clean", snoop_after_ar,
         credit_offset == kAfterAnswer ? "after the answer"
                                       : (std::to_string(credit_offset) + " cycles from the snoop").c_str(),
         rsp_name(answer), evicts.empty() ? "cancelled" : "issued", pulls.size(),
         !pulls.empty() && pulls.front()->bogus ? " with Bogus 1" : "");
  return true;
}

}  // namespace

bool body_cancel_unissued_evict(Bench &b, Rng &rng) {
  if (!cancel_run(b, rng, 0, true, kAfterAnswer) || !cancel_run(b, rng, 1, false, kAfterAnswer)) return false;

  // The block may commit an evict to its D2H Req output before it holds a credit, so the snoop is also
  // swept over the cycles right after the miss that picks X as its victim.
  int index = 2;
  for (int after = 0; after <= 16; after += 2) {
    if (!cancel_run(b, rng, index++, true, kAfterAnswer, after)) return false;
    if (!cancel_run(b, rng, index++, false, kAfterAnswer, after)) return false;
  }
  return !b.fatal();
}

bool body_evict_issue_vs_snoop_cycle(Bench &b, Rng &rng) {
  int index = 0;
  for (int offset = -3; offset <= 3; ++offset) {
    if (!cancel_run(b, rng, index++, true, offset)) return false;
    if (!cancel_run(b, rng, index++, false, offset)) return false;
  }
  return !b.fatal();
}

// GO, THEN SNOOP, WITH H2D RSP STALLED
// GO-E for a RdOwn, then SnpInv of its line, with the GO held back three cycles and the snoop behind it
// under the port rule. The snoop must wait for the install and forward the merged line.
bool body_go_snoop_rsp_stalled(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  h.knobs.go_m = 0.0;
  h.knobs.go_delay = 0;
  uint64_t b_errors = 0;
  for (const auto &engine : b.engines) b_errors += engine->stats.b_slverr;
  for (int i = 0; i < 12; ++i) {
    const uint64_t x = bank_line(5, i % 4, 8 + i, 0);
    AxiEngine &engine = *b.engines[i % 4];
    const AxiBurst write = partial_write(rng, x, static_cast<uint8_t>(i));
    uint8_t expect[kLineBytes];
    h.line(x, expect);
    merge(expect, write.beats[0]);

    h.knobs.hold_answers = true;
    h.knobs.data_delay = (i % 4) * 3;
    const size_t from = h.events.size();
    engine.push(write);
    if (!b.run_until([&] { return seen(h, from, Link::D2hReq, x, iny::d2h_req::RdOwn); }, 5000, "the RdOwn of X"))
      return false;
    b.run(5);

    h.hold_h2d_rsp(b.cycle() + 4);
    h.release_answer(x, b.cycle());
    b.step();
    if (!h.snoop(x, iny::h2d_req::SnpInv)) errors().fail(b.cycle(), "directed", "host refused the snoop");
    if (!b.run_until([&] { return seen(h, from, Link::D2hRsp, x) && engine.idle(); }, 5000, "the snoop answer"))
      return false;
    h.knobs.hold_answers = false;
    if (!b.run_until([&] { return all_idle(b); }, 5000, "the end of the run")) return false;

    const auto go = events_of(h, from, Link::H2dRsp, x, iny::h2d_rsp::GO);
    const auto req = events_of(h, from, Link::H2dReq, x);
    const auto answers = events_of(h, from, Link::D2hRsp, x);
    const auto data = events_of(h, from, Link::D2hData, x, 1);
    const uint32_t answer = answers.empty() ? 99 : answers.front()->opcode;
    if (answer != iny::d2h_rsp::RspIFwdM)
      errors().fail(b.cycle(), "directed", "run %d: SnpInv after GO-E of a RdOwn answered %s, expected RspIFwdM", i,
                    rsp_name(answer));
    if (data.size() != 1 || data.front()->bogus || memcmp(data.front()->data, expect, kLineBytes))
      errors().fail(b.cycle(), "directed", "run %d: snoop data is missing, Bogus or not the merged line", i);
    printf("go then snoop: run %d, GO at %llu, snoop at %llu, data %d cycles after the GO was released, answer %s\n",
           i, go.empty() ? 0ull : static_cast<unsigned long long>(go.front()->cycle),
           req.empty() ? 0ull : static_cast<unsigned long long>(req.front()->cycle), h.knobs.data_delay,
           rsp_name(answer));
  }
  uint64_t b_after = 0;
  for (const auto &engine : b.engines) b_after += engine->stats.b_slverr;
  if (b_after != b_errors) errors().fail(b.cycle(), "directed", "ownership writes completed with SLVERR");
  h.knobs.go_delay = h.knobs.data_delay = -1;
  return !b.fatal();
}

// LINK DOWN
// While link_up stays low after the sweep, every AXI access is taken and answered SLVERR with zero read
// data and nothing goes out on D2H. Requests waiting through the sweep are taken as the ports open, and
// traffic runs again once link_up rises.
namespace {

void start_random_traffic(Bench &b, uint64_t group) {
  TrafficKnobs knobs;
  knobs.max_beats = 4;
  for (int p = 0; p < kPorts; ++p) {
    auto traffic = std::make_shared<RandomTraffic>(knobs, [p, group](Rng &rng, bool) {
      return bank_line(group, static_cast<int>(rng.below(4)), static_cast<int>(rng.below(32)), p * 4 + static_cast<int>(rng.below(4)));
    });
    b.engines[p]->refill = [traffic](AxiEngine &e, uint64_t c) { (*traffic)(e, c); };
  }
}

void stop_random_traffic(Bench &b) {
  for (auto &engine : b.engines) engine->refill = nullptr;
}

bool link_outputs_quiet(Bench &b) {
  Viny_dcoh &t = b.dut.top();
  return !t.d2h_req0_valid && !t.d2h_req1_valid && !t.d2h_rsp_valid && !t.d2h_data_valid;
}

}  // namespace

bool body_link_down_slverr(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  start_random_traffic(b, 6);
  b.run(3000);
  stop_random_traffic(b);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the traffic before link-down")) return false;

  bool window = true;
  uint64_t window_r = 0, window_b = 0;
  for (auto &engine : b.engines) {
    engine->stats.first_ar_cycle = engine->stats.first_aw_cycle = 0;
    const int port = engine->port();
    engine->on_r = [&, port](const AxiR &r) {
      if (!window) return;
      ++window_r;
      bool zero = true;
      for (int i = 0; i < kLineBytes; ++i) zero = zero && !r.data[i];
      if (r.resp != iny::axi_resp::SLVERR || !zero)
        errors().fail(r.cycle, "directed", "port %d R resp %u with %s data while the link is down", port, r.resp,
                      zero ? "zero" : "nonzero");
    };
    engine->on_b = [&, port](const AxiB &beat) {
      if (!window) return;
      ++window_b;
      if (beat.resp != iny::axi_resp::SLVERR)
        errors().fail(beat.cycle, "directed", "port %d B resp %u while the link is down", port, beat.resp);
    };
  }

  bool ok = true;
  auto perf = [&](uint32_t counts[3]) {
    counts[0] = b.read_csr(INY_REG_PERF_LOOKUPS, &ok);
    counts[1] = b.read_csr(INY_REG_PERF_HITS, &ok);
    counts[2] = b.read_csr(INY_REG_PERF_MISSES, &ok);
  };
  uint32_t perf_before[3], perf_after[3];
  perf(perf_before);

  // through the sweep
  b.set_link(false);
  uint64_t last_recovery = 0, opened = 0;
  bool pushed = false;
  const uint64_t down = b.cycle();
  while (b.cycle() < down + 5000) {
    const uint32_t status = b.read_csr(INY_REG_STATUS, &ok);
    if (!ok) return false;
    if (status & INY_STATUS_LINK_ACTIVE_MASK && last_recovery)
      errors().fail(b.cycle(), "directed", "STATUS.LINK_ACTIVE reads 1 during recovery");
    // the read data was sampled on the edge before the current cycle
    if (status & INY_STATUS_RECOVERY_MASK) {
      last_recovery = b.cycle() - 1;
      b.note_recovery();
      if (!pushed) {
        // requests that wait at the closed ports
        for (int p = 0; p < kPorts; ++p) {
          b.engines[p]->push(read_burst(bank_line(6, p, 60, 0), 1));
          b.engines[p]->push(line_burst(rng, true, bank_line(6, p, 61, 0), 1, 1, static_cast<uint8_t>(p)));
        }
        pushed = true;
      }
    } else if (last_recovery) {
      opened = b.cycle() - 1;
      break;
    }
  }
  if (!last_recovery || !opened) {
    errors().fail(b.cycle(), "directed", "STATUS.RECOVERY %s", last_recovery ? "never cleared" : "never read 1");
    return false;
  }
  for (const auto &engine : b.engines) {
    const EngineStats &s = engine->stats;
    printf("link down: port %d first AR %llu, first AW %llu, STATUS.RECOVERY last read 1 at %llu and 0 at %llu\n",
           engine->port(), static_cast<unsigned long long>(s.first_ar_cycle),
           static_cast<unsigned long long>(s.first_aw_cycle), static_cast<unsigned long long>(last_recovery),
           static_cast<unsigned long long>(opened));
    for (const uint64_t first : {s.first_ar_cycle, s.first_aw_cycle})
      if (!first || first <= last_recovery || first > opened + 16)
        errors().fail(b.cycle(), "directed", "port %d did not take its waiting request as the ports opened",
                      engine->port());
  }

  // after the sweep with link_up low
  start_random_traffic(b, 7);
  for (int i = 0; i < 3000 && !b.fatal(); ++i) {
    b.step();
    if (!link_outputs_quiet(b)) {
      errors().fail(b.cycle(), "directed", "a D2H valid is high while the link is down");
      break;
    }
  }
  const uint32_t status = b.read_csr(INY_REG_STATUS, &ok);
  if (!ok) return false;
  if (status != 0)
    errors().fail(b.cycle(), "directed", "STATUS reads 0x%x after the sweep with link_up low, expected 0", status);
  stop_random_traffic(b);
  if (!b.run_until([&] { return engines_idle(b); }, 20000, "the accesses while the link is down")) return false;
  if (!window_r || !window_b)
    errors().fail(b.cycle(), "directed", "%llu R and %llu B while the link was down, expected both",
                  static_cast<unsigned long long>(window_r), static_cast<unsigned long long>(window_b));
  printf("link down: %llu R and %llu B answered while link_up was low\n", static_cast<unsigned long long>(window_r),
         static_cast<unsigned long long>(window_b));
  perf(perf_after);
  const uint32_t lookups = perf_after[0] - perf_before[0];
  const uint32_t hits = perf_after[1] - perf_before[1];
  const uint32_t misses = perf_after[2] - perf_before[2];
  printf("link down: PERF_LOOKUPS +%u, PERF_HITS +%u, PERF_MISSES +%u over the link-down window\n", lookups, hits,
         misses);
  if (hits + misses != lookups)
    errors().fail(b.cycle(), "directed", "PERF_HITS +%u plus PERF_MISSES +%u is not PERF_LOOKUPS +%u while the "
                  "link was down", hits, misses, lookups);

  // link up again
  window = false;
  uint64_t okay_before = 0;
  for (const auto &engine : b.engines) okay_before += engine->stats.r - engine->stats.r_slverr;
  b.set_link(true);
  if (!b.run_until([&] { return h.link_active(); }, 20000, "the block's H2D credits")) return false;
  const uint32_t active = b.read_csr(INY_REG_STATUS, &ok);
  if (ok && !(active & INY_STATUS_LINK_ACTIVE_MASK))
    errors().fail(b.cycle(), "directed", "STATUS reads 0x%x after the link came up", active);
  start_random_traffic(b, 8);
  b.run(4000);
  stop_random_traffic(b);
  uint64_t okay_after = 0;
  for (auto &engine : b.engines) {
    okay_after += engine->stats.r - engine->stats.r_slverr;
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
  if (okay_after == okay_before) errors().fail(b.cycle(), "directed", "no read returned OKAY after link-up");
  return ok && !b.fatal();
}

// SNOOP LATENCY UNDER READ-MODIFY-WRITE
// Partial ownership writes hit M lines, one bank per port so every bank takes one a cycle, while snoops go
// to other cached lines. The latency of snoops with no fill pending is reported against its 16-cycle
// target as a measured figure.
bool body_rmw_snoop_latency(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  std::vector<uint64_t> snooped;
  for (int k = 0; k < 256; ++k) snooped.push_back(bank_line(8, k % 4, (k / 4) % 16, k / 64));

  // warm-up: each port owns 64 lines of its bank, and the snoop targets are read in
  for (int p = 0; p < kPorts; ++p)
    for (int k = 0; k < 64; ++k)
      b.engines[p]->push(line_burst(rng, true, bank_line(7, p, k % 16, k / 16), 1, static_cast<uint8_t>(k % 16), 0));
  for (size_t k = 0; k < snooped.size(); ++k)
    b.engines[k % 4]->push(read_burst(snooped[k], static_cast<uint8_t>(k % 16)));
  if (!b.run_until([&] { return all_idle(b); }, 60000, "the warm-up")) return false;

  uint64_t aw_before = 0;
  for (int p = 0; p < kPorts; ++p) {
    aw_before += b.engines[p]->stats.aw;
    b.engines[p]->refill = [p](AxiEngine &e, uint64_t) {
      if (e.writes_queued() >= 4) return;
      Rng &r = e.rng();
      e.push(partial_write(r, bank_line(7, p, static_cast<int>(r.below(16)), static_cast<int>(r.below(4))),
                           static_cast<uint8_t>(r.below(kAxiIds))));
    };
  }
  const uint64_t window = 6000;
  for (uint64_t i = 0; i < window && !b.fatal(); ++i) {
    if (rng.chance(0.05))
      h.snoop(snooped[rng.below(snooped.size())], rng.chance(0.5) ? iny::h2d_req::SnpData : iny::h2d_req::SnpCur);
    b.step();
  }
  uint64_t aw_after = 0;
  for (auto &engine : b.engines) {
    aw_after += engine->stats.aw;
    engine->refill = nullptr;
  }
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the writes and snoops")) return false;
  printf("rmw: %.2f partial ownership writes per cycle over %llu cycles, %zu snoops with no fill pending\n",
         static_cast<double>(aw_after - aw_before) / window, static_cast<unsigned long long>(window),
         h.stats.snoop_lat_clear.size());
  if (h.stats.snoop_lat_clear.size() < 100)
    errors().fail(b.cycle(), "directed", "only %zu snoops measured with no fill pending",
                  h.stats.snoop_lat_clear.size());
  return !b.fatal();
}

// FIRST ACCESS AFTER EACH RESET
// Requests wait at every port from the first cycle of a recovery. Each port must take them in the cycle
// its sweep ends, fail them while the link is down and serve the reads sent at and after activation. The
// only D2H credits the block gets are one pulse per channel in the first cycle of each recovery, so a pulse
// it does not count stalls every later request.
namespace {

struct Probe {
  uint64_t since = 0;
  uint64_t ar[kPorts] = {};
  uint64_t aw[kPorts] = {};
  int r = 0, b = 0, r_bad = 0, b_bad = 0;
  bool must_fail = false;
};

void watch_ports(Bench &b, Probe &probe) {
  for (auto &engine : b.engines) {
    const int port = engine->port();
    engine->on_ar = [&probe, port](const AxiBurst &, uint64_t c) {
      if (c >= probe.since && !probe.ar[port]) probe.ar[port] = c;
    };
    engine->on_aw = [&probe, port](const AxiBurst &, uint64_t c) {
      if (c >= probe.since && !probe.aw[port]) probe.aw[port] = c;
    };
    engine->on_r = [&probe](const AxiR &r) {
      if (!probe.must_fail) return;
      ++probe.r;
      bool zero = true;
      for (int i = 0; i < kLineBytes; ++i) zero = zero && !r.data[i];
      if (r.resp != iny::axi_resp::SLVERR || !zero) ++probe.r_bad;
    };
    engine->on_b = [&probe](const AxiB &beat) {
      if (!probe.must_fail) return;
      ++probe.b;
      if (beat.resp != iny::axi_resp::SLVERR) ++probe.b_bad;
    };
  }
}

void push_probes(Bench &b, Rng &rng, uint64_t group, int set) {
  for (int p = 0; p < kPorts; ++p) {
    b.engines[p]->push(read_burst(bank_line(group, p, set, 0), 3));
    b.engines[p]->push(line_burst(rng, true, bank_line(group, p, set + 1, 0), 1, 4, static_cast<uint8_t>(p % 3)));
  }
}

// One credit on each D2H channel in the cycle now being driven.
void pulse_d2h_credits(Bench &b) {
  Viny_dcoh &t = b.dut.top();
  t.d2h_req_credit_return = 1;
  t.d2h_rsp_credit_return = 1;
  t.d2h_data_credit_return = 1;
}

// Steps with the D2H readies held high until activation, which the block must not use.
bool step_to(Bench &b, const std::function<bool()> &done, uint64_t limit, const char *what) {
  Viny_dcoh &t = b.dut.top();
  const uint64_t start = b.cycle();
  while (!done()) {
    if (b.fatal()) return false;
    if (b.cycle() - start > limit) {
      errors().fail(b.cycle(), "directed", "timed out after %llu cycles waiting for %s",
                    static_cast<unsigned long long>(limit), what);
      return false;
    }
    b.step();
    if (!b.expect_active()) t.d2h_req_ready = t.d2h_rsp_ready = t.d2h_data_ready = 1;
  }
  return true;
}

void check_taken_at_open(Bench &b, const Probe &probe, const char *when) {
  const uint64_t open = b.ports_open_at();
  for (int p = 0; p < kPorts; ++p) {
    printf("first access %s: port %d AR taken %llu, AW taken %llu, ports opened %llu\n", when, p,
           static_cast<unsigned long long>(probe.ar[p]), static_cast<unsigned long long>(probe.aw[p]),
           static_cast<unsigned long long>(open));
    if (probe.ar[p] != open || probe.aw[p] != open)
      errors().fail(b.cycle(), "directed", "%s: port %d took its waiting AR at %llu and AW at %llu, the ports opened at %llu",
                    when, p, static_cast<unsigned long long>(probe.ar[p]), static_cast<unsigned long long>(probe.aw[p]),
                    static_cast<unsigned long long>(open));
  }
}

// Reads presented in cycle A + 2 must be served, and a snoop sent with the first H2D Req credit, which comes in
// A + 2, must be taken in A + 3 and answered. Called with cycle A + 1 driven.
bool serve_after_activation(Bench &b, uint64_t group, const char *when) {
  HostModel &h = b.host;
  const uint64_t active = b.active_at();
  if (!active || b.cycle() != active + 1) {
    errors().fail(b.cycle(), "directed", "%s: activation at %llu is not the cycle before", when,
                  static_cast<unsigned long long>(active));
    return false;
  }
  uint64_t taken[kPorts] = {};
  for (auto &engine : b.engines) {
    const int port = engine->port();
    engine->on_ar = [&taken, port](const AxiBurst &burst, uint64_t c) {
      if (burst.id == 6) taken[port] = c;
    };
    engine->on_aw = nullptr;
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
  const size_t events_from = h.events.size();
  for (int p = 0; p < kPorts; ++p) b.engines[p]->push(read_burst(bank_line(group, p, 21, 0), 6));
  const uint64_t snooped = bank_line(group, 0, 22, 0);
  h.snoop(snooped, iny::h2d_req::SnpData);

  // The block holds only the D2H credits pulsed in the first recovery cycle. If it did not count them, the
  // run is given one more credit a channel to go on.
  const uint64_t start = b.cycle();
  auto requested = [&] {
    for (int p = 0; p < kPorts; ++p)
      if (!seen(h, events_from, Link::D2hReq, bank_line(group, p, 21, 0))) return false;
    return seen(h, events_from, Link::D2hRsp, snooped);
  };
  while (!requested() && b.cycle() < start + 400 && !b.fatal()) b.step();
  if (!requested()) {
    errors().fail(b.cycle(), "directed",
                  "%s: no D2H Req for the reads or D2H Rsp for the snoop in 400 cycles, so the D2H credits returned "
                  "during recovery were not counted", when);
    pulse_d2h_credits(b);
  }
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the first accesses after activation")) return false;

  for (int p = 0; p < kPorts; ++p) {
    const uint64_t line = bank_line(group, p, 21, 0);
    const bool sent = seen(h, events_from, Link::D2hReq, line);
    printf("first access %s: port %d read taken %llu (activation %llu), D2H Req %s\n", when, p,
           static_cast<unsigned long long>(taken[p]), static_cast<unsigned long long>(active), sent ? "sent" : "missing");
    if (taken[p] != active + 2 || !sent)
      errors().fail(b.cycle(), "directed", "%s: port %d read shown at activation plus 2 was taken at %llu and %s a D2H Req",
                    when, p, static_cast<unsigned long long>(taken[p]), sent ? "sent" : "did not send");
  }
  const auto snoops = events_of(h, events_from, Link::H2dReq, snooped);
  const auto answers = events_of(h, events_from, Link::D2hRsp, snooped);
  printf("first access %s: snoop taken %llu (first legal cycle %llu), answered %s\n", when,
         snoops.empty() ? 0ull : static_cast<unsigned long long>(snoops[0]->cycle),
         static_cast<unsigned long long>(active + 3), answers.empty() ? "no" : "yes");
  if (snoops.empty() || snoops[0]->cycle != active + 3 || answers.empty())
    errors().fail(b.cycle(), "directed", "%s: the snoop sent on the first H2D Req credit was not taken in cycle %llu and answered",
                  when, static_cast<unsigned long long>(active + 3));
  return !b.fatal();
}

}  // namespace

bool body_reset_first_access(Bench &b, Rng &rng) {
  HostModel &h = b.host;
  start_random_traffic(b, 9);
  b.run(2000);
  stop_random_traffic(b);
  if (!b.run_until([&] { return all_idle(b); }, 40000, "the traffic before the reset")) return false;

  // block reset, link_up low from inside the reset, requests waiting from the first cycle rst_n is high
  Probe probe;
  watch_ports(b, probe);
  h.knobs.req_depth = h.knobs.rsp_depth = h.knobs.data_depth = 0;
  b.set_reset(true);
  b.run(3);
  b.set_link(false);
  b.run(3);
  push_probes(b, rng, 11, 0);
  b.set_reset(false);
  probe.since = b.cycle();
  probe.must_fail = true;
  pulse_d2h_credits(b);
  if (!step_to(b, [&] { return b.ports_open_at() != 0; }, 2000, "the ports to open after reset")) return false;
  if (!step_to(b, [&] { return engines_idle(b); }, 2000, "the answers with the link down")) return false;
  check_taken_at_open(b, probe, "after reset");
  if (probe.r != kPorts || probe.b != kPorts || probe.r_bad || probe.b_bad)
    errors().fail(b.cycle(), "directed", "after reset: %d R and %d B with the link down, %d R and %d B not SLVERR with zero data",
                  probe.r, probe.b, probe.r_bad, probe.b_bad);
  probe.must_fail = false;

  // link_up rises after the sweep, reads shown in A = N + 1 take either outcome
  b.run(20);
  b.set_link(true);
  uint64_t at_activation[kPorts] = {};
  for (auto &engine : b.engines) {
    const int port = engine->port();
    engine->on_ar = [&at_activation, port](const AxiBurst &burst, uint64_t c) {
      if (burst.id == 5) at_activation[port] = c;
    };
  }
  for (int p = 0; p < kPorts; ++p) b.engines[p]->push(read_burst(bank_line(11, p, 20, 0), 5));
  b.step();
  b.step();
  for (int p = 0; p < kPorts; ++p)
    if (at_activation[p] != b.active_at())
      errors().fail(b.cycle(), "directed", "after reset: port %d took the read shown in the first active cycle %llu at %llu",
                    p, static_cast<unsigned long long>(b.active_at()), static_cast<unsigned long long>(at_activation[p]));
  if (!serve_after_activation(b, 11, "after reset")) return false;

  // link-down, requests waiting from the first recovery cycle, link_up back during the sweep
  Probe down;
  watch_ports(b, down);
  b.set_link(false);
  push_probes(b, rng, 12, 0);
  b.step();
  down.since = b.cycle();
  down.must_fail = true;
  pulse_d2h_credits(b);
  if (!step_to(b, [&] { return b.cycle() >= down.since + 100; }, 200, "the sweep")) return false;
  if (b.ports_open_at()) {
    errors().fail(b.cycle(), "directed", "link-down: the ports opened before link_up rose, %llu cycles into recovery",
                  static_cast<unsigned long long>(b.cycle() - down.since));
    return false;
  }
  b.set_link(true);
  down.must_fail = false;
  if (!step_to(b, [&] { return b.ports_open_at() != 0; }, 2000, "the ports to open after link-down")) return false;
  check_taken_at_open(b, down, "after link-down");
  if (b.active_at() != b.ports_open_at()) {
    errors().fail(b.cycle(), "directed", "link-down: activation expected at the end of the sweep");
    return false;
  }
  return serve_after_activation(b, 12, "after link-down");
}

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
