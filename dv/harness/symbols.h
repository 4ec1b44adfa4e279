// Public variables of the verilated model, read through its symbol table
#pragma once

#include <cstdint>
#include <string>

#include "verilated.h"

namespace glc {

struct SymbolSignal {
  const void* data = nullptr;
  int bits = 0;
};

// The signal's value, 0 while it is not found
uint64_t value(const SymbolSignal& signal);

// The variable called name in the shallowest scope of socket's instance
// that has one. A miss, and every call in a netlist build, which has no
// symbol table, returns false with the reason in error.
bool findSocketSignal(VerilatedContext& context, int socket, const char* name, SymbolSignal* signal,
                      std::string* error);

}  // namespace glc
