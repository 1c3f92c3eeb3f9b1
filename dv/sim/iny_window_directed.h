#ifndef INY_WINDOW_DIRECTED_H
#define INY_WINDOW_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for operations that meet a tracker in the cycles where it is orphaned, retires or is aborted,
// and for two snoops of one line against an issued DirtyEvict.
void setup_window_directed(Bench &b);

bool body_rt_tick_orphan_window(Bench &b, Rng &rng);
bool body_clflush_orphan_window(Bench &b, Rng &rng);
bool body_snoop_pair_data_left(Bench &b, Rng &rng);
bool body_link_down_tracker_window(Bench &b, Rng &rng);

#endif
