#ifndef INY_WB_DIRECTED_H
#define INY_WB_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for write trackers that outnumber the write CQIDs.
bool body_wr_cqids_held(Bench &b, Rng &rng);
bool body_wr_timeout_bulk(Bench &b, Rng &rng);

#endif
