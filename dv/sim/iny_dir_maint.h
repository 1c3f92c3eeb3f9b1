#ifndef INY_DIR_MAINT_H
#define INY_DIR_MAINT_H

#include "iny_bench.h"

bool body_flush_traffic(Bench &b, Rng &rng);
bool body_clflush_states(Bench &b, Rng &rng);
bool body_apb_registers(Bench &b, Rng &rng);
bool body_irq_event_wins(Bench &b, Rng &rng);
bool body_flush_idle_dirty(Bench &b, Rng &rng);

#endif
