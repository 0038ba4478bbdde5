#ifndef PRS_COVERAGE_H
#define PRS_COVERAGE_H

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace prs_tb {

// Write the counts of a coverage build, once per model and before the model is deleted, because the data holds
// pointers into it. Every simulation names its own file after PRS_COVERAGE_PREFIX, its process and a counter, so
// tests that run side by side, or one test that builds two models, keep their data apart.
inline void write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  static unsigned models = 0;
  const char* prefix = std::getenv("PRS_COVERAGE_PREFIX");
  if (prefix && *prefix)
    context->coveragep()->write(std::string(prefix) + "." + std::to_string(getpid()) + "." +
                                std::to_string(models++) + ".dat");
  else
    context->coveragep()->write();
#else
  (void)context;
#endif
}

}  // namespace prs_tb

#endif
