#ifndef INY_REVIEW_DIRECTED_H
#define INY_REVIEW_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for fence and recovery, ECC counting, illegal messages, the weak-write cap and snoop answers.
bool body_link_down_fence(Bench &b, Rng &rng);
bool body_ecc_count_once(Bench &b, Rng &rng);
bool body_illegal_storm(Bench &b, Rng &rng);
bool body_weak_cap_wake(Bench &b, Rng &rng);
bool body_snoop_rsp_count(Bench &b, Rng &rng);
bool body_read_tracker_after_hold(Bench &b, Rng &rng);

#endif
