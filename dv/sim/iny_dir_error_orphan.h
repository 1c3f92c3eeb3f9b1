#ifndef INY_DIR_ERROR_ORPHAN_H
#define INY_DIR_ERROR_ORPHAN_H

#include "iny_bench.h"

bool body_rt_tick_orphan_window(Bench &b, Rng &rng);
bool body_clflush_orphan_window(Bench &b, Rng &rng);

#endif
