#ifndef INY_DIR_AXI_H
#define INY_DIR_AXI_H

#include "iny_bench.h"

bool body_long_incr_write(Bench &b, Rng &rng);

#endif
