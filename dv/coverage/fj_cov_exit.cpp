// =============================================================================
// fj_cov_exit.cpp : coverage data of a failing run
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

// The main loop of --main writes the data file only after $finish. A failing
// test ends in $fatal, which exits through the exit callbacks, so the data
// file is written there as well.
static void fj_cov_write(void*) { Verilated::threadContextp()->coveragep()->write(); }

extern "C" void fj_cov_on_exit() { Verilated::addExitCb(fj_cov_write, nullptr); }
