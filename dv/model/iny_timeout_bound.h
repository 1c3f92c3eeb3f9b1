#ifndef INY_TIMEOUT_BOUND_H
#define INY_TIMEOUT_BOUND_H

#include <cstdint>
#include <utility>
#include <vector>

#include "iny_ref_model.h"

namespace iny {

// Interface specification, Timeouts
constexpr uint32_t kAgeLimit = 8;             // ticks
constexpr uint64_t kTimeoutAnswer = 16;       // after 8 tick periods from the request's first valid
constexpr uint64_t kReadBulkStep = 14;        // per other read tracker of the bank timing out on the same tick

// TIMEOUT_TICK as written over time. Ages count only while it is nonzero.
class TickHistory {
 public:
  void set(uint64_t cycle, uint32_t tick);
  uint32_t value() const { return changes_.empty() ? 0 : changes_.back().second; }
  bool ever_set() const { return ever_; }

  // First cycle by which `periods` whole tick periods have run since `from`, kNever if they never do.
  uint64_t after_periods(uint64_t from, double periods) const;
  double periods_between(uint64_t from, uint64_t to) const;

 private:
  std::vector<std::pair<uint64_t, uint32_t>> changes_;  // cycle, value from that cycle on
  bool ever_ = false;                                   // a nonzero value was written
};

// A read or CLFlush tracker is orphaned on its eighth tick. This is the latest cycle of that tick for a request
// first valid in `valid`, kNever while the ticks do not run. An operation of the line accepted after it finds the
// tracker orphaned until a late message retires it, however long its TIMEOUT waits for the log.
uint64_t read_orphaned_by(const TickHistory &ticks, uint64_t valid);

// A read tracker that the host never answered, as the ports show it.
struct ReadTimeout {
  uint32_t bank = 0;       // CQID[7:6]
  int port = 0;
  uint32_t id = 0;
  uint64_t accept = 0;     // AR handshake
  uint64_t valid = 0;      // first cycle its request is valid on D2H Req
  uint64_t answer = 0;     // R transfer with SLVERR, 0 if none
};

struct ReadTimeoutVerdict {
  uint32_t sharing = 0;    // read trackers of the bank that can time out on its tick, itself included
  uint64_t earliest = 0;   // 7 tick periods after the AR handshake
  uint64_t latest = 0;     // 8 tick periods after the first valid, plus 16 and 14 per other tracker sharing
  uint64_t due = 0;        // latest, moved on by R order within the ID and by R beats filling the port
  bool early = false;
  bool late = false;
};

// Checks each SLVERR against the timeout window of its read tracker. `port_beats` holds, per port, the sorted
// cycles of every R transfer, which may hold back an R that is already due.
std::vector<ReadTimeoutVerdict> judge_read_timeouts(const std::vector<ReadTimeout> &reads, const TickHistory &ticks,
                                                    const std::vector<std::vector<uint64_t>> &port_beats);

}  // namespace iny

#endif
