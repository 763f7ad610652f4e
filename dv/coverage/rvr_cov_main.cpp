// Simulation loop of the instrumented top-level testbench
#include "verilated.h"
#include "Vrvr_tb_top.h"

#include <memory>

void rvr_cov_write();

int main(int argc, char** argv, char**) {
    Verilated::debug(0);
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Vrvr_tb_top> topp{new Vrvr_tb_top{contextp.get(), ""}};

    while (VL_LIKELY(!contextp->gotFinish())) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // The final block of every hierarchical block deletes that block's model and its
    // coverage counters, so the data is written before the final blocks run. The
    // main that Verilator generates writes after them and reads freed memory.
    rvr_cov_write();
    topp->final();

    contextp->statsPrintSummary();
    return 0;
}
