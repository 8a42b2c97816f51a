#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

// Replaces the runtime's own handler (built with VL_USER_FATAL), which exits
// before the counts are written, so a failing test would add nothing.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    contextp->gotError(true);
    contextp->gotFinish(true);
    if (filename && filename[0]) {
        VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    } else {
        VL_PRINTF("%%Error: %s\n", msg);
    }
    Verilated::runFlushCallbacks();

    contextp->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
