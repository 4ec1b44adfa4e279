// Plane-level scenarios: failed and cut links, long error runs, resets
#pragma once

#include <memory>
#include <string>

#include "workloads.h"

namespace glc {

struct PlaneOptions {
  int cutSocket = -1;
  int cutLink = -1;
  uint64_t cutAfter = 3000;     // cycles of traffic before the cut
  bool expectFill = false;      // the detour's input buffers must fill
  uint64_t minReplays = 0;      // replayed flits on every used link direction
  uint64_t minDataSecond = 0;   // corrupted second flits of data packets, plane total
  double forceDataSecond = 0;
  uint64_t trackerTimeout = 0;
  bool testMode = false;  // the run with test_mode high against the same run with it low
  bool reportCoverage = false;  // --report coverage
  int threads = 0;              // --threads, 0 for the default
};

// Returns a scenario for the options, or the workload or scenario of
// makeScenario wrapped with the checks that the options ask for
std::unique_ptr<Scenario> makePlaneScenario(const RunOptions& options, const PlaneOptions& plane,
                                            std::string* error);

}  // namespace glc
