// Testbench main for coverage runs

#include "verilated.h"
#include "verilated_cov.h"

#include <memory>

#define COVERAGE_STRING(name) #name
#define COVERAGE_HEADER(name) COVERAGE_STRING(name.h)
#include COVERAGE_HEADER(COVERAGE_TOP)

namespace {

// Write the counts when $fatal ends a run, because Verilator exits from inside the model then
void write_coverage(void* context) {
  static_cast<VerilatedContext*>(context)->coveragep()->write();
}

}  // namespace

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<COVERAGE_TOP> top{new COVERAGE_TOP{context.get(), ""}};
  Verilated::addExitCb(write_coverage, context.get());

  // Run until $finish or no event is left
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }

  // Run final blocks and keep the counts
  top->final();
  context->coveragep()->write();
  return 0;
}
