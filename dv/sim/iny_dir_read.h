#ifndef INY_DIR_READ_H
#define INY_DIR_READ_H

#include "iny_bench.h"

bool body_read_tracker_after_hold(Bench &b, Rng &rng);

#endif
