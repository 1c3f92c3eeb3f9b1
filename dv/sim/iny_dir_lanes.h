#ifndef INY_DIR_LANES_H
#define INY_DIR_LANES_H

#include "iny_bench.h"

bool body_rsp_lane_pairs(Bench &b, Rng &rng);
bool body_rsp_lane_late_pull(Bench &b, Rng &rng);

#endif
