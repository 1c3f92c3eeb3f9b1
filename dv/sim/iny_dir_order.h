#ifndef INY_DIR_ORDER_H
#define INY_DIR_ORDER_H

#include "iny_bench.h"

bool body_hit_under_miss_id(Bench &b, Rng &rng);
bool body_weak_cap_wake(Bench &b, Rng &rng);
bool body_weak_cap_fence(Bench &b, Rng &rng);
bool body_weak_stream_reads(Bench &b, Rng &rng);

#endif
