#ifndef INY_SCENARIO_H
#define INY_SCENARIO_H

#include "iny_bench.h"

int run_scenario(const SimOptions &options, int argc, char **argv);
void list_scenarios(FILE *out);

#endif
