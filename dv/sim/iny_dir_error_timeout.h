#ifndef INY_DIR_ERROR_TIMEOUT_H
#define INY_DIR_ERROR_TIMEOUT_H

#include "iny_bench.h"

bool body_rd_timeout_bank(Bench &b, Rng &rng);
bool body_rd_timeout_banks(Bench &b, Rng &rng);
bool body_rd_timeout_fills(Bench &b, Rng &rng);
bool body_err_first_tie(Bench &b, Rng &rng);
bool body_wr_timeout_tie(Bench &b, Rng &rng);
bool body_write_timeout_bulk(Bench &b, Rng &rng);
bool body_rd_timeout_late_fill(Bench &b, Rng &rng);
bool body_err_first_go_err(Bench &b, Rng &rng);
bool body_tracker_window_timeout_clean_evict(Bench &b, Rng &rng);
bool body_tracker_window_timeout_clean_nodata(Bench &b, Rng &rng);
bool body_tracker_window_timeout_wrinv(Bench &b, Rng &rng);
bool body_tracker_window_timeout_itomwr(Bench &b, Rng &rng);
bool body_tracker_window_timeout_weak(Bench &b, Rng &rng);

#endif
