#ifndef INY_SWEEP_DIRECTED_H
#define INY_SWEEP_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios that land a snoop or an AXI operation of line X in each cycle from 12 before to 8 after an
// event of the tracker that holds X, measured at the ports.
void setup_sweep_directed(Bench &b);

bool body_tracker_window_issue_evict(Bench &b, Rng &rng);
bool body_tracker_window_issue_write(Bench &b, Rng &rng);
bool body_tracker_window_answer_evict(Bench &b, Rng &rng);
bool body_tracker_window_answer_strong(Bench &b, Rng &rng);
bool body_tracker_window_answer_weak(Bench &b, Rng &rng);
bool body_tracker_window_reuse(Bench &b, Rng &rng);
bool body_tracker_window_timeout_evict(Bench &b, Rng &rng);
bool body_tracker_window_timeout(Bench &b, Rng &rng);
bool body_tracker_window_link(Bench &b, Rng &rng);
bool body_tracker_window_read(Bench &b, Rng &rng);
bool body_tracker_window_own(Bench &b, Rng &rng);

#endif
