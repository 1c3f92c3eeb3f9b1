#ifndef INY_DIR_WRITE_H
#define INY_DIR_WRITE_H

#include "iny_bench.h"

bool body_tracker_retire_window(Bench &b, Rng &rng);
bool body_wr_cqids_held(Bench &b, Rng &rng);
bool body_wr_timeout_bulk(Bench &b, Rng &rng);
bool body_four_bank_writes(Bench &b, Rng &rng);
bool body_idle_tick_writes(Bench &b, Rng &rng);
bool body_held_entry_cases(Bench &b, Rng &rng);
bool body_victim_burst(Bench &b, Rng &rng);
bool body_cancel_unbound_evict(Bench &b, Rng &rng);
bool body_rsp_unbound_cqid(Bench &b, Rng &rng);
bool body_cqid_rebind_dup(Bench &b, Rng &rng);
bool body_write_stall_reads(Bench &b, Rng &rng);

#endif
