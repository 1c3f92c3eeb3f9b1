#ifndef INY_COV_DIRECTED_H
#define INY_COV_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for conditions that the other tests reach rarely or never.
bool body_snoop_trackers_full(Bench &b, Rng &rng);
bool body_illegal_drop(Bench &b, Rng &rng);
bool body_illegal_opcode(Bench &b, Rng &rng);

#endif
