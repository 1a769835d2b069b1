// Coverage dump for the link harness, linked with -Wl,--wrap on Vcll_link::final

#include <cstdlib>
#include <string>

#include "Vcll_link.h"
#include "verilated_cov.h"

extern "C" void __real__ZN9Vcll_link5finalEv(Vcll_link* model);

// The harness owns its VerilatedContext and never writes coverage, so we dump
// the counters whenever a model is finalized and then zero them. The second
// model of a pair shares the context and writes an all-zero file, and a test
// that builds several pairs leaves one file per pair.
extern "C" void __wrap__ZN9Vcll_link5finalEv(Vcll_link* model) {
  static int index = 0;
  __real__ZN9Vcll_link5finalEv(model);
  const char* prefix = std::getenv("CLL_COVERAGE_PREFIX");
  if (!prefix || !*prefix) return;
  std::string name = std::string(prefix) + "." + std::to_string(index++) + ".dat";
  model->contextp()->coveragep()->write(name);
  model->contextp()->coveragep()->zero();
}
