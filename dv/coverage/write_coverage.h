// Line coverage dump of the coverage builds
#pragma once

#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace glc {

// Every program that dumps gets its own file in GLC_COVERAGE_DIR, named by
// process and dump, because one make target can run several programs and a
// harness run can build two planes. Without the variable nothing is written,
// so that a coverage build run by hand leaves no file behind.
inline void writeCoverage(VerilatedContext* context) {
#if VM_COVERAGE
  static std::atomic<int> dumps{0};
  const char* dir = std::getenv("GLC_COVERAGE_DIR");
  if (!dir || !*dir) return;
  std::string name = std::string(dir) + "/line-" + std::to_string(getpid()) + "-" + std::to_string(dumps++) + ".dat";
  context->coveragep()->write(name);
#else
  (void)context;
#endif
}

}  // namespace glc
