#ifndef INY_DIR_RULES_H
#define INY_DIR_RULES_H

#include "iny_bench.h"

bool body_write_lane_range(Bench &b, Rng &rng);
bool body_write_stray_strobes(Bench &b, Rng &rng);
bool body_link_pulse_sweep(Bench &b, Rng &rng);
bool body_ctrl_read_sweep(Bench &b, Rng &rng);
bool body_ctrl_victim_sweep(Bench &b, Rng &rng);

#endif
