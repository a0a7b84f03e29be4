// Coverage simulation main

#include "verilated.h"
#include "verilated_cov.h"

#include "Vqps_tb_top.h"

#include <memory>

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);

    // Let a failed check end the run like $finish, so that a failing test still writes its
    // coverage file, and report the failure in the exit status
    context->fatalOnError(false);

    const std::unique_ptr<Vqps_tb_top> top{new Vqps_tb_top{context.get(), ""}};

    // Simulate until $finish or a failed check
    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    top->final();

    // Write the coverage data
    context->coveragep()->write();
    return context->gotError() ? 1 : 0;
}
