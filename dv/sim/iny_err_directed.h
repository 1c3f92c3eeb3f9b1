#ifndef INY_ERR_DIRECTED_H
#define INY_ERR_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for timeouts, late answers, error logging, ECC, flushes and the registers.
void setup_err_directed(Bench &b);

bool body_timeout_rd_any(Bench &b, Rng &rng);
bool body_timeout_rd_shared(Bench &b, Rng &rng);
bool body_timeout_rd_own(Bench &b, Rng &rng);
bool body_timeout_rd_own_nodata(Bench &b, Rng &rng);
bool body_timeout_strong_write(Bench &b, Rng &rng);
bool body_timeout_weak_write(Bench &b, Rng &rng);
bool body_timeout_clflush(Bench &b, Rng &rng);
bool body_timeout_cache_flushed(Bench &b, Rng &rng);

bool body_late_go_m(Bench &b, Rng &rng);
bool body_late_go_e(Bench &b, Rng &rng);
bool body_late_go_s(Bench &b, Rng &rng);
bool body_late_go_i(Bench &b, Rng &rng);
bool body_late_go_err(Bench &b, Rng &rng);
bool body_late_go_writepull(Bench &b, Rng &rng);
bool body_late_go_writepull_drop(Bench &b, Rng &rng);
bool body_late_extcmp(Bench &b, Rng &rng);
bool body_late_duplicate(Bench &b, Rng &rng);
bool body_orphan_count(Bench &b, Rng &rng);

bool body_fence_orphan(Bench &b, Rng &rng);
bool body_flush_orphan(Bench &b, Rng &rng);
bool body_flush_traffic(Bench &b, Rng &rng);
bool body_clflush_states(Bench &b, Rng &rng);

bool body_ecc_single(Bench &b, Rng &rng);
bool body_ecc_double_hit(Bench &b, Rng &rng);
bool body_ecc_double_victim(Bench &b, Rng &rng);
bool body_ecc_double_snoop(Bench &b, Rng &rng);
bool body_poison_h2d(Bench &b, Rng &rng);

bool body_dirty_lost_sweep(Bench &b, Rng &rng);

bool body_apb_registers(Bench &b, Rng &rng);
bool body_irq_event_wins(Bench &b, Rng &rng);

#endif
