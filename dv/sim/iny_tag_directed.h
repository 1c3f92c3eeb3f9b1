#ifndef INY_TAG_DIRECTED_H
#define INY_TAG_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios of the tag pipeline: same-set streams and snoop bursts.
bool body_snoop_burst_set(Bench &b, Rng &rng);
bool body_set_stream(Bench &b, Rng &rng);
bool body_set_hit_stream(Bench &b, Rng &rng);

#endif
