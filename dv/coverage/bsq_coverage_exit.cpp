// Coverage data of a test that ends with $fatal
#include "verilated.h"
#include "verilated_cov.h"

// The generated main writes the data only after $finish, so a failing test
// writes it from the exit callback that $fatal runs before the model goes
static void write_on_error(void*) {
  VerilatedContext* context = Verilated::threadContextp();
  if (context->gotError()) context->coveragep()->write();
}

extern "C" void bsq_coverage_write_on_error() { Verilated::addExitCb(write_on_error, nullptr); }
