#ifndef INY_TIMEOUT_DIRECTED_H
#define INY_TIMEOUT_DIRECTED_H

#include "iny_bench.h"

// Read trackers timing out in bulk on one tick, alone and beside fills of their banks.
void setup_timeout_directed(Bench &b);

bool body_rd_timeout_bank(Bench &b, Rng &rng);
bool body_rd_timeout_banks(Bench &b, Rng &rng);
bool body_rd_timeout_fills(Bench &b, Rng &rng);
bool body_rd_timeout_late_fill(Bench &b, Rng &rng);

#endif
