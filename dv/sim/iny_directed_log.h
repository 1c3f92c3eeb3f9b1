#ifndef INY_DIRECTED_LOG_H
#define INY_DIRECTED_LOG_H

#include <cstdint>

#include "iny_bench.h"
#include "iny_log_model.h"

// CSR ACCESS
bool csr_write(Bench &b, uint32_t addr, uint32_t data);
uint32_t csr_read(Bench &b, uint32_t addr);
void set_tick(Bench &b, uint32_t tick);

// ERROR LOG
// The registers are compared with the error-log model, and a difference is reported under the test's name.
iny::LogRegisters read_log(Bench &b);
void print_log(const char *test, const char *name, const iny::LogRegisters &r);
bool expect_log(Bench &b, const char *test, const iny::ErrorLogModel &model, const char *when);
void clear_log(Bench &b, iny::ErrorLogModel &model);

#endif
