// Directed cases of the link, home tracker and test_mode rules
#pragma once

#include <memory>

#include "workloads.h"

namespace glc {

// The scenario that the options name, or null
std::unique_ptr<Scenario> makeFaultScenario(const RunOptions& options);

}  // namespace glc
