// Signal lookup by socket in the verilated model's symbol table
#include "symbols.h"

#include <cstring>

#ifndef GLC_NETLIST
#include "verilated_syms.h"
#endif

namespace glc {

uint64_t value(const SymbolSignal& signal) {
  if (!signal.data) return 0;
  if (signal.bits <= 8) return *static_cast<const uint8_t*>(signal.data);
  if (signal.bits <= 16) return *static_cast<const uint16_t*>(signal.data);
  if (signal.bits <= 32) return *static_cast<const uint32_t*>(signal.data);
  return *static_cast<const uint64_t*>(signal.data);
}

bool findSocketSignal(VerilatedContext& context, int socket, const char* name, SymbolSignal* signal,
                      std::string* error) {
#ifdef GLC_NETLIST
  (void)context;
  (void)socket;
  (void)name;
  (void)signal;
  *error = "a netlist build has no symbol table";
  return false;
#else
  std::string prefix = "socket" + std::to_string(socket) + ".";
  size_t depth = std::string::npos;
  for (const auto& scope : *context.scopeNameMap()) {
    size_t length = std::strlen(scope.first);
    if (std::strncmp(scope.first, prefix.c_str(), prefix.size()) != 0 || length >= depth) continue;
    const VerilatedVar* var = scope.second->varFind(name);
    if (!var) continue;
    depth = length;
    signal->data = var->datap();
    signal->bits = static_cast<int>(var->entBits());
  }
  if (!signal->data) *error = std::string(name) + " is not in the symbol table of socket " + std::to_string(socket);
  return signal->data != nullptr;
#endif
}

}  // namespace glc
