// Coverage writer

#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// Each model of the run writes its own numbered file under COVERAGE_PREFIX
extern "C" void jr_coverage_write() {
  static int models = 0;
  const char* prefix = std::getenv("COVERAGE_PREFIX");
  VerilatedContext* context = Verilated::threadContextp();
  if (prefix == nullptr) {
    std::printf("%%Error: coverage counts not written, COVERAGE_PREFIX is not set\n");
    return;
  }
  if (context == nullptr) {
    std::printf("%%Error: coverage counts not written, no simulation context is current\n");
    return;
  }
  std::string name = std::string(prefix) + "-" + std::to_string(models++) + ".dat";
  context->coveragep()->write(name);
}
