#ifndef INY_DIR_WRITE_TRACKER_H
#define INY_DIR_WRITE_TRACKER_H

#include "iny_bench.h"

bool body_dirty_lost_evict_pull(Bench &b, Rng &rng);
bool body_dirty_lost_write_pull(Bench &b, Rng &rng);
bool body_perf_pulls_transfer(Bench &b, Rng &rng);
bool body_bogus_tracker_reuse(Bench &b, Rng &rng);
bool body_bogus_reuse_traffic(Bench &b, Rng &rng);
bool body_weak_cap_lowered(Bench &b, Rng &rng);

#endif
