#ifndef INY_MUTANT_DIRECTED_H
#define INY_MUTANT_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios written for faults that the random scenarios miss.
bool body_long_incr_write(Bench &b, Rng &rng);
bool body_victim_beside_pending(Bench &b, Rng &rng);

#endif
