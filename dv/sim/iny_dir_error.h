#ifndef INY_DIR_ERROR_H
#define INY_DIR_ERROR_H

#include "iny_bench.h"

bool body_timeout_rd_any(Bench &b, Rng &rng);
bool body_timeout_rd_shared(Bench &b, Rng &rng);
bool body_timeout_rd_own(Bench &b, Rng &rng);
bool body_timeout_rd_own_nodata(Bench &b, Rng &rng);
bool body_timeout_strong_write(Bench &b, Rng &rng);
bool body_timeout_weak_write(Bench &b, Rng &rng);
bool body_timeout_clflush(Bench &b, Rng &rng);
bool body_timeout_cache_flushed(Bench &b, Rng &rng);
bool body_late_go_e(Bench &b, Rng &rng);
bool body_late_go_s(Bench &b, Rng &rng);
bool body_late_go_i(Bench &b, Rng &rng);
bool body_late_go_err(Bench &b, Rng &rng);
bool body_late_go_m(Bench &b, Rng &rng);
bool body_late_go_writepull(Bench &b, Rng &rng);
bool body_late_extcmp(Bench &b, Rng &rng);
bool body_late_go_writepull_drop(Bench &b, Rng &rng);
bool body_late_duplicate(Bench &b, Rng &rng);
bool body_fence_orphan(Bench &b, Rng &rng);
bool body_flush_orphan(Bench &b, Rng &rng);
bool body_ecc_single(Bench &b, Rng &rng);
bool body_ecc_double_hit(Bench &b, Rng &rng);
bool body_ecc_double_victim(Bench &b, Rng &rng);
bool body_ecc_double_snoop(Bench &b, Rng &rng);
bool body_poison_h2d(Bench &b, Rng &rng);
bool body_ecc_count_once(Bench &b, Rng &rng);
bool body_ecc_four_banks(Bench &b, Rng &rng);
bool body_orphan_count(Bench &b, Rng &rng);

#endif
