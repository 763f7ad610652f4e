// End-of-run hooks of the instrumented builds: run length and coverage write
// The build defines VL_USER_FATAL and VL_USER_FINISH, so these replace the runtime's
// own vl_fatal and vl_finish.
#include "verilated.h"
#include "verilated_cov.h"

#include <cstdint>
#include <cstdlib>
#include <string>

namespace {

uint64_t run_time = 0;
bool run_time_noted = false;
bool coverage_written = false;
std::string run_unit;
std::string run_precision;

}  // namespace

// The data file holds the simulated time at the end of the run as a point of its own
// (page v_run/time, in steps of the time precision, with the top's time unit), so
// that dv/coverage/report.py can bound every count by the run's cycles. Only the
// first end of the run counts, because final blocks can stop again.
void rvr_cov_note_end() {
    if (run_time_noted) return;
    run_time_noted = true;
    VerilatedContext* contextp = Verilated::threadContextp();
    run_unit = std::to_string(contextp->timeunit());
    run_precision = std::to_string(contextp->timeprecision());
    VL_COVER_INSERT(contextp->coveragep(), "run", &run_time, "filename", "run", "lineno", "0",
                    "column", "0", "page", "v_run/time", "comment", "time", "unit",
                    run_unit.c_str(), "precision", run_precision.c_str());

    // the insert clears the count
    run_time = contextp->time();
}

// Write the data once. A block of a hierarchical build frees its model, counters
// included, in its final block, so the top-level main (rvr_cov_main.cpp) writes
// before the final blocks, and a stop from a final block must not write again.
void rvr_cov_write() {
    if (coverage_written) return;
    coverage_written = true;
    rvr_cov_note_end();
    Verilated::threadContextp()->coveragep()->write();
}

// A run that ends in $fatal writes its coverage data as a run ending in $finish does.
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
    rvr_cov_write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}

// as the runtime's own, and the run length noted for the write that follows
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    Verilated::threadContextp()->gotFinish(true);
    rvr_cov_note_end();
}
