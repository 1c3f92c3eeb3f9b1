#ifndef INY_DIR_EVENTS_H
#define INY_DIR_EVENTS_H

#include "iny_bench.h"

bool body_status_edges(Bench &b, Rng &rng);
bool body_sweep_end_counts(Bench &b, Rng &rng);
bool body_perf_port_edge(Bench &b, Rng &rng);
bool body_irq_edge(Bench &b, Rng &rng);

#endif
