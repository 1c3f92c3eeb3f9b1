#include "iny_dir_maint.h"

#include <cstring>
#include <map>
#include <utility>
#include <vector>

#include "iny_dir_common.h"

using namespace directed;

// WHOLE-CACHE FLUSH UNDER TRAFFIC
// Dirty and clean lines are cached, then the flush runs while two ports keep issuing and the host snoops. Checked:
// no allocating request after the start, every DirtyEvict's data on the link before CacheFlushed, CacheFlushed
// exactly once, AXI held from CacheFlushed until its (delayed) GO-I and running again after it, and every dirty
// line in host memory.
bool body_flush_traffic(Bench &b, Rng &rng) {
  begin(b, "flush_traffic");
  set_tick(b, 0);
  HostModel &h = b.host;
  h.knobs.go_m = 0.3;
  h.knobs.go_s = 0.2;

  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> dirty;
  for (int i = 0; i < 48; ++i) {
    const uint64_t line = bank_line(13, i % 4, 20 + i / 4, 0);
    AxiBurst w = line_burst(rng, true, line, 1, static_cast<uint8_t>(i % 16), 0);
    dirty.push_back({line, std::vector<uint8_t>(w.beats[0].data, w.beats[0].data + kLineBytes)});
    b.engines[i % 2]->push(w);
  }
  for (int i = 0; i < 48; ++i) b.engines[2 + i % 2]->push(read_burst(bank_line(13, i % 4, 40 + i / 4, 1), i % 16));
  if (!settle(b, "the warm-up")) return false;

  // traffic on ports 2 and 3 over their own lines, snoops of recent lines
  for (int p = 2; p < kPorts; ++p) {
    b.engines[p]->refill = [p](AxiEngine &e, uint64_t) {
      if (e.queued() >= 2) return;
      Rng &r = e.rng();
      const uint64_t line = bank_line(14, static_cast<int>(r.below(4)), static_cast<int>(r.below(16)), p);
      const uint8_t id = static_cast<uint8_t>(r.below(kAxiIds));
      e.push(r.chance(0.5) ? read_burst(line, id) : line_burst(r, true, line, 1, id, static_cast<uint8_t>(r.below(3))));
    };
  }
  h.knobs.snoop_rate = 0.02;
  b.run(1500);

  HostFault hold;
  hold.action = FaultAction::Delay;
  hold.message = iny::h2d_rsp::GO;
  hold.cqid = static_cast<int>(iny::kCqidCacheFlushed);
  hold.delay = 400;
  h.add_fault(hold);
  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  bool started = false;
  uint64_t start = 0;
  b.apb.write(INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK, [&](uint32_t, uint64_t c) {
    started = true;
    start = c;
  });
  b.run_until([&] { return started; }, 100, "the flush start");

  // a second start while BUSY is ignored
  b.run(200);
  const uint32_t busy = csr_read(b, INY_REG_FLUSH_STATUS);
  if (busy != INY_FLUSH_STATUS_BUSY_MASK) FAIL(b, "FLUSH_STATUS is 0x%x while the flush runs, expected BUSY only", busy);
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  uint32_t status = 0;
  b.run_until([&] {
    status = csr_read(b, INY_REG_FLUSH_STATUS);
    return (status & INY_FLUSH_STATUS_DONE_MASK) != 0;
  }, 100000, "the flush under traffic");
  if (b.fatal()) return false;
  const uint64_t done = b.cycle();
  for (int p = 2; p < kPorts; ++p) b.engines[p]->refill = nullptr;
  h.knobs.snoop_rate = 0.0;
  if (status != INY_FLUSH_STATUS_DONE_MASK) FAIL(b, "FLUSH_STATUS is 0x%x after the flush, expected DONE only", status);

  // the link record of the flush
  const LinkEvent *flushed = nullptr;
  int flushed_count = 0;
  uint64_t go_i = 0;
  std::map<uint32_t, uint64_t> evicts;  // CQID, request cycle
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == Link::D2hReq && e.opcode == iny::d2h_req::CacheFlushed) {
      ++flushed_count;
      if (!flushed) flushed = &e;
    } else if (e.channel == Link::D2hReq && e.cycle > start + 32 && e.cycle <= done &&
               (e.opcode <= iny::d2h_req::RdOwnNoData || e.opcode >= iny::d2h_req::WrInv)) {
      FAIL(b, "D2H opcode %u for line 0x%llx at %llu while the flush ran", e.opcode,
           static_cast<unsigned long long>(e.line), static_cast<unsigned long long>(e.cycle));
    }
    if (e.channel == Link::H2dRsp && e.id == iny::kCqidCacheFlushed && e.opcode == iny::h2d_rsp::GO) go_i = e.cycle;
  }
  if (flushed_count != 1) FAIL(b, "%d CacheFlushed requests for one flush", flushed_count);
  if (flushed) {
    int dirty_evicts = 0;
    for (size_t i = from; i < h.events.size(); ++i) {
      const LinkEvent &e = h.events[i];
      if (e.cycle >= flushed->cycle) break;
      if (e.channel != Link::D2hReq || e.opcode != iny::d2h_req::DirtyEvict) continue;
      ++dirty_evicts;
      const LinkEvent *data = first_event(h, i, Link::D2hData, e.line, 0);
      if (!data || data->cycle > flushed->cycle)
        FAIL(b, "DirtyEvict of line 0x%llx had not sent its data when CacheFlushed went out",
             static_cast<unsigned long long>(e.line));
    }
    for (size_t i = axi_from; i < g_axi.size(); ++i)
      if (g_axi[i].cycle > flushed->cycle + 32 && go_i && g_axi[i].cycle <= go_i)
        FAIL(b, "AXI answer on port %d at %llu between CacheFlushed and its GO-I", g_axi[i].port,
             static_cast<unsigned long long>(g_axi[i].cycle));
    printf("%s: flush started at %llu, %d DirtyEvicts, CacheFlushed at %llu, GO-I at %llu, DONE read at %llu\n",
           g_test, static_cast<unsigned long long>(start), dirty_evicts, static_cast<unsigned long long>(flushed->cycle),
           static_cast<unsigned long long>(go_i), static_cast<unsigned long long>(done));
  }
  if (!b.run_until([&] { return all_idle(b); }, 20000, "the traffic after the flush")) return false;
  b.run(2000);
  int later = 0;
  for (size_t i = from; i < h.events.size(); ++i)
    later += h.events[i].channel == Link::D2hReq && h.events[i].opcode == iny::d2h_req::CacheFlushed;
  if (later != 1) FAIL(b, "%d CacheFlushed requests after a START written while BUSY", later);
  status = csr_read(b, INY_REG_FLUSH_STATUS);
  if (status != INY_FLUSH_STATUS_DONE_MASK) FAIL(b, "FLUSH_STATUS is 0x%x after the flush, expected DONE only", status);
  bool resumed = false;
  for (size_t i = axi_from; i < g_axi.size(); ++i) resumed = resumed || (go_i && g_axi[i].cycle > go_i);
  if (!resumed) FAIL(b, "no AXI answer after the GO-I of CacheFlushed");

  for (const auto &entry : dirty) {
    uint8_t host_copy[kLineBytes];
    h.line(entry.first, host_copy);
    if (memcmp(host_copy, entry.second.data(), kLineBytes))
      FAIL(b, "dirty line 0x%llx did not reach host memory by the flush", static_cast<unsigned long long>(entry.first));
  }
  return wrap_up(b);
}

// CLFLUSH IN EVERY STATE
// CLFlush of lines held in M, E, S and I, of a line with a fill pending and of a line with a DirtyEvict pending.
// M leaves as DirtyEvict ahead of the CLFlush, clean lines leave silently, and the CLFlush waits for a pending
// tracker before it is sent. Every B is OKAY and a later read misses.
namespace {

bool clflush_one(Bench &b, Rng &rng, const char *state, uint64_t x, bool pending_fill, bool pending_evict) {
  HostModel &h = b.host;
  uint8_t written[kLineBytes] = {};
  const bool dirty = !strcmp(state, "M");
  h.knobs.go_m = 0.0;
  h.knobs.go_s = !strcmp(state, "S") ? 1.0 : 0.0;
  if (dirty) {
    AxiBurst w = line_burst(rng, true, x, 1, 0, 0);
    memcpy(written, w.beats[0].data, kLineBytes);
    push_op(b, 0, w);
  } else if (strcmp(state, "I")) {
    push_op(b, 0, read_burst(x, 0));
  }
  if (!settle(b, "the set-up of the line")) return false;

  const size_t from = h.events.size();
  const size_t axi_from = g_axi.size();
  if (pending_fill || pending_evict) h.knobs.hold_answers = true;
  if (pending_fill) {
    push_op(b, 0, read_burst(x, 0));
    if (!wait_event(b, from, Link::D2hReq, x, -1, 2000, "the read request")) return false;
  }
  if (pending_evict) {
    push_op(b, 0, line_burst(rng, true, x, 1, 0, 3));
    if (!wait_event(b, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict, 2000, "the DirtyEvict")) return false;
  }
  push_op(b, 1, line_burst(rng, true, x, 1, 1, 3));
  b.run(200);
  if ((pending_fill || pending_evict) && first_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush))
    FAIL(b, "%s: CLFlush sent while the line's tracker was waiting for the host", state);
  h.knobs.hold_answers = false;
  h.release_answers(b.cycle());
  if (!wait_axi(b, axi_from, true, 1, 1, 5000, "B of the CLFlush")) return false;
  if (!settle(b, "the CLFlush")) return false;

  const AxiSeen *answer = find_axi(axi_from, true, 1, 1);
  if (answer->resp != iny::axi_resp::OKAY) FAIL(b, "%s: CLFlush answered SLVERR", state);
  const int flushes = count_events(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
  const int evicts = count_events(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
  if (flushes != (pending_evict ? 2 : 1)) FAIL(b, "%s: %d CLFlush requests", state, flushes);
  if (evicts != (dirty ? 1 : 0)) FAIL(b, "%s: %d DirtyEvict requests", state, evicts);
  if (count_events(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvict) ||
      count_events(h, from, Link::D2hReq, x, iny::d2h_req::CleanEvictNoData))
    FAIL(b, "%s: clean evict with the silent clean victim policy", state);
  if (dirty) {
    const LinkEvent *evict = first_event(h, from, Link::D2hReq, x, iny::d2h_req::DirtyEvict);
    const LinkEvent *flush = first_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
    if (evict && flush && flush->cycle < evict->cycle) FAIL(b, "%s: CLFlush ahead of the DirtyEvict", state);
    uint8_t host_copy[kLineBytes];
    h.line(x, host_copy);
    if (memcmp(host_copy, written, kLineBytes)) FAIL(b, "%s: host line is not the written data", state);
  }
  if (pending_fill) {
    const LinkEvent *flush = first_event(h, from, Link::D2hReq, x, iny::d2h_req::CLFlush);
    const LinkEvent *fill = first_event(h, from, Link::H2dData, x);
    if (flush && fill && flush->cycle < fill->cycle) FAIL(b, "%s: CLFlush sent before the fill completed", state);
  }

  // flushed from the cache
  const size_t again = h.events.size();
  push_op(b, 2, read_burst(x, 2));
  if (!settle(b, "the read after the CLFlush")) return false;
  if (!first_event(h, again, Link::D2hReq, x)) FAIL(b, "%s: read after the CLFlush hit", state);
  printf("%s: CLFlush of a line in %s%s%s: %d DirtyEvict, %d CLFlush, B %s\n", g_test, state,
         pending_fill ? " with a fill pending" : "", pending_evict ? " with a DirtyEvict pending" : "", evicts, flushes,
         answer->resp ? "SLVERR" : "OKAY");
  return !b.fatal();
}

}  // namespace

bool body_clflush_states(Bench &b, Rng &rng) {
  begin(b, "clflush_states");
  set_tick(b, 0);
  if (!clflush_one(b, rng, "M", bank_line(15, 0, 21, 0), false, false)) return false;
  if (!clflush_one(b, rng, "E", bank_line(15, 1, 22, 0), false, false)) return false;
  if (!clflush_one(b, rng, "S", bank_line(15, 2, 23, 0), false, false)) return false;
  if (!clflush_one(b, rng, "I", bank_line(15, 3, 24, 0), false, false)) return false;
  if (!clflush_one(b, rng, "I", bank_line(15, 0, 25, 0), true, false)) return false;
  if (!clflush_one(b, rng, "M", bank_line(15, 1, 26, 0), false, true)) return false;
  const LogView v = read_view(b);
  expect_counts(b, v, {}, "at the end");
  return wrap_up(b);
}

namespace {

// REGISTERS

struct Reg {
  uint32_t addr;
  const char *name;
  uint32_t reset;
  uint32_t rw;  // bits written and read back
};

// Reset values read straight after rst_n rises. STATUS reads RECOVERY during the sweep and the registered pin.
const Reg kRegs[] = {
    {INY_REG_CTRL, "CTRL", INY_CTRL_RESET, 0xF},
    {INY_REG_SNOOP_DATA_BOUND, "SNOOP_DATA_BOUND", INY_SNOOP_DATA_BOUND_RESET, INY_SNOOP_DATA_BOUND_MASK},
    {INY_REG_TIMEOUT_TICK, "TIMEOUT_TICK", INY_TIMEOUT_TICK_RESET, INY_TIMEOUT_TICK_MASK},
    {INY_REG_WEAK_WRITE_CAP, "WEAK_WRITE_CAP", INY_WEAK_WRITE_CAP_RESET, INY_WEAK_WRITE_CAP_MASK},
    {INY_REG_ORDERED_ID0, "ORDERED_ID0", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID1, "ORDERED_ID1", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID2, "ORDERED_ID2", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_ORDERED_ID3, "ORDERED_ID3", 0, INY_ORDERED_ID_MASK_MASK},
    {INY_REG_FLUSH_CTRL, "FLUSH_CTRL", 0, 0},
    {INY_REG_FLUSH_STATUS, "FLUSH_STATUS", 0, 0},
    {INY_REG_PERF_CTRL, "PERF_CTRL", 0, 0},
    {INY_REG_ORPHAN_COUNT, "ORPHAN_COUNT", 0, 0},
    {INY_REG_ERR_FIRST_CLASS, "ERR_FIRST_CLASS", 0, 0},
    {INY_REG_ERR_FIRST_ADDR_LO, "ERR_FIRST_ADDR_LO", 0, 0},
    {INY_REG_ERR_FIRST_ADDR_HI, "ERR_FIRST_ADDR_HI", 0, 0},
    {INY_REG_IRQ_STATUS, "IRQ_STATUS", 0, 0},
    {INY_REG_IRQ_ENABLE, "IRQ_ENABLE", 0, INY_IRQ_MASK},
    {INY_REG_ECC_INJECT_CTRL, "ECC_INJECT_CTRL", 0, INY_ECC_INJECT_TWO_BITS_MASK | INY_ECC_INJECT_MATCH_LOC_MASK},
    {INY_REG_ECC_INJECT_BITS, "ECC_INJECT_BITS", 0, INY_ECC_INJECT_BIT_A_MASK | INY_ECC_INJECT_BIT_B_MASK},
    {INY_REG_ECC_INJECT_LOC, "ECC_INJECT_LOC", 0,
     0x3Fu | INY_ECC_INJECT_WAY_MASK | INY_ECC_INJECT_BANK_MASK},
    {INY_REG_PERF_LOOKUPS, "PERF_LOOKUPS", 0, 0},
    {INY_REG_PERF_HITS, "PERF_HITS", 0, 0},
    {INY_REG_PERF_MISSES, "PERF_MISSES", 0, 0},
    {INY_REG_PERF_SNOOPS, "PERF_SNOOPS", 0, 0},
    {INY_REG_PERF_EVICTIONS, "PERF_EVICTIONS", 0, 0},
    {INY_REG_PERF_PULLS, "PERF_PULLS", 0, 0},
};

bool mapped(uint32_t addr) {
  if (addr == INY_REG_STATUS) return true;
  if (addr >= INY_REG_ERR_COUNT(0) && addr <= INY_REG_ERR_COUNT(INY_ERR_CLASSES - 1)) return true;
  for (const Reg &r : kRegs)
    if (r.addr == addr) return true;
  return false;
}

// Every mapped register except the counters that traffic moves.
std::map<uint32_t, uint32_t> dump(Bench &b) {
  std::map<uint32_t, uint32_t> values;
  for (const Reg &r : kRegs) values[r.addr] = csr_read(b, r.addr);
  for (int n = 0; n < INY_ERR_CLASSES; ++n) values[INY_REG_ERR_COUNT(n)] = csr_read(b, INY_REG_ERR_COUNT(n));
  return values;
}

void expect_reg(Bench &b, uint32_t addr, uint32_t want, const char *what) {
  const uint32_t got = csr_read(b, addr);
  if (got != want) FAIL(b, "%s: 0x%03x reads 0x%08x, expected 0x%08x", what, addr, got, want);
}

}  // namespace

bool body_apb_registers(Bench &b, Rng &) {
  begin(b, "apb_registers");
  HostModel &h = b.host;

  // reset values
  b.set_reset(true);
  b.run(6);
  b.set_reset(false);
  for (const Reg &r : kRegs) expect_reg(b, r.addr, r.reset, r.name);
  for (int n = 0; n < INY_ERR_CLASSES; ++n) expect_reg(b, INY_REG_ERR_COUNT(n), 0, "ERR_COUNT reset");
  expect_reg(b, INY_REG_STATUS, INY_STATUS_RECOVERY_MASK | INY_STATUS_LINK_UP_MASK, "STATUS during the sweep");

  // every access takes the two cycles of a zero-wait-state transfer
  {
    uint64_t issued = b.cycle(), done_at = 0;
    b.apb.read(INY_REG_CTRL, [&](uint32_t, uint64_t c) { done_at = c; });
    b.run_until([&] { return done_at != 0; }, 20, "an APB read");
    if (done_at - issued > 2) FAIL(b, "APB read took %llu cycles", static_cast<unsigned long long>(done_at - issued));
  }

  CsrSettings s = b.csr;
  s.timeout_tick = 0;
  if (!b.program(s) || !b.wait_recovery_done() || !b.retrain_link(4)) return false;
  clear_log(b);
  expect_reg(b, INY_REG_STATUS, INY_STATUS_LINK_ACTIVE_MASK | INY_STATUS_LINK_UP_MASK, "STATUS with the link active");

  // RW: all ones, zero and a pattern, reserved bits read 0
  const std::map<uint32_t, uint32_t> programmed = dump(b);
  for (const Reg &r : kRegs) {
    if (!r.rw) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
      uint32_t data = pattern;
      if (r.addr == INY_REG_ECC_INJECT_CTRL) data &= ~INY_ECC_INJECT_ARM_MASK;
      if (r.addr == INY_REG_ECC_INJECT_LOC) data &= ~0xC0u;
      csr_write(b, r.addr, data);
      expect_reg(b, r.addr, data & r.rw, r.name);
    }
    csr_write(b, r.addr, programmed.at(r.addr));
  }
  if (!b.program(s)) return false;

  // strobes on an RW register, and address bits [1:0]
  csr_write(b, INY_REG_TIMEOUT_TICK, 0x00123456);
  csr_write(b, INY_REG_TIMEOUT_TICK, 0xFFFFFFFF, 0x2);
  expect_reg(b, INY_REG_TIMEOUT_TICK, 0x0012FF56, "TIMEOUT_TICK after a write with strobe 0x2");
  csr_write(b, INY_REG_TIMEOUT_TICK, 0xFFFFFFFF, 0x0);
  expect_reg(b, INY_REG_TIMEOUT_TICK, 0x0012FF56, "TIMEOUT_TICK after a write with no strobe");
  csr_write(b, INY_REG_TIMEOUT_TICK, 0);
  csr_write(b, INY_REG_WEAK_WRITE_CAP + 2, 17);
  expect_reg(b, INY_REG_WEAK_WRITE_CAP, 17, "WEAK_WRITE_CAP written at offset +2");
  for (uint32_t low = 1; low < 4; ++low)
    expect_reg(b, INY_REG_WEAK_WRITE_CAP + low, 17, "WEAK_WRITE_CAP read at an unaligned offset");
  csr_write(b, INY_REG_WEAK_WRITE_CAP, static_cast<uint32_t>(s.weak_write_cap));

  // RO registers ignore writes
  make_illegal(b);
  const std::map<uint32_t, uint32_t> before = dump(b);
  for (uint32_t addr : {INY_REG_FLUSH_STATUS, INY_REG_STATUS, INY_REG_ORPHAN_COUNT, INY_REG_ERR_FIRST_ADDR_LO,
                        INY_REG_ERR_FIRST_ADDR_HI, INY_REG_PERF_LOOKUPS, INY_REG_PERF_HITS, INY_REG_PERF_MISSES,
                        INY_REG_PERF_SNOOPS, INY_REG_PERF_EVICTIONS, INY_REG_PERF_PULLS})
    csr_write(b, addr, 0xFFFFFFFF);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, 0x7FFFFFFF);
  const std::map<uint32_t, uint32_t> after = dump(b);
  for (const auto &entry : before)
    if (after.at(entry.first) != entry.second)
      FAIL(b, "0x%03x changed from 0x%08x to 0x%08x on writes to read-only registers", entry.first, entry.second,
           after.at(entry.first));

  // unmapped addresses read 0 and ignore writes
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped(addr)) continue;
    if (addr > 0x100 && addr % 0x40) continue;
    csr_write(b, addr, 0xFFFFFFFF);
    expect_reg(b, addr, 0, "unmapped address");
  }
  const std::map<uint32_t, uint32_t> unmapped = dump(b);
  for (const auto &entry : before)
    if (unmapped.at(entry.first) != entry.second)
      FAIL(b, "0x%03x changed from 0x%08x to 0x%08x on writes to unmapped addresses", entry.first, entry.second,
           unmapped.at(entry.first));

  // the illegal message: class 6, CQID 400, address 0
  LogView v = read_view(b);
  expect_counts(b, v, {{INY_ERR_ILLEGAL_MESSAGE, 1}}, "after the illegal message");
  expect_first(b, v, INY_ERR_ILLEGAL_MESSAGE, 400, false, 0, "after the illegal message");

  // W1C: IRQ_STATUS bit by bit under strobes, ERR_FIRST_CLASS.VALID
  csr_write(b, INY_REG_IRQ_STATUS, 0xFFFFFFFF, 0x2);
  expect_reg(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE, "IRQ_STATUS after a W1C with strobe 0x2");
  csr_write(b, INY_REG_IRQ_STATUS, ~(1u << INY_ERR_ILLEGAL_MESSAGE));
  expect_reg(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE, "IRQ_STATUS after a W1C of other bits");
  csr_write(b, INY_REG_IRQ_STATUS, 1u << INY_ERR_ILLEGAL_MESSAGE);
  expect_reg(b, INY_REG_IRQ_STATUS, 0, "IRQ_STATUS after its W1C");
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK, 0x7);
  if (!(csr_read(b, INY_REG_ERR_FIRST_CLASS) & INY_ERR_FIRST_VALID_MASK))
    FAIL(b, "ERR_FIRST_CLASS.VALID cleared by a write whose byte 3 strobe was 0");
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK, 0x8);
  expect_reg(b, INY_REG_ERR_FIRST_CLASS, 0, "ERR_FIRST_CLASS after clearing VALID");
  expect_reg(b, INY_REG_ERR_FIRST_ADDR_LO, 0, "ERR_FIRST_ADDR_LO after clearing VALID");
  expect_reg(b, INY_REG_ERR_FIRST_ADDR_HI, 0, "ERR_FIRST_ADDR_HI after clearing VALID");

  // re-armed: the next error loads the record, while VALID stays, later ones do not
  h.send_raw_rsp(iny::h2d_rsp::ExtCmp, 500, iny::go_state::I, 0);
  b.run(40);
  make_illegal(b);
  v = read_view(b);
  expect_first(b, v, INY_ERR_ILLEGAL_MESSAGE, 500, false, 0, "after re-arming");

  // WC: a write with no strobe keeps the count, any strobe clears it
  const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE));
  if (count != 3) FAIL(b, "ERR_COUNT6 is %u after three illegal messages", count);
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, 0x0);
  expect_reg(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), count, "ERR_COUNT6 after a write with no strobe");
  csr_write(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, 0x4);
  expect_reg(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE), 0, "ERR_COUNT6 after a write with strobe 0x4");

  // W1S: PERF_CTRL.CLEAR and FLUSH_CTRL.START read 0 and act
  for (int i = 0; i < 4; ++i) push_op(b, i, read_burst(bank_line(17, i, 35, 0), 0));
  if (!settle(b, "the reads for the counters")) return false;
  if (!csr_read(b, INY_REG_PERF_LOOKUPS)) FAIL(b, "PERF_LOOKUPS is 0 after four reads");
  csr_write(b, INY_REG_PERF_CTRL, 0);
  if (!csr_read(b, INY_REG_PERF_LOOKUPS)) FAIL(b, "writing 0 to PERF_CTRL cleared the counters");
  csr_write(b, INY_REG_PERF_CTRL, INY_PERF_CTRL_CLEAR_MASK);
  expect_reg(b, INY_REG_PERF_CTRL, 0, "PERF_CTRL");
  for (uint32_t addr = INY_REG_PERF_LOOKUPS; addr <= INY_REG_PERF_PULLS; addr += 4)
    expect_reg(b, addr, 0, "PERF counter after PERF_CTRL.CLEAR");
  csr_write(b, INY_REG_FLUSH_CTRL, INY_FLUSH_CTRL_START_MASK);
  expect_reg(b, INY_REG_FLUSH_CTRL, 0, "FLUSH_CTRL");
  b.run_until([&] { return csr_read(b, INY_REG_FLUSH_STATUS) & INY_FLUSH_STATUS_DONE_MASK; }, 20000, "the flush");
  expect_reg(b, INY_REG_FLUSH_STATUS, INY_FLUSH_STATUS_DONE_MASK, "FLUSH_STATUS after a flush");

  // ECC_INJECT_CTRL.ARM: W1S, writing 0 keeps it, a line write consumes it (bit 600 flips nothing)
  csr_write(b, INY_REG_ECC_INJECT_BITS, 600);
  csr_write(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK);
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK, "ECC_INJECT_CTRL armed");
  csr_write(b, INY_REG_ECC_INJECT_CTRL, 0);
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, INY_ECC_INJECT_ARM_MASK, "ECC_INJECT_CTRL after writing 0");
  push_op(b, 0, read_burst(bank_line(17, 0, 36, 0), 0));
  if (!settle(b, "the read that consumes the injection")) return false;
  expect_reg(b, INY_REG_ECC_INJECT_CTRL, 0, "ECC_INJECT_CTRL after a line write");
  csr_write(b, INY_REG_ECC_INJECT_BITS, 0);

  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  v = read_view(b);
  expect_counts(b, v, {}, "at the end");
  return wrap_up(b);
}

// INTERRUPT: EVENT WINS OVER W1C
// The delay from an illegal H2D Rsp to irq is measured first. Then the message is placed so that its event falls
// one cycle before, on, or one cycle after the edge where a W1C of the same bit takes effect. On the edge itself
// the bit must stay set and irq must not drop.
bool body_irq_event_wins(Bench &b, Rng &) {
  begin(b, "irq_event_wins");
  set_tick(b, 0);
  HostModel &h = b.host;
  const uint32_t bit = 1u << INY_ERR_ILLEGAL_MESSAGE;
  csr_write(b, INY_REG_IRQ_ENABLE, bit);

  // calibration: transfer edge to the first cycle irq is high
  size_t from = h.events.size();
  h.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0);
  uint64_t rise = 0;
  b.run_until([&] {
    if (b.dut.top().irq) rise = b.cycle();
    return rise != 0;
  }, 200, "irq after an illegal message");
  if (!rise) return false;
  const LinkEvent *sent = nullptr;
  for (size_t i = from; i < h.events.size(); ++i)
    if (h.events[i].channel == Link::H2dRsp && h.events[i].id == 400) sent = &h.events[i];
  if (!sent) return false;
  // irq is registered from IRQ_STATUS: the bit sets on the edge before irq, which is seen one cycle later
  const int64_t latency = static_cast<int64_t>(rise) - 2 - static_cast<int64_t>(sent->cycle);
  printf("%s: illegal message to IRQ_STATUS in %lld cycles\n", g_test, static_cast<long long>(latency));

  std::map<int, bool> covered;
  for (int attempt = 0; attempt < 20 && covered.size() < 3; ++attempt) {
    // a message queued now transfers on the next edge but one, a W1C queued now takes effect one edge later
    const int want = attempt % 5 - 2;
    const int64_t message_after = 1 + want - latency;
    from = h.events.size();
    uint64_t w1c_edge = 0;
    auto w1c = [&] { b.apb.write(INY_REG_IRQ_STATUS, bit, [&](uint32_t, uint64_t c) { w1c_edge = c; }); };
    auto send = [&] { h.send_raw_rsp(iny::h2d_rsp::GO, 400, iny::go_state::I, 0); };
    if (message_after >= 0) {
      w1c();
      b.run(static_cast<uint64_t>(message_after));
      send();
    } else {
      send();
      b.run(static_cast<uint64_t>(-message_after));
      w1c();
    }
    bool dropped = false;
    for (int i = 0; i < 60; ++i) {
      b.step();
      if (!b.dut.top().irq) dropped = true;
    }
    sent = nullptr;
    for (size_t i = from; i < h.events.size(); ++i)
      if (h.events[i].channel == Link::H2dRsp && h.events[i].id == 400) sent = &h.events[i];
    if (!sent || !w1c_edge) continue;
    const int64_t offset = static_cast<int64_t>(sent->cycle + latency) - static_cast<int64_t>(w1c_edge);
    const bool set = csr_read(b, INY_REG_IRQ_STATUS) & bit;
    if (offset < -1 || offset > 1) {
      if (!set) csr_write(b, INY_REG_IRQ_STATUS, 0);
      if (!set) make_illegal(b);
      continue;
    }
    covered[static_cast<int>(offset)] = true;
    printf("%s: event %+lld cycles from the W1C edge: IRQ_STATUS bit %d, irq %s\n", g_test,
           static_cast<long long>(offset), set, dropped ? "dropped" : "stayed high");
    if (offset >= 0 && !set) FAIL(b, "event %+lld cycles from a W1C of its bit was lost", static_cast<long long>(offset));
    if (offset == 0 && dropped) FAIL(b, "irq dropped when the event and the W1C fell on one edge");
    if (offset < 0 && set) FAIL(b, "W1C one cycle after the event left the bit set");
    if (!set) make_illegal(b);
  }
  if (!covered.count(0)) FAIL(b, "could not place the event on the W1C edge (covered %zu offsets)", covered.size());

  const uint32_t count = csr_read(b, INY_REG_ERR_COUNT(INY_ERR_ILLEGAL_MESSAGE));
  printf("%s: %u illegal messages counted\n", g_test, count);
  return wrap_up(b);
}

namespace {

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

}  // namespace

// WHOLE-CACHE FLUSH AFTER IDLE TRAFFIC AND WITH M LINES IN EVERY BANK
// First a mix of ownership writes (full and partial), read misses and weak writes in every bank, 5,000 idle
// cycles and a flush. Then 16 M lines in each of four sets of every bank and a flush right after them.
bool body_flush_idle_dirty(Bench &b, Rng &rng) {
  Frame f;
  begin(b, f, "flush_idle_dirty", kSettingsEnd);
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
