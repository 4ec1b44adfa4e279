// First-error stop of the unit benches, for the mutant runs
#pragma once

#include <cstdio>
#include <cstdlib>

// Set from the bench's +maxerr= or --maxerr= option; 0 runs to the end
static int max_errors = 0;

static inline void stop_at_max_errors(int errors) {
  if (max_errors && errors >= max_errors) {
    std::printf("FAIL: stopped at %d mismatches\n", errors);
    std::exit(1);
  }
}
