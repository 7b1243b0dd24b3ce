// Coverage simulation main

#include "verilated.h"
#include "verilated_cov.h"
#include "Vtb_top.h"

using Testbench = Vtb_top;

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Testbench> topp{new Testbench{contextp.get(), ""}};

    // Simulate until $finish
    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // Write the counts ahead of the final blocks. The final block of a hierarchical block
    // deletes its model and its counters with it, and the main of --main writes after them.
    contextp->coveragep()->write();
    topp->final();
    contextp->statsPrintSummary();
    return 0;
}
