#ifndef INY_DIRECTED_LOG_H
#define INY_DIRECTED_LOG_H

#include <cstdint>
#include <deque>
#include <vector>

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

namespace directed {

// SETTINGS
// The register and the scoreboard's copy change together.
void set_weak_cap(Bench &b, int cap);
void set_ordered(Bench &b, int port, uint16_t mask);

// AXI OPERATIONS
// One record per burst, with the worst response and the data of its last R beat.
struct Op {
  bool write = false;
  int port = 0;
  uint8_t id = 0;
  uint64_t line = 0;  // line of the first beat
  uint64_t accept = 0;
  bool answered = false;
  uint64_t answer = 0;
  uint32_t resp = 0;
  uint8_t data[kLineBytes] = {};
};

class OpProbe {
 public:
  void attach(Bench &b);
  static void detach(Bench &b);

  // the first operation of the line from the given index on
  const Op *find(bool write, uint64_t line, size_t from = 0) const;
  size_t answered(size_t from = 0) const;
  size_t failed(size_t from = 0) const;  // answered with SLVERR

  std::vector<Op> ops;
  uint64_t read_beats = 0;

 private:
  void take(bool write, int port, const AxiBurst &burst, uint64_t cycle);
  void answer(bool write, int port, uint32_t id, uint32_t resp, uint64_t cycle, const uint8_t *data, bool last);

  std::deque<size_t> open_[2][kPorts][kAxiIds];
};

// LINK EVENTS
// Recorded messages of one line from an index on, optionally of one opcode.
std::vector<const LinkEvent *> events_of(const HostModel &h, size_t from, Link channel, uint64_t line,
                                         int opcode = -1);
const LinkEvent *first_event(const HostModel &h, size_t from, Link channel, uint64_t line, int opcode = -1);

}  // namespace directed

#endif
