#include "iny_dir_events.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

// Reads in this file are placed by cycle. A read queued while the APB is idle has its setup phase in the next
// cycle and its access phase in the one after, and reads queued from a completion run back to back, one access
// phase every two cycles.
namespace {

constexpr uint64_t kGroupEvents = 0x230;
constexpr int kDirtyLines = 6;

struct Sample {
  uint64_t access = 0;
  uint32_t addr = 0;
  uint32_t value = 0;
};

void read_next(Bench &b, uint32_t addr, Sample *out) {
  out->addr = addr;
  b.apb.read(addr, [out](uint32_t data, uint64_t c) {
    out->value = data;
    out->access = c;
  });
}

bool wait_sample(Bench &b, const Sample &s, const char *what) {
  return b.run_until([&] { return s.access != 0; }, 100, what);
}

// Back-to-back reads of one or more registers in turn until stop is set.
struct Poll {
  std::vector<uint32_t> addrs;
  std::vector<Sample> samples;
  bool stop = false;
};

void poll_next(Bench &b, const std::shared_ptr<Poll> &poll) {
  const uint32_t addr = poll->addrs[poll->samples.size() % poll->addrs.size()];
  b.apb.read(addr, [&b, poll, addr](uint32_t data, uint64_t c) {
    Sample s;
    s.access = c;
    s.addr = addr;
    s.value = data;
    poll->samples.push_back(s);
    if (!poll->stop) poll_next(b, poll);
  });
}

bool stop_poll(Bench &b, const std::shared_ptr<Poll> &poll) {
  poll->stop = true;
  return b.run_until([&] { return b.apb.idle(); }, 100, "the last polled read");
}

// irq in the current cycle. The inputs of this cycle are already driven, so settling with clk low gives the
// value the next step observes.
bool irq_now(Bench &b) {
  b.dut.eval_low();
  return b.dut.top().irq;
}

std::vector<uint64_t> dirty_lines() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < kDirtyLines; ++i) lines.push_back(bank_line(kGroupEvents, i % 4, 40 + i, 0));
  return lines;
}

bool make_lines_m(Bench &b, Rng &rng, const std::vector<uint64_t> &lines) {
  for (size_t i = 0; i < lines.size(); ++i)
    push_op(b, static_cast<int>(i % kPorts), line_burst(rng, true, lines[i], 1, static_cast<uint8_t>(i), 0));
  return settle(b, "the ownership writes");
}

const char *status_text(uint32_t v) {
  static char text[64];
  snprintf(text, sizeof(text), "RECOVERY %u LINK_ACTIVE %u LINK_UP %u", v & INY_STATUS_RECOVERY_MASK ? 1 : 0,
           v & INY_STATUS_LINK_ACTIVE_MASK ? 1 : 0, v & INY_STATUS_LINK_UP_MASK ? 1 : 0);
  return text;
}

}  // namespace

// STATUS AROUND A LINK-DOWN AND AN ACTIVATION
// STATUS is read with its access phase in cycle N or N + 1, where N is the first cycle link_up shows its new
// value. After the fall of an active link, recovery starts in N + 1 and the pin, registered once, reads low from
// N + 1. After a rise that follows the sweep, the link is active in N + 1. A read in N still shows the old state.
bool body_status_edges(Bench &b, Rng &rng) {
  begin(b, "status_edges");
  set_tick(b, 0);
  const uint32_t up_active = INY_STATUS_LINK_ACTIVE_MASK | INY_STATUS_LINK_UP_MASK;
  for (int round = 0; round < 8; ++round) {
    const int fall_offset = round & 1;
    const int rise_offset = round >> 1 & 1;
    b.run(rng.range(3, 40));

    // fall of an active link
    Sample fall;
    read_next(b, INY_REG_STATUS, &fall);
    b.run(static_cast<uint64_t>(2 - fall_offset));
    const uint64_t n_fall = b.cycle();
    b.set_link(false);
    if (!wait_sample(b, fall, "the STATUS read at the fall")) return false;
    if (fall.access != n_fall + fall_offset)
      FAIL(b, "round %d: STATUS read fell in %llu, not N + %d = %llu", round, ull(fall.access), fall_offset,
           ull(n_fall + fall_offset));
    const uint32_t want_fall = fall_offset ? INY_STATUS_RECOVERY_MASK : up_active;
    if ((fall.value & 0x7) != want_fall)
      FAIL(b, "round %d: link_up low from %llu, STATUS read in N + %d gives %s, expected %s", round, ull(n_fall),
           fall_offset, status_text(fall.value), status_text(want_fall));

    // rise after the sweep
    if (!b.wait_recovery_done()) return false;
    b.run(rng.range(1, 20));
    Sample rise;
    read_next(b, INY_REG_STATUS, &rise);
    b.run(static_cast<uint64_t>(2 - rise_offset));
    const uint64_t n_rise = b.cycle();
    b.set_link(true);
    if (!wait_sample(b, rise, "the STATUS read at the rise")) return false;
    if (rise.access != n_rise + rise_offset)
      FAIL(b, "round %d: STATUS read fell in %llu, not N + %d = %llu", round, ull(rise.access), rise_offset,
           ull(n_rise + rise_offset));
    const uint32_t want_rise = rise_offset ? up_active : 0;
    if ((rise.value & 0x7) != want_rise)
      FAIL(b, "round %d: link_up high from %llu after the sweep, STATUS read in N + %d gives %s, expected %s", round,
           ull(n_rise), rise_offset, status_text(rise.value), status_text(want_rise));
    if (!b.run_until([&] { return b.host.link_active(); }, 20000, "the block's H2D credits")) return false;
  }
  return wrap_up(b);
}

// STATUS AND DIRTY_LOST AT THE END OF THE SWEEP
// Six lines are made M, link_up falls in cycle N and rises in N + 6, during the sweep, so the link becomes active
// in the cycle E the AXI ports open. STATUS or ERR_COUNT8 is read back to back from N + 1 or N + 2, the start
// chosen from the E of the round before so that an access phase falls on E. From E on, STATUS must read the
// sweep over and the link active, and ERR_COUNT8 must hold the six lost lines, because the sweep counts every M
// line it finds before it ends.
bool body_sweep_end_counts(Bench &b, Rng &rng) {
  begin(b, "sweep_end_counts");
  set_tick(b, 0);
  const std::vector<uint64_t> lines = dirty_lines();
  const uint32_t regs[2] = {INY_REG_STATUS, INY_REG_ERR_COUNT(INY_ERR_DIRTY_LOST)};
  int64_t offset = -1;  // E - N of the last round
  for (uint32_t reg : regs) {
    bool hit = false;
    for (int attempt = 0; attempt < 4 && !hit; ++attempt) {
      if (!make_lines_m(b, rng, lines)) return false;
      clear_log(b);
      b.run(rng.range(2, 10));

      // first access phase in N + 1 + parity
      const int parity = offset < 0 ? attempt & 1 : static_cast<int>((offset - 1) & 1);
      auto poll = std::make_shared<Poll>();
      poll->addrs = {reg};
      if (parity == 0) {
        poll_next(b, poll);
        b.run(1);
      }
      const uint64_t n = b.cycle();
      b.set_link(false);
      if (parity == 1) poll_next(b, poll);
      run_to(b, n + 6);
      b.set_link(true);
      if (!b.run_until([&] { return b.ports_open_at() != 0 && b.cycle() > b.ports_open_at() + 8; }, 6000,
                       "the end of the sweep"))
        return false;
      if (!stop_poll(b, poll)) return false;
      const uint64_t e = b.ports_open_at();
      offset = static_cast<int64_t>(e - n);

      int failures = 0;
      for (const Sample &s : poll->samples) {
        if (s.access == e) hit = true;
        bool good = true;
        char want[96];
        if (reg == INY_REG_STATUS) {
          uint32_t expect = s.access < e ? INY_STATUS_RECOVERY_MASK : INY_STATUS_LINK_ACTIVE_MASK;
          if (s.access > n + 6) expect |= INY_STATUS_LINK_UP_MASK;
          good = (s.value & 0x7) == expect;
          snprintf(want, sizeof(want), "%s", status_text(expect));
        } else {
          good = s.access < e ? s.value <= kDirtyLines : s.value == kDirtyLines;
          snprintf(want, sizeof(want), s.access < e ? "at most %d" : "%d", kDirtyLines);
        }
        if (!good && failures++ < 4)
          FAIL(b, "0x%03x read with access phase in N + %lld (E = N + %lld) gives 0x%x, expected %s", reg,
               sll(static_cast<int64_t>(s.access - n)), sll(offset), s.value, want);
      }
      printf("%s: 0x%03x, link_up low in %llu, E = N + %lld, %zu reads from N + %d, %s\n", g_test, reg, ull(n),
             sll(offset), poll->samples.size(), 1 + parity, hit ? "one on E" : "none on E");
      if (!b.run_until([&] { return b.host.link_active(); }, 20000, "the block's H2D credits")) return false;
    }
    if (!hit) FAIL(b, "no read of 0x%03x fell on the cycle the ports opened", reg);
  }
  return wrap_up(b);
}

// PERF_SNOOPS AND PERF_PULLS AT THE TRANSFER EDGE
// Strong and weak writes and snoops run with d2h_data_ready at random while the two counters are read back to
// back. Both count transfers at the ports, so a read whose setup phase is in cycle S must include every
// transfer up to cycle S and none after it. Reads that follow a transfer in their setup cycle are counted, and
// at least 20 of each are required.
bool body_perf_port_edge(Bench &b, Rng &rng) {
  begin(b, "perf_port_edge");
  set_tick(b, 0);
  HostModel &h = b.host;
  if (!settle(b, "the block to go idle")) return false;
  const uint32_t snoop_base = csr_read(b, INY_REG_PERF_SNOOPS);
  const uint32_t pull_base = csr_read(b, INY_REG_PERF_PULLS);
  const size_t from = h.events.size();

  std::vector<uint64_t> pool;
  for (int i = 0; i < 64; ++i) pool.push_back(fresh(kGroupEvents + 1, i));
  for (auto &engine : b.engines)
    engine->refill = [pool](AxiEngine &e, uint64_t) {
      if (e.writes_queued() >= 4) return;
      Rng &r = e.rng();
      const uint32_t cls = r.chance(0.5) ? iny::write_class::Strong : iny::write_class::Weak;
      e.push(write_of(r, pool[r.below(pool.size())], static_cast<uint8_t>(r.below(kAxiIds)), cls, r.chance(0.3)));
    };
  h.knobs.data_ready = 0.6;

  auto poll = std::make_shared<Poll>();
  poll->addrs = {INY_REG_PERF_SNOOPS, INY_REG_PERF_PULLS};
  poll_next(b, poll);
  for (int i = 0; i < 6000 && !b.fatal(); ++i) {
    if (rng.chance(0.2)) h.snoop(pool[rng.below(pool.size())], pick_snoop_op(rng));
    b.step();
  }
  for (auto &engine : b.engines) engine->refill = nullptr;
  if (!stop_poll(b, poll)) return false;
  h.knobs.data_ready = 1.0;
  if (!settle(b, 20000, "the writes and snoops")) return false;

  std::vector<uint64_t> snoop_edges, pull_edges;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::H2dReq) snoop_edges.push_back(e.cycle);
    if (e.channel == Link::D2hData && e.opcode == 0) pull_edges.push_back(e.cycle);
  }
  auto upto = [](const std::vector<uint64_t> &edges, uint64_t c) {
    return static_cast<uint32_t>(std::upper_bound(edges.begin(), edges.end(), c) - edges.begin());
  };
  int sharp[2] = {0, 0}, failures[2] = {0, 0};
  for (const Sample &s : poll->samples) {
    const int k = s.addr == INY_REG_PERF_PULLS;
    const std::vector<uint64_t> &edges = k ? pull_edges : snoop_edges;
    const uint32_t base = k ? pull_base : snoop_base;
    const uint64_t setup = s.access - 1;
    const uint32_t want = base + upto(edges, setup);
    if (upto(edges, setup) != upto(edges, setup - 1)) ++sharp[k];
    if (s.value != want && failures[k]++ < 4)
      FAIL(b, "%s read with access phase in %llu gives %u, expected %u (transfers up to the setup cycle %llu; %u "
           "up to the cycle before)",
           k ? "PERF_PULLS" : "PERF_SNOOPS", ull(s.access), s.value, want, ull(setup), base + upto(edges, setup - 1));
  }
  printf("%s: %zu reads, %zu snoops and %zu pull data messages transferred, %d and %d reads right after a transfer\n",
         g_test, poll->samples.size(), snoop_edges.size(), pull_edges.size(), sharp[0], sharp[1]);
  if (sharp[0] < 20 || sharp[1] < 20)
    FAIL(b, "only %d PERF_SNOOPS and %d PERF_PULLS reads had a transfer in their setup cycle", sharp[0], sharp[1]);
  if (failures[0] + failures[1] > 8) FAIL(b, "%d reads in all differ", failures[0] + failures[1]);
  return wrap_up(b);
}

// IRQ AS A REGISTERED OR
// irq follows IRQ_STATUS & IRQ_ENABLE one cycle later. A write of IRQ_ENABLE or a W1C of IRQ_STATUS with its
// access phase in cycle W leaves irq at its old level in W + 1 and moves it in W + 2. Then illegal H2D Rsp
// messages set ILLEGAL_MESSAGE while IRQ_STATUS is read back to back: a read in cycle C that shows the bit needs
// irq high in C + 1, and one that does not needs irq low in C and C + 1. Reads in the first cycle the bit is set
// are counted, and at least 5 are required.
namespace {

bool irq_after_write(Bench &b, uint32_t addr, uint32_t data, bool before, bool after, const char *what) {
  uint64_t access = 0;
  b.apb.write(addr, data, [&](uint32_t, uint64_t c) { access = c; });
  if (!b.run_until([&] { return access != 0; }, 100, what)) return false;
  const bool first = irq_now(b);
  b.step();
  const bool second = irq_now(b);
  if (first != before || second != after)
    FAIL(b, "%s with access phase in %llu: irq %d in W + 1 and %d in W + 2, expected %d then %d", what, ull(access),
         first, second, before, after);
  return true;
}

}  // namespace

bool body_irq_edge(Bench &b, Rng &rng) {
  begin(b, "irq_edge");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint32_t bit = 1u << INY_ERR_ILLEGAL_MESSAGE;

  // register writes
  csr_write(b, INY_REG_IRQ_ENABLE, 0);
  for (int round = 0; round < 3; ++round) {
    make_illegal(b);
    if (!(csr_read(b, INY_REG_IRQ_STATUS) & bit)) FAIL(b, "an illegal H2D Rsp did not set IRQ_STATUS");
    if (irq_now(b)) FAIL(b, "irq high with IRQ_ENABLE at 0");
    if (!irq_after_write(b, INY_REG_IRQ_ENABLE, bit, false, true, "IRQ_ENABLE set")) return false;
    b.run(rng.range(0, 6));
    if (!irq_after_write(b, INY_REG_IRQ_ENABLE, 0, true, false, "IRQ_ENABLE cleared")) return false;
    if (!irq_after_write(b, INY_REG_IRQ_ENABLE, bit, false, true, "IRQ_ENABLE set again")) return false;
    b.run(rng.range(0, 6));
    if (!irq_after_write(b, INY_REG_IRQ_STATUS, bit, true, false, "W1C of IRQ_STATUS")) return false;
    csr_write(b, INY_REG_IRQ_ENABLE, 0);
  }

  // events against back-to-back reads
  csr_write(b, INY_REG_IRQ_ENABLE, bit);
  int first_reads = 0, failures = 0;
  for (int round = 0; round < 40 && !b.fatal(); ++round) {
    csr_write(b, INY_REG_IRQ_STATUS, bit);
    b.run(4);
    auto poll = std::make_shared<Poll>();
    poll->addrs = {INY_REG_IRQ_STATUS};
    poll_next(b, poll);
    const uint64_t start = b.cycle();
    const uint64_t send = start + rng.range(0, 8);
    std::map<uint64_t, bool> irq;
    while (b.cycle() < start + 120 && !b.fatal()) {
      if (b.cycle() == send) h.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0);
      irq[b.cycle()] = irq_now(b);
      b.step();
    }
    if (!stop_poll(b, poll)) return false;
    bool rose = false;
    for (const Sample &s : poll->samples) {
      if (!irq.count(s.access) || !irq.count(s.access + 1)) continue;
      const bool set = s.value & bit;
      rose = rose || set;
      if (set && !irq[s.access]) ++first_reads;
      const bool good = set ? irq[s.access + 1] : !irq[s.access] && !irq[s.access + 1];
      if (!good && failures++ < 4)
        FAIL(b, "IRQ_STATUS read in %llu gives bit %d, irq %d in that cycle and %d in the next", ull(s.access), set,
             irq[s.access], irq[s.access + 1]);
    }
    if (!rose) FAIL(b, "round %d: no read showed the ILLEGAL_MESSAGE bit", round);
  }
  printf("%s: %d reads in the first cycle IRQ_STATUS showed the bit\n", g_test, first_reads);
  if (first_reads < 5) FAIL(b, "only %d reads fell in the first cycle of the bit", first_reads);
  return wrap_up(b);
}
