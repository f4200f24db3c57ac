// elb_tb_main: simulation loop of the top-level testbench (the loop of Verilator's --main) that
// also writes the coverage data of a test that fails: $fatal ends the run instead of aborting
// it, so the final blocks run and the coverage file is written, and the exit status is non-zero.
#include <memory>

#include "Velb_tb_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> ctx{new VerilatedContext};
  ctx->threads(1);
  ctx->fatalOnError(false);
  ctx->commandArgs(argc, argv);
  const std::unique_ptr<Velb_tb_top> top{new Velb_tb_top{ctx.get(), ""}};
  while (!ctx->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    ctx->time(top->nextTimeSlot());
  }
  top->final();
#if VM_COVERAGE
  ctx->coveragep()->write();
#endif
  return ctx->gotError() ? 1 : 0;
}
