#include "iny_dir_rules.h"

#include <algorithm>
#include <cstring>

#include "iny_dir_common.h"

using namespace directed;
namespace d2h_req = iny::d2h_req;
namespace write_class = iny::write_class;

namespace {

constexpr uint64_t kAllLanes = ~0ull;

// LANE MASKS
// Bytes a beat may write, from first to last, both inside the line.
constexpr uint64_t bytes_between(int first, int last) {
  return (last >= 63 ? kAllLanes : (1ull << (last + 1)) - 1) & ~((1ull << first) - 1);
}

const char *class_name(uint32_t cls) {
  static const char *names[] = {"ownership", "weak", "strong", "flush"};
  return cls < 4 ? names[cls] : "unknown";
}

const char *burst_name(uint32_t type) {
  static const char *names[] = {"FIXED", "INCR", "WRAP"};
  return type < 3 ? names[type] : "reserved";
}

std::string byte_diff(const uint8_t *seen, const Bytes &want) {
  std::string text;
  int shown = 0, total = 0;
  for (int i = 0; i < kLineBytes; ++i) {
    if (seen[i] == want[i]) continue;
    ++total;
    if (shown < 4) {
      char item[48];
      snprintf(item, sizeof item, "%sbyte %d expected %02x seen %02x", shown ? ", " : "", i, want[i], seen[i]);
      text += item;
      ++shown;
    }
  }
  if (total > shown) text += " (" + std::to_string(total) + " bytes differ)";
  return text;
}

// One write burst with every strobe set, and the bytes each beat covers under the interface specification.
struct LaneCase {
  const char *name;
  uint32_t offset;  // first byte inside the line
  uint8_t len;
  uint8_t size;
  uint8_t type;
  uint64_t strb[4];
  uint64_t covered[4];
};

const LaneCase kLaneCases[] = {
    {"one byte at 22, all strobes", 22, 0, 0, 1, {kAllLanes}, {1ull << 22}},
    {"FIXED line beats from byte 1", 1, 1, 6, 0, {~1ull, kAllLanes}, {bytes_between(1, 63), bytes_between(1, 63)}},
    {"INCR 8-byte beats from byte 5", 5, 3, 3, 1, {kAllLanes, kAllLanes, kAllLanes, kAllLanes},
     {bytes_between(5, 7), bytes_between(8, 15), bytes_between(16, 23), bytes_between(24, 31)}},
    {"WRAP 16-byte beats from byte 32", 32, 3, 4, 2, {kAllLanes, kAllLanes, kAllLanes, kAllLanes},
     {bytes_between(32, 47), bytes_between(48, 63), bytes_between(0, 15), bytes_between(16, 31)}},
    {"FIXED 4-byte beats from byte 42", 42, 2, 2, 0, {kAllLanes, kAllLanes, 0xffffull << 36},
     {bytes_between(42, 43), bytes_between(42, 43), bytes_between(42, 43)}},
};

// CONTROL SETTINGS
// What a read miss shows at the ports under one CTRL value: its request, whether the line is then cached and
// the evict of a clean victim.
struct Outcome {
  uint32_t request;
  bool cached;
  int evict;  // D2H Req opcode, or -1 for a silent drop
};

Outcome outcome_of(uint32_t ctrl) {
  const bool alloc = ctrl & INY_CTRL_ALLOC_EN_MASK;
  const bool shared = ctrl & INY_CTRL_RD_SHARED_MASK;
  const uint32_t policy = (ctrl & INY_CTRL_CLEAN_VICTIM_MASK) >> INY_CTRL_CLEAN_VICTIM_SHIFT;
  Outcome o;
  o.request = shared || !alloc ? d2h_req::RdShared : d2h_req::RdAny;
  o.cached = alloc;
  o.evict = !alloc || policy == 0 || policy == 3 ? -1
                                                  : (policy == 1 ? static_cast<int>(d2h_req::CleanEvictNoData)
                                                                 : static_cast<int>(d2h_req::CleanEvict));
  return o;
}

const char *request_name(int op) {
  switch (op) {
    case -1:
      return "none";
    case d2h_req::RdShared:
      return "RdShared";
    case d2h_req::RdAny:
      return "RdAny";
    case d2h_req::CleanEvict:
      return "CleanEvict";
    case d2h_req::CleanEvictNoData:
      return "CleanEvictNoData";
    default:
      return "another request";
  }
}

// The register and the scoreboard's copy of its fields change in the cycle the access phase ends.
void note_ctrl(Bench &b, uint32_t ctrl, uint64_t cycle) {
  b.csr.alloc_en = ctrl & INY_CTRL_ALLOC_EN_MASK;
  b.csr.rd_shared = ctrl & INY_CTRL_RD_SHARED_MASK;
  b.csr.clean_policy = static_cast<int>((ctrl & INY_CTRL_CLEAN_VICTIM_MASK) >> INY_CTRL_CLEAN_VICTIM_SHIFT);
  b.scoreboard.set_config(b.csr.sb(), cycle);
  b.scoreboard.set_alloc_enable(b.csr.alloc_en, cycle);
}

bool write_ctrl(Bench &b, uint32_t ctrl) {
  uint64_t done = 0;
  b.apb.write(INY_REG_CTRL, ctrl, [&done](uint32_t, uint64_t c) { done = c; });
  if (!b.run_until([&] { return done != 0; }, 100, "the CTRL write")) return false;
  note_ctrl(b, ctrl, done);
  return true;
}

// Cycles from a push to the AR handshake on an idle port, and from an APB write call to the end of its access
// phase.
struct Leads {
  uint64_t read = 0;
  uint64_t write = 0;
};

bool measure_leads(Bench &b, Frame &f, uint64_t line, Leads &leads) {
  const size_t from = f.probe.ops.size();
  const uint64_t pushed = b.cycle();
  b.engines[0]->push(read_burst(line, 0));
  if (!settle(b, "the lead read")) return false;
  const Op *op = f.probe.find(false, line, from);
  if (!op) {
    FAIL(b, "the lead read was not seen");
    return false;
  }
  leads.read = op->accept - pushed;
  uint64_t done = 0;
  const uint32_t ctrl = csr_read(b, INY_REG_CTRL);
  const uint64_t called = b.cycle();
  b.apb.write(INY_REG_CTRL, ctrl, [&done](uint32_t, uint64_t c) { done = c; });
  if (!b.run_until([&] { return done != 0; }, 100, "the lead CTRL write")) return false;
  leads.write = done - called;
  printf("%s: AR handshake %llu cycles after the push, CTRL write ends %llu cycles after the call\n", g_test,
         ull(leads.read), ull(leads.write));
  return true;
}

// A read of the line on port 0 whose AR handshake lands in cycle T, and a CTRL write whose access phase ends in
// T + offset. The handshake and the write end are taken from the ports, not from the schedule.
struct Shot {
  uint64_t handshake = 0;
  uint64_t write_end = 0;
  int64_t offset() const { return static_cast<int64_t>(write_end) - static_cast<int64_t>(handshake); }
};

bool read_across_write(Bench &b, Frame &f, const Leads &leads, uint64_t line, uint32_t ctrl, int offset,
                       Shot &shot) {
  const size_t from = f.probe.ops.size();
  const uint64_t t = b.cycle() + 16;
  const uint64_t read_at = t - leads.read;
  const uint64_t write_at = t + offset - leads.write;
  uint64_t write_end = 0;
  while (b.cycle() <= std::max(read_at, write_at) && !b.fatal()) {
    if (b.cycle() == read_at) b.engines[0]->push(read_burst(line, 1));
    if (b.cycle() == write_at)
      b.apb.write(INY_REG_CTRL, ctrl, [&b, ctrl, &write_end](uint32_t, uint64_t c) {
        write_end = c;
        note_ctrl(b, ctrl, c);
      });
    b.step();
  }
  if (!b.run_until([&] { return write_end != 0 && all_idle(b); }, 20000, "the read across the CTRL write"))
    return false;
  const Op *op = f.probe.find(false, line, from);
  if (!op || !op->answered || op->resp != iny::axi_resp::OKAY) {
    FAIL(b, "the read of line 0x%llx across the CTRL write was %s", ull(line),
         !op ? "not seen" : (op->answered ? "answered SLVERR" : "never answered"));
    return false;
  }
  shot.handshake = op->accept;
  shot.write_end = write_end;
  return true;
}

// A second read of the line tells whether the first one left it cached.
bool cached_after(Bench &b, uint64_t line, bool *cached) {
  const size_t from = b.host.events.size();
  b.engines[0]->push(read_burst(line, 2));
  if (!settle(b, "the read that looks for the line")) return false;
  *cached = count_events(b.host, from, Link::D2hReq, line) == 0;
  return true;
}

// One read miss per offset, each direction, against the CTRL pair. Offsets below zero put the write ahead of
// the handshake, so only the new setting may show.
struct Sweep {
  const char *name;
  uint32_t first;
  uint32_t second;
};

int single_request(const std::vector<const LinkEvent *> &events) { return events.empty() ? -1 : events[0]->opcode; }

}  // namespace

// WRITE LANE RANGE
// Each shape writes every strobe, inside and outside the bytes its beats cover, over a line of known data in
// every write class that takes strobes. Only the covered bytes may change, the later beat winning on a FIXED
// burst. Ownership lines are read back from the cache, weak and strong lines are read from host memory.
bool body_write_lane_range(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "write_lane_range", kRecordEnd);
  HostModel &h = b.host;
  h.knobs.go_m = 0.0;
  int n = 0;
  for (uint32_t cls : {write_class::Ownership, write_class::Weak, write_class::Strong}) {
    for (const LaneCase &c : kLaneCases) {
      const uint64_t x = bank_line(0x61, n % 4, 8 + n, 0);
      ++n;

      // line of known data
      Bytes before;
      if (cls == write_class::Ownership) {
        AxiBurst own = line_burst(rng, true, x, 1, 0, write_class::Ownership);
        memcpy(before.data(), own.beats[0].data, kLineBytes);
        b.engines[0]->push(own);
        if (!settle(b, "the full ownership write")) return false;
      } else {
        before = host_line(h, x);
      }

      // the burst, with the bytes the specification lets it write
      AxiBurst burst;
      burst.write = true;
      burst.id = 3;
      burst.addr = (x << 6) + c.offset;
      burst.len = c.len;
      burst.size = c.size;
      burst.burst = c.type;
      burst.user = static_cast<uint8_t>(cls);
      burst.beats.resize(c.len + 1u);
      Bytes want = before;
      for (int beat = 0; beat <= c.len; ++beat) {
        WriteBeat &w = burst.beats[beat];
        for (int i = 0; i < kLineBytes; ++i) w.data[i] = static_cast<uint8_t>(rng.next());
        w.strb = c.strb[beat];
        for (int i = 0; i < kLineBytes; ++i)
          if ((c.strb[beat] & c.covered[beat]) >> i & 1) want[i] = w.data[i];
      }
      const size_t ops_from = f.probe.ops.size();
      b.engines[0]->push(burst);
      if (!settle(b, "the write with strobes outside its beats")) return false;
      expect_okay(b, f, ops_from, c.name);

      const uint8_t *seen = nullptr;
      Bytes memory;
      if (cls == write_class::Ownership) {
        const size_t read_from = f.probe.ops.size();
        b.engines[0]->push(read_burst(x, 4));
        if (!settle(b, "the read-back")) return false;
        const Op *read = f.probe.find(false, x, read_from);
        if (!read || !read->answered || read->resp != iny::axi_resp::OKAY) {
          FAIL(b, "%s, %s: the read-back of line 0x%llx failed", c.name, class_name(cls), ull(x));
          continue;
        }
        seen = read->data;
      } else {
        memory = host_line(h, x);
        seen = memory.data();
      }
      if (!same_bytes(seen, want))
        FAIL(b, "%s, %s write to line 0x%llx, awaddr 0x%llx: %s", c.name, class_name(cls), ull(x),
             ull(burst.addr), byte_diff(seen, want).c_str());
    }
  }
  printf("%s: %d writes with strobes outside their beats checked\n", g_test, n);
  return wrap_up(b, f);
}

// STRAY STROBES
// Narrow, unaligned INCR, WRAP and FIXED writes of the ownership, weak and strong classes, with random strobes
// added on lanes outside each beat's byte range, and reads of the same lines. The scoreboard judges every read
// and the host memory at the end from the merged strobes inside the beats.
bool body_write_stray_strobes(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "write_stray_strobes", kRecordEnd);
  b.host.knobs.go_m = 0.3;
  for (auto &engine : b.engines) {
    engine->knobs.max_writes = 6;
    engine->knobs.max_reads = 6;
  }
  TrafficKnobs knobs;
  knobs.cls[0] = knobs.cls[1] = 0.34;
  knobs.cls[2] = 0.32;
  knobs.cls[3] = 0.0;
  knobs.incr = 0.4;
  knobs.wrap = 0.3;
  knobs.full = 0.15;
  knobs.unaligned = 0.7;
  knobs.partial = 0.4;
  knobs.lock = 0.0;

  constexpr int kRounds = 60;
  constexpr int kLinesPerPort = 12;
  int bursts[3][3] = {};  // with stray strobes, per burst type and class
  uint64_t stray_bytes = 0;
  for (int round = 0; round < kRounds; ++round) {
    for (int p = 0; p < kPorts; ++p) {
      for (int k = 0; k < 6; ++k) {
        const uint64_t line = bank_line(0x62 + p, static_cast<int>(rng.below(4)),
                                        static_cast<int>(rng.below(kLinesPerPort)), 0);
        const bool write = k < 4;
        AxiBurst burst = random_burst(rng, knobs, write, line);
        if (write) {
          bool stray = false;
          for (int beat = 0; beat <= burst.len; ++beat) {
            const uint64_t outside = ~axi_beat_lanes(burst, beat);
            if (!outside || !rng.chance(0.8)) continue;
            const uint64_t extra = rng.next() & outside;
            burst.beats[beat].strb |= extra;
            stray_bytes += static_cast<uint64_t>(__builtin_popcountll(extra));
            stray = stray || extra;
          }
          if (stray && burst.burst < 3 && burst.user < 3) ++bursts[burst.burst][burst.user];
        }
        b.engines[p]->push(burst);
      }
    }
    if (!b.run_until([&] { return all_idle(b); }, 60000, "a round of writes with stray strobes")) return false;
  }
  expect_okay(b, f, 0, "writes with stray strobes");

  printf("%s: %llu stray strobe bytes;", g_test, ull(stray_bytes));
  for (int type = 0; type < 3; ++type)
    for (int cls = 0; cls < 3; ++cls) printf(" %s %s %d", burst_name(type), class_name(cls), bursts[type][cls]);
  printf("\n");
  for (int type = 0; type < 3; ++type)
    for (int cls = 0; cls < 3; ++cls)
      if (!bursts[type][cls]) FAIL(b, "no %s %s write carried stray strobes", burst_name(type), class_name(cls));
  return wrap_up(b, f);
}

// LINK_UP PULSE DURING THE SWEEP
// link_up rises 5 to 30 cycles into recovery, after a reset and after a link-down, stays high for 1 to 15
// cycles and falls before the sweep ends. The fall takes the edge back, so when the ports open the H2D readies,
// the H2D credit returns and STATUS.LINK_ACTIVE stay low. The next rise activates the link in the cycle after
// it, and the bench checks the readies and initial credits from there. STATUS is read back to back from the
// fall on. Odd seeds sweep the pulses after reset and even seeds those after link-down, so the two list
// entries cover both.
bool body_link_pulse_sweep(Bench &b, Rng &) {
  g_test = "link_pulse_sweep";
  HostModel &h = b.host;
  constexpr int kQuiet = 48;    // cycles watched after the ports open
  constexpr int kSettle = 100;  // the initial H2D credits are all back before the next round
  int rounds = 0;
  Span sweep;
  const int after_down = b.options.seed % 2 ? 0 : 1;
  const char *when = after_down ? "after link-down" : "after reset";
  for (int start = 5; start <= 30; ++start) {
    for (int length = 1; length <= 15; ++length) {
      if (!settle(b, "the block to go idle before the pulse")) return false;
      uint64_t r = 0;
      if (after_down) {
        b.set_link(false);
        b.step();
        r = b.recovery_start();
      } else {
        b.set_reset(true);
        b.set_link(false);
        b.run(3);
        b.set_reset(false);
        r = b.cycle();
      }
      run_to(b, r + start);
      b.set_link(true);
      b.run(length);
      b.set_link(false);
      const uint64_t fall = b.cycle();
      if (b.ports_open_at()) {
        FAIL(b, "%s: the ports opened in cycle %llu, before the pulse ended in %llu", when,
             ull(b.ports_open_at()), ull(fall));
        return false;
      }

      // the end of the sweep, then the link stays inactive
      uint64_t e = 0;
      bool wrong = false;
      const uint64_t limit = b.cycle() + 8000;
      uint32_t status_seen = 0;
      uint64_t status_at = 0;
      bool reading = false;
      while ((!e || b.cycle() < e + kQuiet) && !b.fatal()) {
        if (!reading && b.apb.idle()) {
          reading = true;
          b.apb.read(INY_REG_STATUS, [&](uint32_t data, uint64_t c) {
            reading = false;
            if (e && c > e && (data & INY_STATUS_LINK_ACTIVE_MASK) && !status_at) {
              status_seen = data;
              status_at = c;
            }
          });
        }
        if (b.cycle() > limit) {
          FAIL(b, "%s: the ports did not open within 8000 cycles of the pulse", when);
          return false;
        }
        b.dut.eval_low();
        const Viny_dcoh &t = b.dut.top();
        if (!e)
          for (const AxiPins &a : b.dut.axi)
            if (*a.arready || *a.awready || *a.wready) e = b.cycle();
        if (e && !wrong &&
            (t.h2d_req_ready || t.h2d_rsp_ready || t.h2d_data_ready || t.h2d_req_credit_return ||
             t.h2d_rsp_credit_return || t.h2d_data_credit_return)) {
          wrong = true;
          FAIL(b, "%s: link_up high in cycles R%+lld to R%+lld and low since, ports open in E = R%+lld: in E%+lld "
               "H2D readies %d %d %d and credit returns %u %u %u, expected all low until the next rise",
               when, sll(start), sll(start + length - 1), sll(static_cast<int64_t>(e - r)),
               sll(static_cast<int64_t>(b.cycle() - e)), t.h2d_req_ready, t.h2d_rsp_ready, t.h2d_data_ready,
               t.h2d_req_credit_return, t.h2d_rsp_credit_return, t.h2d_data_credit_return);
        }
        b.step();
      }
      if (!b.run_until([&] { return b.apb.idle(); }, 100, "the STATUS read")) return false;
      if (status_at) {
        wrong = true;
        FAIL(b, "%s: pulse R%+d for %d cycles: STATUS reads 0x%x in cycle E%+lld with link_up low, expected "
             "LINK_ACTIVE 0", when, start, length, status_seen, sll(static_cast<int64_t>(status_at - e)));
      }
      sweep.add(static_cast<int64_t>(e - r));
      const uint32_t status = csr_read(b, INY_REG_STATUS);
      if (status & (INY_STATUS_LINK_ACTIVE_MASK | INY_STATUS_RECOVERY_MASK)) {
        wrong = true;
        FAIL(b, "%s: pulse R%+d for %d cycles: STATUS reads 0x%x after the sweep with link_up low, expected "
             "LINK_ACTIVE 0 and RECOVERY 0", when, start, length, status);
      }
      if (wrong) return false;

      // the next rise
      b.run(static_cast<uint64_t>(start % 7));
      b.set_link(true);
      const uint64_t n = b.cycle();
      if (!b.run_until([&] { return h.link_active(); }, 4000, "activation at the next rise of link_up"))
        return false;
      if (b.active_at() != n + 1)
        FAIL(b, "%s: link_up rose in cycle %llu after the sweep, activation expected in %llu, the bench saw %llu",
             when, ull(n), ull(n + 1), ull(b.active_at()));
      if (!(csr_read(b, INY_REG_STATUS) & INY_STATUS_LINK_ACTIVE_MASK))
        FAIL(b, "%s: STATUS.LINK_ACTIVE reads 0 after activation", when);
      if (b.failed()) return false;
      b.run(kSettle);
      ++rounds;
    }
  }
  printf("%s: %d pulses, ports opened %lld to %lld cycles into recovery\n", g_test, rounds, sll(sweep.low),
         sll(sweep.high));
  return !b.fatal();
}

namespace {

// The read sweep and the victim sweep share the schedule and the verdict.
bool ctrl_sweep(Bench &b, Frame &f, const Leads &leads, const std::vector<Sweep> &pairs,
                const std::function<uint64_t(int)> &line_of, bool victims, uint64_t victim_set) {
  HostModel &h = b.host;
  constexpr int kEarliest = -6, kLatest = 29;
  int serial = 0, rounds = 0;
  for (const Sweep &pair : pairs) {
    for (int direction = 0; direction < 2; ++direction) {
      const uint32_t old_ctrl = direction ? pair.second : pair.first;
      const uint32_t new_ctrl = direction ? pair.first : pair.second;
      const Outcome before = outcome_of(old_ctrl), after = outcome_of(new_ctrl);
      std::set<int64_t> reached;
      int took_old = 0, took_new = 0, evicted = 0;
      for (int offset = kEarliest; offset <= kLatest; ++offset) {
        if (!write_ctrl(b, old_ctrl)) return false;
        b.run(8);
        const uint64_t line = line_of(serial++);
        const size_t events_from = h.events.size();
        Shot shot;
        if (!read_across_write(b, f, leads, line, new_ctrl, offset, shot)) return false;
        reached.insert(shot.offset());

        const auto requests = events_of(h, events_from, Link::D2hReq, line);
        int evict = -1, evicts = 0;
        if (victims) {
          for (size_t i = events_from; i < h.events.size(); ++i) {
            const LinkEvent &e = h.events[i];
            if (e.channel != Link::D2hReq || e.line == line) continue;
            if ((e.line >> 32) != (victim_set >> 32) || (e.line - victim_set) % kTagStride) continue;
            if (e.opcode == d2h_req::CleanEvict || e.opcode == d2h_req::CleanEvictNoData) {
              evict = static_cast<int>(e.opcode);
              ++evicts;
            }
          }
        }
        bool cached = false;
        if (!cached_after(b, line, &cached)) return false;

        const int request = single_request(requests);
        auto matches = [&](const Outcome &o) {
          return requests.size() == 1 && static_cast<uint32_t>(request) == o.request && cached == o.cached &&
                 (!victims || (evicts <= 1 && evict == o.evict));
        };
        const bool old_ok = matches(before), new_ok = matches(after);
        took_old += old_ok && !new_ok;
        took_new += new_ok && !old_ok;
        evicted += evict >= 0;
        const bool ok = shot.offset() < 0 ? new_ok : (old_ok || new_ok);
        if (!ok)
          FAIL(b, "%s 0x%x to 0x%x, CTRL write ends T%+lld (AR handshake T = %llu): line 0x%llx sent %s%s%s, %s "
               "afterwards; old setting gives %s%s%s, %s, new setting gives %s%s%s, %s%s",
               pair.name, old_ctrl, new_ctrl, sll(shot.offset()), ull(shot.handshake), ull(line),
               requests.size() > 1 ? "several requests, first " : "", request_name(request),
               victims ? (std::string(" with victim evict ") + request_name(evict)).c_str() : "",
               cached ? "cached" : "not cached", request_name(static_cast<int>(before.request)),
               victims ? " with victim evict " : "", victims ? request_name(before.evict) : "",
               before.cached ? "cached" : "not cached", request_name(static_cast<int>(after.request)),
               victims ? " with victim evict " : "", victims ? request_name(after.evict) : "",
               after.cached ? "cached" : "not cached", shot.offset() < 0 ? " (only the new one may show)" : "");
        ++rounds;
      }
      printf("%s: %s 0x%x to 0x%x, CTRL write ends at offsets %s from the AR handshake; %d misses showed only "
             "the old setting, %d only the new one",
             g_test, pair.name, old_ctrl, new_ctrl, offsets(reached).c_str(), took_old, took_new);
      if (victims) printf(", %d evicted a clean victim", evicted);
      printf("\n");
      if (victims && !evicted) FAIL(b, "%s 0x%x to 0x%x: no miss evicted a clean victim", pair.name, old_ctrl, new_ctrl);
      for (int offset = kEarliest; offset <= kLatest; ++offset)
        if (!reached.count(offset))
          FAIL(b, "%s 0x%x to 0x%x: offset %+d was not reached", pair.name, old_ctrl, new_ctrl, offset);
    }
  }
  printf("%s: %d read misses across a CTRL write\n", g_test, rounds);
  return !b.fatal();
}

}  // namespace

// CTRL WRITE ACROSS A READ MISS
// CTRL moves between 0x3 and 0x0 with the access phase of the write ending 6 cycles before to 29 cycles after
// the AR handshake of a read miss. The request, and whether a second read finds the line cached, must both come
// from the old setting or both from the new one.
bool body_ctrl_read_sweep(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "ctrl_read_sweep", kRecordEnd);
  b.host.knobs.go_i = 0.0;
  Leads leads;
  if (!measure_leads(b, f, fresh(0x64, 400), leads)) return false;
  const std::vector<Sweep> pairs = {{"ALLOC_EN and RD_SHARED", 0x3, 0x0}};
  if (!ctrl_sweep(b, f, leads, pairs, [](int n) { return fresh(0x64, n); }, false, 0)) return false;
  if (!write_ctrl(b, INY_CTRL_RESET)) return false;
  return wrap_up(b, f);
}

// CTRL WRITE ACROSS A MISS WITH A CLEAN VICTIM
// One set holds 16 clean lines, so every miss into it that allocates takes a clean victim. CTRL moves between
// values that differ in RD_SHARED and CLEAN_VICTIM, or in ALLOC_EN and CLEAN_VICTIM, and the read request, the
// victim's evict and the install must all follow one of them.
bool body_ctrl_victim_sweep(Bench &b, Rng &) {
  Frame f;
  begin(b, f, "ctrl_victim_sweep", kRecordEnd);
  HostModel &h = b.host;
  h.knobs.go_i = 0.0;
  h.knobs.go_m = 0.0;
  h.knobs.clean_drop = 0.0;
  const uint64_t base = bank_line(0x65, 2, 9, 0);
  if (!write_ctrl(b, INY_CTRL_ALLOC_EN_MASK)) return false;
  for (int tag = 0; tag < 16; ++tag) b.engines[tag % kPorts]->push(read_burst(set_mate(base, tag), 6));
  if (!settle(b, "the clean lines of the set")) return false;

  Leads leads;
  if (!measure_leads(b, f, fresh(0x66, 0), leads)) return false;
  const std::vector<Sweep> pairs = {{"RD_SHARED and CLEAN_VICTIM", 0x3, 0x9},
                                    {"RD_SHARED and CLEAN_VICTIM", 0x7, 0x1},
                                    {"ALLOC_EN and CLEAN_VICTIM", 0x5, 0x0}};
  if (!ctrl_sweep(b, f, leads, pairs, [base](int n) { return set_mate(base, 16 + n); }, true, base)) return false;
  if (!write_ctrl(b, INY_CTRL_RESET)) return false;
  return wrap_up(b, f);
}
