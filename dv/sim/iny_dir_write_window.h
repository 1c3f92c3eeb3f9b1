#ifndef INY_DIR_WRITE_WINDOW_H
#define INY_DIR_WRITE_WINDOW_H

#include "iny_bench.h"

bool body_tracker_window_issue_evict(Bench &b, Rng &rng);
bool body_tracker_window_issue_write(Bench &b, Rng &rng);
bool body_tracker_window_answer_evict(Bench &b, Rng &rng);
bool body_tracker_window_answer_strong(Bench &b, Rng &rng);
bool body_tracker_window_answer_weak(Bench &b, Rng &rng);
bool body_tracker_window_read(Bench &b, Rng &rng);
bool body_tracker_window_own(Bench &b, Rng &rng);
bool body_tracker_window_timeout_evict(Bench &b, Rng &rng);
bool body_tracker_window_timeout(Bench &b, Rng &rng);
bool body_tracker_window_link(Bench &b, Rng &rng);
bool body_tracker_window_reuse(Bench &b, Rng &rng);

#endif
