// Main loop of the Verilator coverage builds
//
// From a random start, Verilator sees no falling edge on a reset input that
// starts at 0, and resets that the design derives through flops assert only at
// the first clock edge, so bound checkers fail on random state there. We hold
// assertions off until the time given by +coverage_assert_from=T (0 by
// default) for that reason only.
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "verilated.h"
#include "verilated_cov.h"
#include VM_PREFIX_INCLUDE

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
    context->commandArgs(argc, argv);
    const std::unique_ptr<VM_PREFIX> top{new VM_PREFIX{context.get(), ""}};

    const char* match = context->commandArgsPlusMatch("coverage_assert_from=");
    const uint64_t assert_from
        = match[0] ? std::strtoull(match + std::strlen("+coverage_assert_from="), nullptr, 10) : 0;
    if (assert_from > 0) context->assertOn(false);

    // Switched on once, so that a later $assertoff of the testbench holds
    bool asserts_on = assert_from == 0;
    while (!context->gotFinish()) {
        if (!asserts_on && context->time() >= assert_from) {
            context->assertOn(true);
            asserts_on = true;
        }
        top->eval();
        if (!top->eventsPending()) break;
        context->time(top->nextTimeSlot());
    }
    top->final();
    if (!context->gotFinish()) {
        std::fprintf(stderr, "coverage_main: no events left before $finish\n");
        return 1;
    }
    context->coveragep()->write();
    return 0;
}
