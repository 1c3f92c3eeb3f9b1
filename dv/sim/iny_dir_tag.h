#ifndef INY_DIR_TAG_H
#define INY_DIR_TAG_H

#include "iny_bench.h"

bool body_replay_admission(Bench &b, Rng &rng);
bool body_snoop_burst_set(Bench &b, Rng &rng);
bool body_set_stream(Bench &b, Rng &rng);
bool body_park_chain_read(Bench &b, Rng &rng);
bool body_victim_beside_pending(Bench &b, Rng &rng);

#endif
