#include "iny_directed_log.h"

#include <cstdio>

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
