#ifndef INY_DIR_MAINT_LINK_H
#define INY_DIR_MAINT_LINK_H

#include "iny_bench.h"

bool body_link_down_slverr(Bench &b, Rng &rng);
bool body_reset_first_access(Bench &b, Rng &rng);
bool body_dirty_lost_sweep(Bench &b, Rng &rng);
bool body_link_down_fence(Bench &b, Rng &rng);
bool body_link_down_twice(Bench &b, Rng &rng);
bool body_link_down_unbound(Bench &b, Rng &rng);
bool body_link_down_tracker_window(Bench &b, Rng &rng);

#endif
