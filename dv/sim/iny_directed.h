#ifndef INY_DIRECTED_H
#define INY_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios. Each setup sets host and engine knobs, each body runs after bring-up.
void setup_directed(Bench &b);

bool body_replay_admission(Bench &b, Rng &rng);
bool body_tracker_retire_window(Bench &b, Rng &rng);
bool body_cancel_unissued_evict(Bench &b, Rng &rng);
bool body_evict_issue_vs_snoop_cycle(Bench &b, Rng &rng);
bool body_go_snoop_rsp_stalled(Bench &b, Rng &rng);
bool body_link_down_slverr(Bench &b, Rng &rng);
bool body_rmw_snoop_latency(Bench &b, Rng &rng);
bool body_reset_first_access(Bench &b, Rng &rng);
bool body_hit_under_miss_id(Bench &b, Rng &rng);

#endif
