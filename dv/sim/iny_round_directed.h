#ifndef INY_ROUND_DIRECTED_H
#define INY_ROUND_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for illegal drops followed by the legal answer, messages for free CQIDs, first-error ties,
// write trackers that time out on one tick, and write trackers taken by four banks at once, weak-write caps,
// flushes, idle ticks and weak streams.
void setup_round_directed(Bench &b);

bool body_drop_then_answer(Bench &b, Rng &rng);
bool body_drop_free_cqid(Bench &b, Rng &rng);
bool body_err_first_tie(Bench &b, Rng &rng);
bool body_wr_timeout_tie(Bench &b, Rng &rng);
bool body_four_bank_writes(Bench &b, Rng &rng);
bool body_weak_cap_fence(Bench &b, Rng &rng);
bool body_flush_idle_dirty(Bench &b, Rng &rng);
bool body_idle_tick_writes(Bench &b, Rng &rng);
bool body_weak_stream_reads(Bench &b, Rng &rng);
bool body_held_entry_cases(Bench &b, Rng &rng);

#endif
