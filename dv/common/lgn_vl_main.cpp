// Verilator harness of every testbench
#include <memory>

#include "verilated.h"

#define LGN_QUOTE(x) #x
#define LGN_HEADER(x) LGN_QUOTE(x.h)
#include LGN_HEADER(LGN_VL_TOP)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    // $stop, $fatal and the error limit would abort the run and lose the coverage
    // database, so they end it as $finish does, and the exit code tells the failure
    context->fatalOnError(false);
    const std::unique_ptr<LGN_VL_TOP> top{new LGN_VL_TOP{context.get(), ""}};

    while (!context->gotFinish()) {
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    if (!context->gotFinish()) {
        VL_PRINTF("%%Error: the simulation ran out of events before $finish\n");
        context->gotError(true);
    }

    top->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    return (context->gotError() || context->errorCount() > 0) ? 1 : 0;
}
