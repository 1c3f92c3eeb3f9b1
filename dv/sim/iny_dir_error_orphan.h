#ifndef INY_DIR_ERROR_ORPHAN_H
#define INY_DIR_ERROR_ORPHAN_H

#include "iny_bench.h"

bool body_rt_tick_orphan_window(Bench &b, Rng &rng);
bool body_clflush_orphan_window(Bench &b, Rng &rng);
bool body_rd_timeout_snoop_parked(Bench &b, Rng &rng);
bool body_write_host_dead(Bench &b, Rng &rng);

#endif
