// Power scenarios of the plane harness
#pragma once

#include <memory>

#include "workloads.h"

namespace glc {

// The power scenario that the options name, or null
std::unique_ptr<Scenario> makePowerScenario(const RunOptions& options);

}  // namespace glc
