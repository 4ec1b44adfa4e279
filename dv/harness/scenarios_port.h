// Socket port, reset and home tracker pool scenarios of the plane harness
#pragma once

#include <memory>

#include "workloads.h"

namespace glc {

// The scenario that the options name, or null
std::unique_ptr<Scenario> makePortScenario(const RunOptions& options);

}  // namespace glc
