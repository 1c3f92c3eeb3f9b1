#include "iny_directed_log.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "iny_dcoh_regs.h"

using iny::ErrorLogModel;
using iny::LogRegisters;

bool csr_write(Bench &b, uint32_t addr, uint32_t data) {
  b.apb.write(addr, data, nullptr, 0xF);
  return b.run_until([&] { return b.apb.idle(); }, 100, "an APB write");
}

uint32_t csr_read(Bench &b, uint32_t addr) {
  bool ok = true;
  return b.read_csr(addr, &ok);
}

void set_tick(Bench &b, uint32_t tick) {
  b.csr.timeout_tick = tick;
  csr_write(b, INY_REG_TIMEOUT_TICK, tick);
  b.scoreboard.set_timeout_tick(tick, b.cycle());
}

LogRegisters read_log(Bench &b) {
  LogRegisters r{};
  for (int n = 0; n < iny::kErrClasses; ++n) r.count[n] = csr_read(b, INY_REG_ERR_COUNT(n));
  r.first_class = csr_read(b, INY_REG_ERR_FIRST_CLASS);
  r.addr_lo = csr_read(b, INY_REG_ERR_FIRST_ADDR_LO);
  r.addr_hi = csr_read(b, INY_REG_ERR_FIRST_ADDR_HI);
  r.irq_status = csr_read(b, INY_REG_IRQ_STATUS);
  r.orphans = csr_read(b, INY_REG_ORPHAN_COUNT);
  return r;
}

void print_log(const char *test, const char *name, const LogRegisters &r) {
  printf("%s: %s counts", test, name);
  for (int n = 0; n < iny::kErrClasses; ++n) printf(" %u", r.count[n]);
  printf(", first 0x%08x address 0x%05x_%08x, IRQ_STATUS 0x%03x, ORPHAN_COUNT %u\n", r.first_class, r.addr_hi,
         r.addr_lo, r.irq_status, r.orphans);
}

bool expect_log(Bench &b, const char *test, const ErrorLogModel &model, const char *when) {
  const LogRegisters want = model.registers();
  const LogRegisters seen = read_log(b);
  int cls = -1;
  const char *field = ErrorLogModel::differs(want, seen, &cls);
  if (!field) return true;
  if (cls >= 0)
    errors().fail(b.cycle(), test, "%s: %s%d is %u, the model expects %u", when, field, cls, seen.count[cls],
                  want.count[cls]);
  else
    errors().fail(b.cycle(), test, "%s: %s differs from the model", when, field);
  print_log(test, "expected", want);
  print_log(test, "seen", seen);
  return false;
}

void clear_log(Bench &b, ErrorLogModel &model) {
  for (int n = 0; n < iny::kErrClasses; ++n) csr_write(b, INY_REG_ERR_COUNT(n), 0);
  csr_write(b, INY_REG_IRQ_STATUS, INY_IRQ_MASK);
  csr_write(b, INY_REG_ERR_FIRST_CLASS, INY_ERR_FIRST_VALID_MASK);
  model.clear_counts();
  model.clear_status(INY_IRQ_MASK);
  model.clear_first();
}

namespace directed {

// SETTINGS
void set_weak_cap(Bench &b, int cap) {
  b.csr.weak_write_cap = cap;
  csr_write(b, INY_REG_WEAK_WRITE_CAP, static_cast<uint32_t>(cap));
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
}

void set_ordered(Bench &b, int port, uint16_t mask) {
  b.csr.ordered_mask[port] = mask;
  csr_write(b, INY_REG_ORDERED_ID(port), mask);
  b.scoreboard.set_config(b.csr.sb(), b.cycle());
}

// AXI OPERATIONS
void OpProbe::attach(Bench &b) {
  ops.clear();
  read_beats = 0;
  for (auto &kind : open_)
    for (auto &port : kind)
      for (auto &id : port) id.clear();
  for (auto &engine : b.engines) {
    const int port = engine->port();
    engine->on_ar = [this, port](const AxiBurst &burst, uint64_t c) { take(false, port, burst, c); };
    engine->on_aw = [this, port](const AxiBurst &burst, uint64_t c) { take(true, port, burst, c); };
    engine->on_r = [this](const AxiR &r) { answer(false, r.port, r.id, r.resp, r.cycle, r.data, r.last); };
    engine->on_b = [this](const AxiB &x) { answer(true, x.port, x.id, x.resp, x.cycle, nullptr, true); };
  }
}

void OpProbe::detach(Bench &b) {
  for (auto &engine : b.engines) {
    engine->on_ar = nullptr;
    engine->on_aw = nullptr;
    engine->on_r = nullptr;
    engine->on_b = nullptr;
  }
}

const Op *OpProbe::find(bool write, uint64_t line, size_t from) const {
  for (size_t i = from; i < ops.size(); ++i)
    if (ops[i].write == write && ops[i].line == line) return &ops[i];
  return nullptr;
}

size_t OpProbe::answered(size_t from) const {
  size_t n = 0;
  for (size_t i = from; i < ops.size(); ++i) n += ops[i].answered;
  return n;
}

size_t OpProbe::failed(size_t from) const {
  size_t n = 0;
  for (size_t i = from; i < ops.size(); ++i) n += ops[i].answered && ops[i].resp != iny::axi_resp::OKAY;
  return n;
}

void OpProbe::take(bool write, int port, const AxiBurst &burst, uint64_t cycle) {
  Op op;
  op.write = write;
  op.port = port;
  op.id = burst.id;
  op.line = burst.addr >> 6;
  op.accept = cycle;
  open_[write][port][burst.id & (kAxiIds - 1)].push_back(ops.size());
  ops.push_back(op);
}

void OpProbe::answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data,
                     bool last) {
  if (!write) ++read_beats;
  auto &queue = open_[write][port][id & (kAxiIds - 1)];
  if (queue.empty()) return;
  Op &op = ops[queue.front()];
  op.resp = std::max(op.resp, resp);
  if (data) memcpy(op.data, data, kLineBytes);
  if (!last) return;
  op.answered = true;
  op.answer = cycle;
  queue.pop_front();
}

// LINK EVENTS
std::vector<const LinkEvent *> events_of(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  std::vector<const LinkEvent *> found;
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      found.push_back(&e);
  }
  return found;
}

const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode) {
  for (size_t i = from; i < h.events.size(); ++i) {
    const LinkEvent &e = h.events[i];
    if (e.channel == channel && e.line == line && (opcode < 0 || e.opcode == static_cast<uint32_t>(opcode)))
      return &e;
  }
  return nullptr;
}

}  // namespace directed
