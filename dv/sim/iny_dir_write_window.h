#ifndef INY_DIR_WRITE_WINDOW_H
#define INY_DIR_WRITE_WINDOW_H

#include <cstdint>
#include <vector>

#include "iny_bench.h"

bool body_tracker_window_issue_evict(Bench &b, Rng &rng);
bool body_tracker_window_issue_write(Bench &b, Rng &rng);
bool body_tracker_window_answer_evict(Bench &b, Rng &rng);
bool body_tracker_window_answer_strong(Bench &b, Rng &rng);
bool body_tracker_window_answer_weak(Bench &b, Rng &rng);
bool body_tracker_window_read(Bench &b, Rng &rng);
bool body_tracker_window_own(Bench &b, Rng &rng);
bool body_tracker_window_timeout_evict(Bench &b, Rng &rng);
bool body_tracker_window_timeout_mark(Bench &b, Rng &rng);
bool body_tracker_window_timeout(Bench &b, Rng &rng);
bool body_tracker_window_link(Bench &b, Rng &rng);
bool body_tracker_window_reuse(Bench &b, Rng &rng);

// A write-tracker request of line X held back by D2H Req credits until its tracker times out, swept as in
// tracker_window_timeout_evict. `opcode` is the request, `cls` the class of the write of X that makes an evict.
struct HeldWrite {
  const char *name;
  uint32_t opcode;
  uint32_t cls;
  bool second;  // a second write of X parks on the tracker of the first
};

bool held_write_timeouts(Bench &b, Rng &rng, const char *name, uint64_t group, const std::vector<HeldWrite> &writes);

#endif
