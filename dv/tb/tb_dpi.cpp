#include "verilated.h"

// design assertions report through the error count instead of stopping the run
extern "C" void tb_error_limit(int limit) { Verilated::threadContextp()->errorLimit(limit); }

extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }
