// A run that ends in $fatal writes its coverage data as a run ending in $finish does.
// The build defines VL_USER_FATAL, so this replaces the runtime's own vl_fatal.
#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) VL_MT_UNSAFE {
    (void)hier;
    VerilatedContext* contextp = Verilated::threadContextp();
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
