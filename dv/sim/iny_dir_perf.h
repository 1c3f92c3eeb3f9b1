#ifndef INY_DIR_PERF_H
#define INY_DIR_PERF_H

#include "iny_bench.h"

bool body_rmw_snoop_latency(Bench &b, Rng &rng);
bool body_set_hit_stream(Bench &b, Rng &rng);

#endif
