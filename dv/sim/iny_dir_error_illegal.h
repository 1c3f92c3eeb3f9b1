#ifndef INY_DIR_ERROR_ILLEGAL_H
#define INY_DIR_ERROR_ILLEGAL_H

#include "iny_bench.h"

bool body_illegal_drop(Bench &b, Rng &rng);
bool body_illegal_opcode(Bench &b, Rng &rng);
bool body_illegal_busy_read(Bench &b, Rng &rng);
bool body_illegal_busy_clflush(Bench &b, Rng &rng);
bool body_illegal_drop_kinds(Bench &b, Rng &rng);
bool body_illegal_storm(Bench &b, Rng &rng);
bool body_illegal_rsp_busy(Bench &b, Rng &rng);
bool body_drop_then_answer(Bench &b, Rng &rng);
bool body_drop_free_cqid(Bench &b, Rng &rng);

#endif
