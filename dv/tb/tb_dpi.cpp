#include "verilated.h"

// design assertions report through the error count instead of stopping the run
extern "C" void tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }

#if VM_COVERAGE
#include <cstdlib>

#include "verilated_cov.h"

// The final block ends the run with exit(), which skips the coverage write of the generated
// main, so the data is written from an exit handler instead.
static const int tb_coverage_at_exit =
    std::atexit([] { Verilated::threadContextp()->coveragep()->write(); });
#endif
