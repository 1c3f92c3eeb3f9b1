#ifndef INY_PERF_H
#define INY_PERF_H

#include <cstdio>

class Bench;

// The bound performance monitors count while the bench's bandwidth window is open and hand over their totals
// when it closes. With no bench watched the window stays shut.
void perf_watch(const Bench *bench);

// Prints what the monitors handed over, or says that the window never closed.
void perf_report(FILE *out);

#endif
