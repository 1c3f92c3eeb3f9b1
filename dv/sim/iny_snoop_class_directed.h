#ifndef INY_SNOOP_CLASS_DIRECTED_H
#define INY_SNOOP_CLASS_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios of the fast and waiting snoop classes.
void setup_snoop_class(Bench &b);
void setup_snoop_rsp_credits(Bench &b);
bool body_snoop_wake_burst(Bench &b, Rng &rng);
bool body_snoop_wait_turn(Bench &b, Rng &rng);
bool body_snoop_rsp_credits(Bench &b, Rng &rng);

#endif
