#ifndef INY_SPEC_DIRECTED_H
#define INY_SPEC_DIRECTED_H

#include "iny_bench.h"

// Directed scenarios for recovery with waiting operations, bulk errors and the write-tracker entries that hold
// no CQID yet.
void setup_spec_directed(Bench &b);

bool body_link_down_twice(Bench &b, Rng &rng);
bool body_ecc_four_banks(Bench &b, Rng &rng);
bool body_write_timeout_bulk(Bench &b, Rng &rng);
bool body_illegal_rsp_busy(Bench &b, Rng &rng);

bool body_victim_burst(Bench &b, Rng &rng);
bool body_cancel_unbound_evict(Bench &b, Rng &rng);
bool body_rsp_unbound_cqid(Bench &b, Rng &rng);
bool body_cqid_rebind_dup(Bench &b, Rng &rng);
bool body_link_down_unbound(Bench &b, Rng &rng);
bool body_write_stall_reads(Bench &b, Rng &rng);

#endif
