// Verilator harness of every testbench
//
// Verilator's own main aborts on $stop, $fatal and the error limit, and then
// writes no coverage database. Here those end the run like $finish, the
// database is written, and the exit code is 1 when any error was reported.
#include <memory>

#include "verilated.h"

#define LGN_QUOTE(x) #x
#define LGN_HEADER(x) LGN_QUOTE(x.h)
#include LGN_HEADER(LGN_VL_TOP)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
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
