#ifndef INY_VER_DIRECTED_H
#define INY_VER_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for illegal H2D messages beside port traffic, same-line chains through the replay buffer
// and same-set snoops around ownership-write hits.
void setup_ver_directed(Bench &b);

bool body_illegal_busy_read(Bench &b, Rng &rng);
bool body_illegal_busy_clflush(Bench &b, Rng &rng);
bool body_park_chain_read(Bench &b, Rng &rng);
bool body_snoop_own_hit(Bench &b, Rng &rng);
bool body_illegal_drop_kinds(Bench &b, Rng &rng);

#endif
